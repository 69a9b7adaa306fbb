// Cell router drift rotation testbench

`timescale 1ns / 1ps

module tb_router_drift;

  `include "ool_defs.vh"

  localparam real PI = 3.14159265358979;
  localparam int N = 2048;
  localparam int CARRIERS = 1705;
  localparam int CENTRE = 852;

  logic clk = 1'b0;
  logic rst = 1'b1;
  always #1 clk = ~clk;

  logic [META_DEPTH*META_W-1:0] meta_table = '0;
  logic [15:0] timing_drift = 16'd0;
  logic s_bin_valid = 1'b0;
  logic s_bin_first = 1'b0;
  logic s_bin_last = 1'b0;
  logic [BIN_W-1:0] s_bin_index = '0;
  logic [FFT_DW-1:0] s_bin_i = '0;
  logic [FFT_DW-1:0] s_bin_q = '0;
  logic [EXP_W-1:0] s_bin_exp = 6'd6;
  logic [FFT_TAG_W-1:0] s_bin_tag = '0;
  logic [LOG2N_W-1:0] s_bin_log2n = 4'd11;
  logic [CARRIER_W-1:0] cmap_router_addr;
  logic [CMAP_W-1:0] cmap_router_data = '0;
  logic m_cp_valid;
  logic [BRANCH_W-1:0] m_cp_branch;
  logic [SYM_W-1:0] m_cp_symbol;
  logic [ACC_W-1:0] m_cp_sum_i, m_cp_sum_q, m_cp_energy;
  logic [ACC_W-1:0] m_cp_upper_i, m_cp_upper_q, m_cp_lower_i, m_cp_lower_q;
  logic [15:0] m_cp_drift;

  ool_cell_router #(
      .NUM_BRANCHES(1)
  ) dut (
      .clk             (clk),
      .rst             (rst),
      .meta_table      (meta_table),
      .timing_drift    (timing_drift),
      .s_bin_valid     (s_bin_valid),
      .s_bin_first     (s_bin_first),
      .s_bin_last      (s_bin_last),
      .s_bin_index     (s_bin_index),
      .s_bin_i         (s_bin_i),
      .s_bin_q         (s_bin_q),
      .s_bin_exp       (s_bin_exp),
      .s_bin_tag       (s_bin_tag),
      .s_bin_log2n     (s_bin_log2n),
      .cmap_router_addr(cmap_router_addr),
      .cmap_router_data(cmap_router_data),
      .m_dlw_valid     (),
      .m_dlw_branch    (),
      .m_dlw_symbol    (),
      .m_dlw_carrier   (),
      .m_dlw_i         (),
      .m_dlw_q         (),
      .m_pilot_valid   (),
      .m_pilot_branch  (),
      .m_pilot_slot    (),
      .m_pilot_column  (),
      .m_pilot_i       (),
      .m_pilot_q       (),
      .m_cp_valid      (m_cp_valid),
      .m_cp_branch     (m_cp_branch),
      .m_cp_symbol     (m_cp_symbol),
      .m_cp_sum_i      (m_cp_sum_i),
      .m_cp_sum_q      (m_cp_sum_q),
      .m_cp_energy     (m_cp_energy),
      .m_cp_upper_i    (m_cp_upper_i),
      .m_cp_upper_q    (m_cp_upper_q),
      .m_cp_lower_i    (m_cp_lower_i),
      .m_cp_lower_q    (m_cp_lower_q),
      .m_cp_drift      (m_cp_drift),
      .m_tps_valid     (),
      .m_tps_branch    (),
      .m_tps_symbol    (),
      .m_tps_sum_i     (),
      .m_tps_sum_q     (),
      .routed_valid    (),
      .routed_symbol   ()
  );

  int errors = 0;
  string test_name;
  string root;
  bit is_cp[CARRIERS];

  task automatic fail(input string why);
    errors++;
    $error("%s", why);
  endtask

  // Carrier map with a one-cycle read
  always @(posedge clk) begin
    cmap_router_data <= '0;
    if (cmap_router_addr < CARRIERS) cmap_router_data[CMAP_CP] <= is_cp[cmap_router_addr];
  end

  task automatic read_cp(input string path);
    int fd, value, count;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      fail($sformatf("cannot open %s", path));
      return;
    end
    count = 0;
    while ($fscanf(fd, "%d", value) == 1) begin
      is_cp[value] = 1'b1;
      count++;
    end
    $fclose(fd);
    $display("router_drift: %0d continual pilots", count);
  endtask

  task automatic write_meta(input int index, input int offset);
    logic [META_W-1:0] entry;
    entry = '0;
    entry[META_INDEX_LSB+:SYM_W] = index[15:0];
    entry[META_OFFSET_LSB+:OFFSET_W] = offset[15:0];
    entry[META_LIVE] = 1'b1;
    meta_table[(index%16)*META_W+:META_W] = entry;
  endtask

  // One forward transform of a signal that arrives tau samples late for a
  // window at the given offset
  task automatic send_transform(input int index, input real tau, input int offset);
    real arg;
    for (int bin = 0; bin < N; bin++) begin
      int k, f;
      k = (bin + CENTRE) % N;
      f = k - CENTRE;
      arg = 2.0 * PI * f * (offset - tau) / N + 0.7 + 0.001 * k;
      s_bin_valid <= 1'b1;
      s_bin_first <= (bin == 0);
      s_bin_last  <= (bin == N - 1);
      s_bin_index <= bin[BIN_W-1:0];
      s_bin_i     <= FFT_DW'($rtoi(12000.0 * $cos(arg)));
      s_bin_q     <= FFT_DW'($rtoi(12000.0 * $sin(arg)));
      s_bin_tag   <= {KIND_FORWARD, 2'd0, index[15:0]};
      @(posedge clk);
    end
    s_bin_valid <= 1'b0;
    s_bin_first <= 1'b0;
    s_bin_last  <= 1'b0;
  endtask

  // Check the products of one symbol against its predecessor
  task automatic check_products(input int index, input logic [15:0] drift_bits, input string what);
    real score, upper, lower, whole;
    while (!(m_cp_valid && m_cp_symbol == index[15:0])) @(posedge clk);
    whole = $atan2($signed(m_cp_sum_q), $signed(m_cp_sum_i)) / (2.0 * PI);
    upper = $atan2($signed(m_cp_upper_q), $signed(m_cp_upper_i)) / (2.0 * PI);
    lower = $atan2($signed(m_cp_lower_q), $signed(m_cp_lower_i)) / (2.0 * PI);
    score = $sqrt(1.0 * $signed(m_cp_sum_i) * $signed(m_cp_sum_i)
                  + 1.0 * $signed(m_cp_sum_q) * $signed(m_cp_sum_q)) / $signed(m_cp_energy);
    $display("router_drift: %s: score %.4f, angles %.5f (all) %.5f (upper) %.5f (lower) turn, drift %0d",
             what, score, whole, upper, lower, $signed(m_cp_drift));
    if (score < 0.999) fail($sformatf("%s: continual-pilot score %.4f", what, score));
    if (upper > 0.001 || upper < -0.001 || lower > 0.001 || lower < -0.001)
      fail($sformatf("%s: half-band angles %.5f and %.5f turn", what, upper, lower));
    if (m_cp_drift != drift_bits)
      fail($sformatf("%s: reported drift %0d, expected %0d", what, $signed(m_cp_drift),
                     $signed(drift_bits)));
    @(posedge clk);
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "router_drift";
    if (!$value$plusargs("root=%s", root)) root = "../../..";
    read_cp({root, "/dv/tests/cases/tables/cp_2k.txt"});
    repeat (10) @(posedge clk);
    rst <= 1'b0;
    repeat (10) @(posedge clk);

    // A drift of 0.375 samples turns the band edges by a third of a turn
    $display("router_drift: signal 0.375 samples later each symbol, drift reported as 96");
    for (int index = 0; index < 3; index++) write_meta(index, 0);
    timing_drift <= 16'd96;
    send_transform(0, 0.0, 0);
    send_transform(1, 0.375, 0);
    check_products(1, 16'd96, "symbol 1");

    // The drift is taken at the symbol's first point, so a change in
    // mid-transform waits for the next symbol
    $display("router_drift: window 3 samples later, signal 0.375 later again");
    write_meta(2, 3);
    fork
      send_transform(2, 0.75, 3);
      begin
        repeat (1000) @(posedge clk);
        timing_drift <= 16'd40;
      end
    join
    check_products(2, 16'd96, "symbol 2, window move");

    $display("router_drift: drift of -0.25 samples");
    write_meta(3, 3);
    timing_drift <= -16'sd64;
    @(posedge clk);
    send_transform(3, 0.5, 3);
    check_products(3, -16'sd64, "symbol 3, negative drift");

    // The pilot alignment moves the index by up to three, so the previous
    // transform is symbol 3 while entry 6 holds a stale offset
    $display("router_drift: index from 3 to 7, window 2 samples later, stale entry 6");
    write_meta(6, 40);
    write_meta(7, 5);
    timing_drift <= 16'd0;
    @(posedge clk);
    send_transform(7, 0.5, 5);
    check_products(7, 16'd0, "symbol 7 after an index jump");

    if (errors == 0) $display("PASS %s", test_name);
    else $error("FAIL %s: %0d errors", test_name, errors);
    $finish;
  end

  initial begin
    repeat (200000) @(posedge clk);
    $error("FAIL %s: watchdog", test_name);
    $finish;
  end

endmodule
