// Combiner test

module tb_combiner;

  `include "ool_defs.vh"

  localparam int Branches = 4;
  localparam int MaxBeats = 4096;
  localparam int MaxCells = 1024;
  localparam int WatchdogCycles = 50000;
  localparam real MerBudgetDb = 50.0;

  logic clk = 1'b0;
  logic rst = 1'b1;
  logic slave;
  logic [META_DEPTH*META_W-1:0] meta_table;
  logic pass_valid = 1'b0;
  logic [SYM_W-1:0] pass_symbol;
  logic [CARRIER_W-1:0] pass_carrier;
  logic [BRANCH_W-1:0] pass_branch;
  logic [H_W-1:0] pass_h_i;
  logic [H_W-1:0] pass_h_q;
  logic [WEIGHT_W-1:0] pass_weight;
  logic pass_use;
  logic pass_last_branch;
  logic pass_last;
  logic dl_valid;
  logic [CELL_W-1:0] dl_i;
  logic [CELL_W-1:0] dl_q;
  logic dl_erase;
  logic [SYM_W-1:0] casc_rd_symbol;
  logic [CARRIER_W-1:0] casc_rd_carrier;
  logic [47:0] casc_rd_data;
  logic casc_rd_ok;
  logic cell_valid;
  logic [CELL_W-1:0] cell_i;
  logic [CELL_W-1:0] cell_q;
  logic [CSI_W-1:0] cell_csi;
  logic [CARRIER_W-1:0] cell_carrier;
  logic [CELL_FLAGS_W-1:0] cell_flags;
  logic [SYM_W-1:0] cell_symbol;
  logic cell_first;
  logic cell_last;
  logic sum_valid;
  logic [15:0] sum_num_i;
  logic [15:0] sum_num_q;
  logic [15:0] sum_den;
  logic [CARRIER_W-1:0] sum_carrier;
  logic [SYM_W-1:0] sum_symbol;
  logic sum_last;

  always #1 clk = !clk;

  ool_combiner #(
      .NUM_BRANCHES(Branches)
  ) u_dut (
      .clk               (clk),
      .rst               (rst),
      .slave             (slave),
      .meta_table        (meta_table),
      .s_pass_valid      (pass_valid),
      .s_pass_symbol     (pass_symbol),
      .s_pass_carrier    (pass_carrier),
      .s_pass_branch     (pass_branch),
      .s_pass_h_i        (pass_h_i),
      .s_pass_h_q        (pass_h_q),
      .s_pass_weight     (pass_weight),
      .s_pass_use        (pass_use),
      .s_pass_last_branch(pass_last_branch),
      .s_pass_last       (pass_last),
      .s_dl_valid        (dl_valid),
      .s_dl_i            (dl_i),
      .s_dl_q            (dl_q),
      .s_dl_erase        (dl_erase),
      .casc_rd_symbol    (casc_rd_symbol),
      .casc_rd_carrier   (casc_rd_carrier),
      .casc_rd_data      (casc_rd_data),
      .casc_rd_ok        (casc_rd_ok),
      .m_cell_valid      (cell_valid),
      .m_cell_i          (cell_i),
      .m_cell_q          (cell_q),
      .m_cell_csi        (cell_csi),
      .m_cell_carrier    (cell_carrier),
      .m_cell_flags      (cell_flags),
      .m_cell_symbol     (cell_symbol),
      .m_cell_first      (cell_first),
      .m_cell_last       (cell_last),
      .m_sum_valid       (sum_valid),
      .m_sum_num_i       (sum_num_i),
      .m_sum_num_q       (sum_num_q),
      .m_sum_den         (sum_den),
      .m_sum_carrier     (sum_carrier),
      .m_sum_symbol      (sum_symbol),
      .m_sum_last        (sum_last)
  );

  // Vectors from the model
  typedef struct {
    int gap;
    int symbol;
    int carrier;
    int branch;
    int h_i;
    int h_q;
    int weight;
    int use_branch;
    int last_branch;
    int last;
    int y_i;
    int y_q;
    int erase;
    int casc_ok;
    longint casc_data;
  } beat_t;

  typedef struct {
    int  symbol;
    int  carrier;
    int  first;
    int  last;
    int  flags;
    int  csi;
    int  cell_i;
    int  cell_q;
    int  block_i;
    int  block_q;
    int  block_den;
    int  measured;
    real ideal_i;
    real ideal_q;
  } cell_t;

  beat_t beats[MaxBeats];
  cell_t cells[MaxCells];
  int beat_count;
  int cell_count;
  string test_name;
  string root;
  int seed;
  int errors;
  int checked;
  int max_error;
  real error_power;
  real signal_power;
  int measured_cells;

  task automatic fail(string message);
    errors++;
    $error("%s", message);
  endtask

  task automatic load_vectors(string folder);
    int handle;
    int count;
    logic [META_W-1:0] entry;
    handle = $fopen({folder, "/meta.txt"}, "r");
    if (handle == 0) $fatal(1, "FAIL %s: no vectors in %s", test_name, folder);
    for (int index = 0; index < META_DEPTH; index++) begin
      count = $fscanf(handle, "%h", entry);
      meta_table[index*META_W+:META_W] = entry;
    end
    $fclose(handle);
    handle = $fopen({folder, "/beats.txt"}, "r");
    beat_count = 0;
    while (!$feof(
        handle
    ) && beat_count < MaxBeats) begin
      beat_t beat;
      count = $fscanf(
          handle,
          "%d %d %d %d %d %d %d %d %d %d %d %d %d %d %d\n",
          beat.gap,
          beat.symbol,
          beat.carrier,
          beat.branch,
          beat.h_i,
          beat.h_q,
          beat.weight,
          beat.use_branch,
          beat.last_branch,
          beat.last,
          beat.y_i,
          beat.y_q,
          beat.erase,
          beat.casc_ok,
          beat.casc_data
      );
      if (count == 15) beats[beat_count++] = beat;
    end
    $fclose(handle);
    handle = $fopen({folder, "/cells.txt"}, "r");
    cell_count = 0;
    while (!$feof(
        handle
    ) && cell_count < MaxCells) begin
      cell_t row;
      count = $fscanf(
          handle,
          "%d %d %d %d %d %d %d %d %d %d %d %d %f %f\n",
          row.symbol,
          row.carrier,
          row.first,
          row.last,
          row.flags,
          row.csi,
          row.cell_i,
          row.cell_q,
          row.block_i,
          row.block_q,
          row.block_den,
          row.measured,
          row.ideal_i,
          row.ideal_q
      );
      if (count == 14) cells[cell_count++] = row;
    end
    $fclose(handle);
    $display("loaded %0d beats and %0d cells", beat_count, cell_count);
  endtask

  // Drive the pass stream
  task automatic drive_pass();
    for (int index = 0; index < beat_count; index++) begin
      beat_t beat = beats[index];
      for (int idle = 0; idle < beat.gap; idle++) begin
        pass_valid <= 1'b0;
        @(posedge clk);
      end
      pass_valid <= 1'b1;
      pass_symbol <= beat.symbol[SYM_W-1:0];
      pass_carrier <= beat.carrier[CARRIER_W-1:0];
      pass_branch <= beat.branch[BRANCH_W-1:0];
      pass_h_i <= beat.h_i[H_W-1:0];
      pass_h_q <= beat.h_q[H_W-1:0];
      pass_weight <= beat.weight[WEIGHT_W-1:0];
      pass_use <= beat.use_branch[0];
      pass_last_branch <= beat.last_branch[0];
      pass_last <= beat.last[0];
      @(posedge clk);
      if (index % 500 == 0) $display("  pass beat %0d of %0d", index, beat_count);
    end
    pass_valid <= 1'b0;
  endtask

  // Delay-line and cascade models return data DL_READ_LATENCY cycles later
  int issued;
  int returned;
  logic [DL_READ_LATENCY-1:0] ret_pipe;
  int ret_index[DL_READ_LATENCY];

  always @(posedge clk) begin
    if (rst) begin
      ret_pipe <= '0;
      issued   <= 0;
    end else begin
      ret_pipe <= {ret_pipe[DL_READ_LATENCY-2:0], pass_valid};
      for (int stage = DL_READ_LATENCY - 1; stage > 0; stage--)
      ret_index[stage] <= ret_index[stage-1];
      ret_index[0] <= issued;
      if (pass_valid) begin
        issued <= issued + 1;
        if (casc_rd_symbol != pass_symbol || casc_rd_carrier != pass_carrier)
          fail("cascade read address does not follow the pass beat");
      end
    end
  end

  always_comb begin
    beat_t beat;
    beat = beats[ret_index[DL_READ_LATENCY-1]];
    dl_valid = ret_pipe[DL_READ_LATENCY-1];
    dl_i = dl_valid ? beat.y_i[CELL_W-1:0] : 16'hdead;
    dl_q = dl_valid ? beat.y_q[CELL_W-1:0] : 16'hbeef;
    dl_erase = dl_valid && beat.erase[0];
    casc_rd_ok = dl_valid && beat.casc_ok[0];
    casc_rd_data = dl_valid ? beat.casc_data[47:0] : 48'h5a5a_a5a5_5a5a;
  end

  // Compare cells in order
  int next_cell;

  always @(posedge clk) begin
    if (!rst && cell_valid) begin
      cell_t expect_cell;
      int diff_i;
      int diff_q;
      expect_cell = cells[next_cell];
      if (next_cell >= cell_count) fail("more cells than expected");
      if (cell_symbol != expect_cell.symbol[SYM_W-1:0] || cell_carrier != expect_cell.carrier
          || cell_first != expect_cell.first[0] || cell_last != expect_cell.last[0])
        fail($sformatf(
             "cell %0d: got symbol %0d carrier %0d first %0d last %0d",
             next_cell,
             cell_symbol,
             cell_carrier,
             cell_first,
             cell_last
             ));
      if (cell_flags != expect_cell.flags[CELL_FLAGS_W-1:0] || cell_csi != expect_cell.csi)
        fail($sformatf(
             "cell %0d carrier %0d: flags %0d csi %0d, expected %0d %0d",
             next_cell,
             cell_carrier,
             cell_flags,
             cell_csi,
             expect_cell.flags,
             expect_cell.csi
             ));
      diff_i = $signed(cell_i) - expect_cell.cell_i;
      diff_q = $signed(cell_q) - expect_cell.cell_q;
      if (diff_i < 0) diff_i = -diff_i;
      if (diff_q < 0) diff_q = -diff_q;
      if (diff_i > max_error) max_error = diff_i;
      if (diff_q > max_error) max_error = diff_q;
      if (diff_i > 1 || diff_q > 1)
        fail($sformatf(
             "cell %0d carrier %0d: I/Q %0d %0d, expected %0d %0d",
             next_cell,
             cell_carrier,
             $signed(
                 cell_i
             ),
             $signed(
                 cell_q
             ),
             expect_cell.cell_i,
             expect_cell.cell_q
             ));
      if (expect_cell.measured != 0) begin
        real error_i;
        real error_q;
        error_i = $itor($signed(cell_i)) / 4096.0 - expect_cell.ideal_i;
        error_q = $itor($signed(cell_q)) / 4096.0 - expect_cell.ideal_q;
        error_power += error_i * error_i + error_q * error_q;
        signal_power += expect_cell.ideal_i ** 2 + expect_cell.ideal_q ** 2;
        measured_cells++;
      end
      next_cell++;
      checked++;
    end
    if (!rst && sum_valid) begin
      cell_t expect_cell;
      expect_cell = cells[next_cell];
      if (next_cell >= cell_count) fail("more sums than expected");
      if (sum_symbol != expect_cell.symbol[SYM_W-1:0] || sum_carrier != expect_cell.carrier
          || sum_last != expect_cell.last[0] || sum_num_i != expect_cell.block_i[15:0]
          || sum_num_q != expect_cell.block_q[15:0] || sum_den != expect_cell.block_den[15:0])
        fail($sformatf(
             "sum %0d carrier %0d: %h %h %h, expected %h %h %h",
             next_cell,
             sum_carrier,
             sum_num_i,
             sum_num_q,
             sum_den,
             expect_cell.block_i[15:0],
             expect_cell.block_q[15:0],
             expect_cell.block_den[15:0]
             ));
      next_cell++;
      checked++;
    end
    if (slave && cell_valid) fail("a cell left in slave mode");
  end

  initial begin
    string folder;
    string command;
    if (!$value$plusargs("test=%s", test_name)) test_name = "combiner";
    if (!$value$plusargs("root=%s", root)) root = "../../..";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    slave = $test$plusargs("slave");
    folder = "vectors";
    command = $sformatf(
        "python3 %s/dv/unit/combiner/gen_combiner.py --seed %0d --branches %0d -o %s%s",
        root,
        seed,
        Branches,
        folder,
        slave ? " --slave" : ""
    );
    $display("generating vectors: %s", command);
    if ($system(command) != 0) $fatal(1, "FAIL %s: vector generation failed", test_name);
    load_vectors(folder);
    repeat (4) @(posedge clk);
    rst <= 1'b0;
    @(posedge clk);
    $display("driving the pass stream");
    drive_pass();
    repeat (60) @(posedge clk);
    if (next_cell != cell_count)
      fail($sformatf("%0d cells out, %0d expected", next_cell, cell_count));
    if (!slave) begin
      real mer;
      mer = 10.0 * $log10(signal_power / (error_power + 1.0e-30));
      $display("largest I/Q error %0d LSB; combiner MER %.1f dB over %0d cells (budget %.0f dB)",
               max_error, mer, measured_cells, MerBudgetDb);
      if (mer < MerBudgetDb) fail("combiner MER below its budget");
    end
    if (errors == 0) $display("PASS %s", test_name);
    else $display("FAIL %s: %0d errors in %0d checks", test_name, errors, checked);
    $finish;
  end

  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $display("FAIL %s: watchdog", test_name);
    $fatal(1, "watchdog");
  end

endmodule
