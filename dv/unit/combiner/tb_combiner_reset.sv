// Combiner reset in mid-traffic

module tb_combiner_reset;

  `include "ool_defs.vh"

  localparam int Branches = 4;
  localparam int Carriers = 12;
  localparam int Offsets = 24;
  localparam int WatchdogCycles = 40000;

  logic clk = 1'b0;
  logic rst = 1'b1;
  logic [META_DEPTH*META_W-1:0] meta_table;
  logic pass_valid = 1'b0;
  logic [SYM_W-1:0] pass_symbol = '0;
  logic [CARRIER_W-1:0] pass_carrier = '0;
  logic [BRANCH_W-1:0] pass_branch = '0;
  logic [H_W-1:0] pass_h_i = '0;
  logic [H_W-1:0] pass_h_q = '0;
  logic [WEIGHT_W-1:0] pass_weight = '0;
  logic pass_use = 1'b0;
  logic pass_last_branch = 1'b0;
  logic pass_last = 1'b0;
  logic [DL_READ_LATENCY-1:0] dl_pipe;
  logic dl_valid;
  logic [SYM_W-1:0] casc_rd_symbol;
  logic [CARRIER_W-1:0] casc_rd_carrier;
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
  string test_name;
  int errors = 0;
  int cells = 0;
  int current_offset = 0;
  bit expect_cells = 1'b0;

  always #1 clk = !clk;

  ool_combiner #(
      .NUM_BRANCHES(Branches)
  ) u_dut (
      .clk               (clk),
      .rst               (rst),
      .slave             (1'b0),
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
      .s_dl_i            (16'sd900),
      .s_dl_q            (-16'sd300),
      .s_dl_erase        (1'b0),
      .casc_rd_symbol    (casc_rd_symbol),
      .casc_rd_carrier   (casc_rd_carrier),
      .casc_rd_data      (48'd0),
      .casc_rd_ok        (1'b0),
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

  // Every branch valid in every entry
  always_comb begin
    meta_table = '0;
    for (int entry = 0; entry < META_DEPTH; entry++) begin
      meta_table[entry*META_W+META_VALID_LSB+:MAX_BRANCHES] = '1;
      meta_table[entry*META_W+META_LIVE] = 1'b1;
    end
  end

  // Delay-line data return
  always @(posedge clk) begin
    if (rst) dl_pipe <= '0;
    else dl_pipe <= {dl_pipe[DL_READ_LATENCY-2:0], pass_valid};
  end
  assign dl_valid = dl_pipe[DL_READ_LATENCY-1];

  // Count cells, none allowed while cells are not expected
  always @(posedge clk) begin
    if (cell_valid) begin
      cells++;
      if (!expect_cells) begin
        errors++;
        $display("[%0t] cell for carrier %0d while none was expected (rst %0b, offset %0d)", $time,
                 cell_carrier, rst, current_offset);
      end
    end
  end

  // Drive carriers of one symbol, branches interleaved
  task automatic drive_carriers(int count, int symbol);
    for (int carrier = 0; carrier < count; carrier++) begin
      for (int branch = 0; branch < Branches; branch++) begin
        @(posedge clk);
        pass_valid       <= 1'b1;
        pass_symbol      <= symbol[SYM_W-1:0];
        pass_carrier     <= carrier[CARRIER_W-1:0];
        pass_branch      <= branch[BRANCH_W-1:0];
        pass_h_i         <= 16'sd2000 + 16'(branch * 100);
        pass_h_q         <= 16'sd500;
        pass_weight      <= {5'd4, 16'h8000};
        pass_use         <= 1'b1;
        pass_last_branch <= (branch == Branches - 1);
        pass_last        <= (branch == Branches - 1) && (carrier == count - 1);
      end
    end
    @(posedge clk);
    pass_valid       <= 1'b0;
    pass_last_branch <= 1'b0;
    pass_last        <= 1'b0;
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "combiner_reset";
    repeat (5) @(posedge clk);
    rst <= 1'b0;

    // Reset at every offset behind a carrier's last beat
    for (int offset = 0; offset < Offsets; offset++) begin
      int cells_before;
      current_offset = offset;
      expect_cells = 1'b1;
      drive_carriers(3, offset);
      repeat (offset) @(posedge clk);
      rst <= 1'b1;

      // Cells already registered may show in the first reset cycle
      repeat (3) @(posedge clk);
      expect_cells = 1'b0;
      repeat (2) @(posedge clk);
      rst <= 1'b0;
      repeat (60) @(posedge clk);

      // A fresh symbol after the reset gives exactly its cells
      cells_before = cells;
      expect_cells = 1'b1;
      drive_carriers(Carriers, 100 + offset);
      repeat (60) @(posedge clk);
      if (cells - cells_before != Carriers) begin
        errors++;
        $display("offset %0d: %0d cells after the reset, %0d expected", offset, cells - cells_before,
                 Carriers);
      end
      if (offset % 8 == 0) $display("[%0t] reset offset %0d done", $time, offset);
    end

    if (errors == 0) $display("PASS %s", test_name);
    else $error("FAIL %s: %0d errors", test_name, errors);
    $finish;
  end

  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $error("FAIL %s: watchdog", test_name);
    $finish;
  end

endmodule
