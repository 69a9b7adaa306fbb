// Cell router list switch testbench

`timescale 1ns / 1ps

module tb_router_lists;

  `include "ool_defs.vh"

  localparam real PI = 3.14159265358979;
  localparam int N = 2048;
  localparam int CARRIERS = 1705;
  localparam int CENTRE = 852;
  localparam int SYMBOLS = 14;
  localparam real AMPLITUDE = 12000.0;
  // One product of two cells of this amplitude, after the sums' shift by 8
  localparam real UNIT = AMPLITUDE * AMPLITUDE / 256.0;

  logic clk = 1'b0;
  logic rst = 1'b1;
  always #1 clk = ~clk;

  logic [META_DEPTH*META_W-1:0] meta_table = '0;
  logic s_bin_valid = 1'b0;
  logic s_bin_first = 1'b0;
  logic s_bin_last = 1'b0;
  logic [BIN_W-1:0] s_bin_index = '0;
  logic [FFT_DW-1:0] s_bin_i = '0;
  logic [FFT_DW-1:0] s_bin_q = '0;
  logic [FFT_TAG_W-1:0] s_bin_tag = '0;
  logic [CARRIER_W-1:0] cmap_router_addr;
  logic [CMAP_W-1:0] cmap_router_data = '0;
  logic m_cp_valid;
  logic [BRANCH_W-1:0] m_cp_branch;
  logic [SYM_W-1:0] m_cp_symbol;
  logic [ACC_W-1:0] m_cp_sum_i, m_cp_sum_q, m_cp_energy;
  logic m_tps_valid;
  logic [BRANCH_W-1:0] m_tps_branch;
  logic [SYM_W-1:0] m_tps_symbol;
  logic [ACC_W-1:0] m_tps_sum_i, m_tps_sum_q;

  ool_cell_router #(
      .NUM_BRANCHES(4)
  ) dut (
      .clk             (clk),
      .rst             (rst),
      .meta_table      (meta_table),
      .timing_drift    (16'd0),
      .s_bin_valid     (s_bin_valid),
      .s_bin_first     (s_bin_first),
      .s_bin_last      (s_bin_last),
      .s_bin_index     (s_bin_index),
      .s_bin_i         (s_bin_i),
      .s_bin_q         (s_bin_q),
      .s_bin_exp       (6'd6),
      .s_bin_tag       (s_bin_tag),
      .s_bin_log2n     (4'd11),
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
      .m_cp_upper_i    (),
      .m_cp_upper_q    (),
      .m_cp_lower_i    (),
      .m_cp_lower_q    (),
      .m_cp_top_i      (),
      .m_cp_top_q      (),
      .m_cp_bottom_i   (),
      .m_cp_bottom_q   (),
      .m_cp_drift      (),
      .m_tps_valid     (m_tps_valid),
      .m_tps_branch    (m_tps_branch),
      .m_tps_symbol    (m_tps_symbol),
      .m_tps_sum_i     (m_tps_sum_i),
      .m_tps_sum_q     (m_tps_sum_q),
      .routed_valid    (),
      .routed_symbol   ()
  );

  int errors = 0;
  int checked = 0;
  string test_name;
  string root;
  int branches;
  int gap;

  // Three list sets: A as loaded, B with every other TPS carrier, C with a
  // third of the continual pilots moved and six more next to the last and on
  // the first points of a transform, where one transform hands over to the
  // next. With +last_point the carrier of the last point takes the place of
  // the fourth from last, and with +dense C marks every carrier of the 15
  // points before the last and of the first 16.
  bit cp_list[3][CARRIERS];
  bit tps_list[3][CARRIERS];
  bit cp_sent[CARRIERS];
  bit tps_sent[CARRIERS];
  int map_of_symbol[SYMBOLS];
  int map_now = 0;
  logic [SYM_W-1:0] last_symbol = '1;

  // Channel phase per branch and carrier, data and TPS bits per symbol
  real phase[4][CARRIERS];
  bit tps_bit[SYMBOLS];
  // The symbol each branch sent last, -1 earlier its first
  int previous_sent[4];
  int previous_of[4][SYMBOLS];

  task automatic fail(input string why);
    errors++;
    $error("%s", why);
  endtask

  // Carrier map that switches lists two cycles after the first point of a
  // new symbol, as the map does after its symbol boundary
  int map_next = 0;
  bit map_flip = 1'b0;

  always @(posedge clk) begin
    cmap_router_data <= '0;
    if (cmap_router_addr < CARRIERS) begin
      cmap_router_data[CMAP_CP]  <= cp_list[map_now][cmap_router_addr];
      cmap_router_data[CMAP_TPS] <= tps_list[map_now][cmap_router_addr];
    end
    map_flip <= 1'b0;
    if (map_flip) map_now <= map_next;
    if (s_bin_valid && s_bin_first && s_bin_tag[TAG_SYMBOL_LSB+:SYM_W] != last_symbol) begin
      last_symbol <= s_bin_tag[TAG_SYMBOL_LSB+:SYM_W];
      map_next <= map_of_symbol[s_bin_tag[TAG_SYMBOL_LSB+:SYM_W]];
      map_flip <= 1'b1;
    end
  end

  task automatic read_list(input string path, output int values[$]);
    int fd, value;
    values.delete();
    fd = $fopen(path, "r");
    if (fd == 0) begin
      fail($sformatf("cannot open %s", path));
      return;
    end
    while ($fscanf(fd, "%d", value) == 1) values.push_back(value);
    $fclose(fd);
  endtask

  task automatic make_lists();
    int cp[$];
    int tps[$];
    int moved[10] = '{100, 200, 1300, 1700, 847, 848, 849, 850, 852, 853};
    if ($test$plusargs("last_point")) moved[4] = (N - 1 + CENTRE) % N;
    read_list({root, "/dv/tests/cases/tables/cp_2k.txt"}, cp);
    read_list({root, "/dv/tests/cases/tables/tps_2k.txt"}, tps);
    foreach (cp[i]) begin
      cp_list[0][cp[i]] = 1'b1;
      cp_list[1][cp[i]] = 1'b1;
      if (i % 3 != 1) cp_list[2][cp[i]] = 1'b1;
      cp_sent[cp[i]] = 1'b1;
    end
    foreach (moved[i]) begin
      cp_list[2][moved[i]] = 1'b1;
      cp_sent[moved[i]] = 1'b1;
    end
    if ($test$plusargs("dense")) begin
      for (int k = 836; k < 851; k++) cp_list[2][k] = 1'b1;
      for (int k = 852; k < 868; k++) cp_list[2][k] = 1'b1;
      foreach (cp_list[2][k]) cp_sent[k] |= cp_list[2][k];
    end
    foreach (tps[i]) begin
      tps_list[0][tps[i]] = 1'b1;
      if (i % 2 == 0) tps_list[1][tps[i]] = 1'b1;
      tps_list[2][tps[i]] = 1'b1;
      tps_sent[tps[i]] = 1'b1;
    end
    $display("%s: lists A, B and C hold %0d, %0d and %0d continual pilots, %0d, %0d and %0d TPS cells",
             test_name, count(cp_list[0]), count(cp_list[1]), count(cp_list[2]),
             count(tps_list[0]), count(tps_list[1]), count(tps_list[2]));
  endtask

  function automatic int count(input bit list[CARRIERS]);
    count = 0;
    foreach (list[k]) count += list[k];
  endfunction

  // Carriers kept as continual pilots and as TPS cells under a map
  function automatic int kept_cp(input int map);
    return count(cp_list[map]);
  endfunction

  function automatic int kept_tps(input int map);
    kept_tps = 0;
    for (int k = 0; k < CARRIERS; k++) kept_tps += tps_list[map][k] && !cp_list[map][k];
  endfunction

  // One forward transform: pilots keep their phase, TPS cells flip with the
  // symbol's bit, data cells take a random phase
  task automatic send_transform(input int branch, input int index);
    real arg;
    for (int bin = 0; bin < N; bin++) begin
      int k;
      k = (bin + CENTRE) % N;
      arg = 2.0 * PI * $urandom() / 4294967296.0;
      if (k < CARRIERS) begin
        if (cp_sent[k]) arg = phase[branch][k];
        else if (tps_sent[k]) arg = phase[branch][k] + (tps_bit[index] ? PI : 0.0);
      end
      s_bin_valid <= 1'b1;
      s_bin_first <= (bin == 0);
      s_bin_last  <= (bin == N - 1);
      s_bin_index <= bin[BIN_W-1:0];
      s_bin_i     <= FFT_DW'($rtoi(AMPLITUDE * $cos(arg)));
      s_bin_q     <= FFT_DW'($rtoi(AMPLITUDE * $sin(arg)));
      s_bin_tag   <= {KIND_FORWARD, branch[BRANCH_W-1:0], index[15:0]};
      @(posedge clk);
    end
  endtask

  // Stop the bin stream. Call this only ahead of a wait, because Verilator can
  // let this nonblocking clear win over a set from the next transform in the
  // same time step.
  task automatic stop_bins();
    s_bin_valid <= 1'b0;
    s_bin_first <= 1'b0;
    s_bin_last  <= 1'b0;
  endtask

  // Check every report against the lists of the branch's previous transform
  always @(posedge clk) begin
    if (m_cp_valid) begin
      int b, l, earlier, want_cp, want_tps, tps_want_sign;
      real score, cp_pairs, tps_pairs, tps_real;
      b = m_cp_branch;
      l = m_cp_symbol;
      earlier = previous_of[b][l];
      if (!m_tps_valid || m_tps_branch != m_cp_branch || m_tps_symbol != m_cp_symbol)
        fail($sformatf("branch %0d symbol %0d: no TPS report beside the continual-pilot one", b, l));
      if (earlier < 0) begin
        $display("%s: branch %0d symbol %0d: first transform, energy %0d", test_name, b, l,
                 $signed(m_cp_energy));
        if (m_cp_energy != 0) fail($sformatf("branch %0d symbol %0d: products from an empty list", b, l));
      end else if (earlier == l - 1) begin
        want_cp = kept_cp(map_of_symbol[earlier]);
        want_tps = kept_tps(map_of_symbol[earlier]);
        score = $sqrt(1.0 * $signed(m_cp_sum_i) * $signed(m_cp_sum_i)
                      + 1.0 * $signed(m_cp_sum_q) * $signed(m_cp_sum_q)) / $signed(m_cp_energy);
        cp_pairs = $signed(m_cp_energy) / UNIT;
        tps_real = $signed(m_tps_sum_i);
        tps_pairs = (tps_real < 0.0 ? -tps_real : tps_real) / UNIT;
        tps_want_sign = (tps_bit[l] != tps_bit[earlier]) ? -1 : 1;
        $display("%s: branch %0d symbol %0d (lists %s to %s): score %.4f, %.2f of %0d pilot pairs, TPS %.2f of %0d pairs, sign %0d",
                 test_name, b, l, map_name(map_of_symbol[earlier]), map_name(map_of_symbol[l]),
                 score, cp_pairs, want_cp, tps_pairs, want_tps, tps_real < 0.0 ? -1 : 1);
        checked++;
        if (score < 0.999) fail($sformatf("branch %0d symbol %0d: continual-pilot score %.4f", b, l, score));
        if (cp_pairs < want_cp - 0.05 || cp_pairs > want_cp + 0.05)
          fail($sformatf("branch %0d symbol %0d: %.2f pilot pairs, expected %0d", b, l, cp_pairs, want_cp));
        if (tps_pairs < want_tps - 0.05 || tps_pairs > want_tps + 0.05)
          fail($sformatf("branch %0d symbol %0d: %.2f TPS pairs, expected %0d", b, l, tps_pairs, want_tps));
        if ((tps_real < 0.0 ? -1 : 1) != tps_want_sign)
          fail($sformatf("branch %0d symbol %0d: TPS decision %0d, expected %0d", b, l,
                         tps_real < 0.0 ? 1 : 0, tps_want_sign < 0));
      end else begin
        $display("%s: branch %0d symbol %0d after a break from symbol %0d, not checked", test_name,
                 b, l, earlier);
      end
    end
  end

  function automatic string map_name(input int map);
    return map == 0 ? "A" : (map == 1 ? "B" : "C");
  endfunction

  initial begin
    int skipped;
    if (!$value$plusargs("test=%s", test_name)) test_name = "router_lists";
    if (!$value$plusargs("root=%s", root)) root = "../../..";
    if (!$value$plusargs("branches=%d", branches)) branches = 4;
    if (!$value$plusargs("gap=%d", gap)) gap = 0;
    make_lists();
    foreach (phase[b, k]) phase[b][k] = 2.0 * PI * $urandom() / 4294967296.0;
    foreach (tps_bit[l]) tps_bit[l] = $urandom() & 1;
    // A to B, back to A, to C, then B, every switch in its own symbol
    map_of_symbol = '{0, 0, 0, 1, 1, 1, 0, 0, 2, 2, 2, 1, 0, 0};
    foreach (previous_sent[b]) previous_sent[b] = -1;
    repeat (10) @(posedge clk);
    rst <= 1'b0;
    repeat (10) @(posedge clk);

    // Branch 2 misses symbol 9 when four branches run, so that its next
    // transform pairs across a break and the one after must be whole again
    skipped = (branches == 4) ? 2 : -1;
    $display("%s: %0d branches, %0d idle cycles between transforms", test_name, branches, gap);
    for (int l = 0; l < SYMBOLS; l++) begin
      for (int b = 0; b < branches; b++) begin
        if (b == skipped && l == 9) continue;
        previous_of[b][l] = previous_sent[b];
        send_transform(b, l);
        previous_sent[b] = l;
        if (gap > 0) begin
          stop_bins();
          repeat (gap) @(posedge clk);
        end
      end
    end
    stop_bins();
    repeat (200) @(posedge clk);

    $display("%s: %0d reports checked", test_name, checked);
    if (checked < (SYMBOLS - 1) * branches - 2) fail($sformatf("only %0d reports checked", checked));
    if (errors == 0) $display("PASS %s", test_name);
    else $error("FAIL %s: %0d errors", test_name, errors);
    $finish;
  end

  initial begin
    repeat (2000000) @(posedge clk);
    $error("FAIL %s: watchdog", test_name);
    $finish;
  end

endmodule
