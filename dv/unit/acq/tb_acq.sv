// Acquisition unit test

module tb_acq;

`ifdef ACQ_SMALL
  localparam int NumBranches = 2;
  localparam int FftLog2Max = 11;
`else
  localparam int NumBranches = 4;
  localparam int FftLog2Max = 13;
`endif
  localparam int MaxSamples = 1 << 18;
  localparam int MaxWords = 1 << 19;
  localparam int MaxPilots = 256;
  localparam int TapBranches = 4;
  localparam int SampleCycles = 10;
  localparam int TransformGap = 16;
  localparam longint WatchdogCycles = 64'd12_000_000;

  string test_name;
  string root;
  string folder;
  int reset_at;
  int restart_at;
  bit search_restart;
  bit first_attempt;
  bit table_swap;
  int seed;
  int errors;
  longint cycle;

  logic clk = 1'b0;
  logic rst;
  always #1 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  task automatic fail(string text);
    errors++;
    $error("%s", text);
  endtask

  // DUT ports
  logic [NumBranches-1:0] branch_en;
  logic force_mode_en;
  logic force_mode;
  logic force_guard_en;
  logic [1:0] force_guard;
  logic [10:0] search_range_2k;
  logic [10:0] search_range_8k;
  logic [7:0] int_margin;
  logic tap_valid;
  logic [1:0] tap_branch;
  logic [31:0] tap_count;
  logic [11:0] tap_i;
  logic [11:0] tap_q;
  logic [11:0] tap_i_2k;
  logic [11:0] tap_q_2k;
  logic [11:0] tap_i_8k;
  logic [11:0] tap_q_8k;
  logic bin_valid;
  logic bin_first;
  logic bin_last;
  logic [12:0] bin_index;
  logic [17:0] bin_i;
  logic [17:0] bin_q;
  logic [5:0] bin_exp;
  logic [18:0] bin_tag;
  logic [3:0] bin_log2n;
  logic cp_rd_mode;
  logic [7:0] cp_rd_index;
  logic [12:0] cp_rd_carrier;
  logic [7:0] cp_count_2k;
  logic [7:0] cp_count_8k;
  logic cp_busy = 1'b0;
  logic start;
  logic det_valid;
  logic det_mode;
  logic [1:0] det_guard;
  logic [31:0] det_start;
  logic [15:0] det_cfo;
  logic search_start;
  logic int_valid;
  logic int_fail;
  logic [10:0] int_offset;
  logic phase_start;
  logic phase_valid;
  logic [1:0] phase;
  logic monitor_en;
  logic mode_mismatch;

  ool_acquisition #(
      .NUM_BRANCHES(NumBranches),
      .FFT_LOG2_MAX(FftLog2Max)
  ) u_dut (
      .clk            (clk),
      .rst            (rst),
      .branch_en      (branch_en),
      .force_mode_en  (force_mode_en),
      .force_mode     (force_mode),
      .force_guard_en (force_guard_en),
      .force_guard    (force_guard),
      .search_range_2k(search_range_2k),
      .search_range_8k(search_range_8k),
      .int_margin     (int_margin),
      .s_tap_valid    (tap_valid),
      .s_tap_branch   (tap_branch),
      .s_tap_count    (tap_count),
      .s_tap_i        (tap_i),
      .s_tap_q        (tap_q),
      .s_tap_i_2k     (tap_i_2k),
      .s_tap_q_2k     (tap_q_2k),
      .s_tap_i_8k     (tap_i_8k),
      .s_tap_q_8k     (tap_q_8k),
      .s_bin_valid    (bin_valid),
      .s_bin_first    (bin_first),
      .s_bin_last     (bin_last),
      .s_bin_index    (bin_index),
      .s_bin_i        (bin_i),
      .s_bin_q        (bin_q),
      .s_bin_exp      (bin_exp),
      .s_bin_tag      (bin_tag),
      .s_bin_log2n    (bin_log2n),
      .cp_rd_mode     (cp_rd_mode),
      .cp_rd_index    (cp_rd_index),
      .cp_rd_carrier  (cp_rd_carrier),
      .cp_count_2k    (cp_count_2k),
      .cp_count_8k    (cp_count_8k),
      .cp_busy        (cp_busy),
      .start          (start),
      .det_valid      (det_valid),
      .det_mode       (det_mode),
      .det_guard      (det_guard),
      .det_start      (det_start),
      .det_cfo        (det_cfo),
      .det_lag        (),
      .search_start   (search_start),
      .int_valid      (int_valid),
      .int_fail       (int_fail),
      .int_offset     (int_offset),
      .phase_start    (phase_start),
      .phase_valid    (phase_valid),
      .phase          (phase),
      .monitor_en     (monitor_en),
      .mode_mismatch  (mode_mismatch)
  );

  // Vectors
  logic [95:0] taps_mem[MaxSamples];
  logic [79:0] bins_mem[MaxWords];
  logic [12:0] cp_table[2][MaxPilots];
  int cp_size[2];
  longint case_value[string];

  // Continual-pilot table port, one cycle of latency
  always @(posedge clk) cp_rd_carrier <= cp_table[cp_rd_mode][cp_rd_index];

  task automatic read_pilots(int mode, string path);
    int fd;
    int carrier;
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", path);
    cp_size[mode] = 0;
    while ($fscanf(
        fd, "%d", carrier
    ) == 1) begin
      cp_table[mode][cp_size[mode]] = 13'(carrier);
      cp_size[mode]++;
    end
    $fclose(fd);
  endtask

  task automatic read_case(string path);
    int fd;
    string key;
    longint value;
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", path);
    while ($fscanf(fd, "%s %d", key, value) == 2) case_value[key] = value;
    $fclose(fd);
  endtask

  function automatic longint get(string key);
    if (!case_value.exists(key)) $fatal(1, "case file has no %s", key);
    return case_value[key];
  endfunction

  // Detection results as seen at the ports
  int samples_fed;
  int det_sample;
  bit det_seen;
  int det_count_pulses;
  logic det_mode_seen;
  logic [1:0] det_guard_seen;
  logic [31:0] det_start_seen;
  logic [15:0] det_cfo_seen;
  int mismatch_count;
  int int_pulses;
  bit int_valid_seen;
  logic [10:0] int_offset_seen;
  bit phase_seen;
  logic [1:0] phase_value_seen;
  logic [2:0] det_lag_seen;
  logic [11:0] det_lead_seen;
  logic [11:0] det_tail_seen;

  always @(posedge clk) begin
    if (det_valid) begin
      det_seen <= 1'b1;
      det_count_pulses <= det_count_pulses + 1;
      det_sample <= samples_fed;
      det_mode_seen <= det_mode;
      det_guard_seen <= det_guard;
      det_start_seen <= det_start;
      det_cfo_seen <= det_cfo;
      det_lag_seen <= u_dut.u_peak.det_lag;
      det_lead_seen <= u_dut.det_lead;
      det_tail_seen <= u_dut.det_tail;
    end
    if (mode_mismatch) mismatch_count <= mismatch_count + 1;
    if (int_valid || int_fail) begin
      int_pulses <= int_pulses + 1;
      int_valid_seen <= int_valid;
      int_offset_seen <= int_offset;
    end
    if (phase_valid) begin
      phase_seen <= 1'b1;
      phase_value_seen <= phase;
    end
  end

  function automatic logic [11:0] tap_field(int index, int branch, bit quadrature);
    if (index < 0) return 12'd0;
    return taps_mem[index][24*branch+12*quadrature+:12];
  endfunction

  // Feed one sample of every tap branch, every other cycle
  task automatic feed_sample(int index, logic [31:0] count);
    for (int branch = 0; branch < TapBranches; branch++) begin
      tap_valid <= 1'b1;
      tap_branch <= 2'(branch);
      tap_count <= count;
      tap_i <= tap_field(index, branch, 0);
      tap_q <= tap_field(index, branch, 1);
      tap_i_2k <= tap_field(index - 2048, branch, 0);
      tap_q_2k <= tap_field(index - 2048, branch, 1);
      tap_i_8k <= tap_field(index - 8192, branch, 0);
      tap_q_8k <= tap_field(index - 8192, branch, 1);
      @(posedge clk);
      tap_valid <= 1'b0;
      @(posedge clk);
    end
    repeat (SampleCycles - 2 * TapBranches) @(posedge clk);
  endtask

  // Stream FFT output words, one per cycle, with a gap between transforms
  task automatic feed_bins(int first, int last);
    for (int word = first; word < last; word++) begin
      logic [79:0] value;
      value = bins_mem[word];
      bin_valid <= 1'b1;
      bin_i <= value[17:0];
      bin_q <= value[35:18];
      bin_index <= value[48:36];
      bin_last <= value[49];
      bin_first <= value[50];
      bin_exp <= value[56:51];
      bin_log2n <= value[60:57];
      bin_tag <= value[79:61];
      @(posedge clk);
      if (value[49]) begin
        bin_valid <= 1'b0;
        repeat (TransformGap) @(posedge clk);
      end
    end
    bin_valid <= 1'b0;
  endtask

  // Peak trace (+trace)
  bit trace;
  initial trace = $test$plusargs("trace");
  always @(posedge clk) begin
    if (trace && u_dut.u_peak.p3_emit_reg) begin
      $display("[%0d] peak slot %0d lag %0d count %0d spacing %0d floor %0d run %0d num %0d den %0d",
               cycle, u_dut.u_peak.p3_slot_reg, u_dut.u_peak.p3_lag_reg,
               u_dut.u_peak.p3_count_reg - 32'(case_value["count_base"]),
               u_dut.u_peak.spacing_reg, u_dut.u_peak.p3_floor_ok_reg, u_dut.u_peak.p3_run_reg,
               u_dut.u_peak.p2_num_reg, u_dut.u_peak.p2_den_reg);
    end
  end

  // Error of det_cfo against the offset measured over lag N - 2 + lag
  function automatic int cfo_error_at(logic [15:0] cfo, int lag);
    logic [15:0] expect_value;
    expect_value = 16'((get("offset_x65536") * (get("n_fft") + lag - 2)) / get("n_fft"));
    return int'($signed(cfo - expect_value));
  endfunction

  // A list copy as the host makes it: busy from the activation, one entry a
  // cycle from the third cycle over all 256 words (2K entries first), and one
  // more cycle while the counts switch. The new list is the old one moved up
  // by SwapShift carriers, so a search that reads only the new list finds the
  // offset less SwapShift.
  localparam int SwapShift = 3;
  logic [12:0] cp_saved[2][MaxPilots];

  task automatic copy_moved_list(int delay);
    cp_saved = cp_table;
    wait (u_dut.u_search.state_reg == 3);
    repeat (delay) @(posedge clk);
    $display("[%0d] %s: list copy starts %0d cycles into the correlation", cycle, test_name, delay);
    cp_busy <= 1'b1;
    repeat (2) @(posedge clk);
    for (int word = 0; word < 256; word++) begin
      if (word < 64) cp_table[0][word] = cp_saved[0][word] + 13'(SwapShift);
      else cp_table[1][word-64] = cp_saved[1][word-64] + 13'(SwapShift);
      @(posedge clk);
    end
    @(posedge clk);
    cp_busy <= 1'b0;
    $display("[%0d] %s: list copy ends", cycle, test_name);
  endtask

  // Wait for int_valid or int_fail
  task automatic wait_int_result(output int cycles);
    cycles = 0;
    while (int_pulses == 0 && cycles < 200000) begin
      @(posedge clk);
      cycles++;
    end
  endtask

  // Watchdog
  initial begin
    wait (cycle > WatchdogCycles);
    $error("watchdog expired at cycle %0d", cycle);
    $display("FAIL %s: watchdog", test_name);
    $finish;
  end

  // Run one case: generate its vectors, acquire, search and find the phase
  task automatic run_case(int number, string case_args, bit first);
    bit swapped = 0;
    string command;
    int status;
    longint samples;
    longint count_base;
    longint monitor_samples;
    longint window0;
    longint period;
    longint offset_x1024;
    longint error_x1024;
    longint lag_error_x1024;
    int symbol_len;
    int guard_len;
    int cfo_error;
    int cfo_other;
    int lag_step;
    bit cfo_between;
    logic [15:0] cfo_expect;
    int wait_cycles;
    int mode;
    int start_sample;
    int attempts;
    int needed;
    int position;

    samples_fed = 0;
    det_seen = 0;
    det_count_pulses = 0;
    mismatch_count = 0;
    int_pulses = 0;
    phase_seen = 0;
    case_value.delete();
    for (int i = 0; i < case_args.len(); i++) begin
      if (case_args[i] == ",") case_args[i] = " ";
    end

    // Generate vectors
    folder = $sformatf("acq_vectors_%0d", number);
    command = $sformatf("python3 %s/dv/unit/acq/gen_acq.py %s --seed %0d -o %s", root, case_args,
                        seed, folder);
    $display("[%0d] %s: case %0d: %s", cycle, test_name, number, command);
    status = $system(command);
    if (status != 0) $fatal(1, "vector generator exit %0d", status);
    read_case({folder, "/case.txt"});
    $readmemh({folder, "/taps.hex"}, taps_mem);
    $readmemh({folder, "/bins.hex"}, bins_mem);
    samples = get("samples");
    count_base = get("count_base");
    monitor_samples = get("monitor_samples");
    mode = int'(get("mode"));
    symbol_len = int'(get("symbol_len"));
    guard_len = int'(get("guard_len"));

    // Configure; later cases restart with start alone
    if (first) rst = 1'b1;
    monitor_en = 1'b0;
    branch_en = NumBranches'(get("branch_mask"));
    force_mode_en = get("force_mode_en") != 0;
    force_mode = mode[0];
    force_guard_en = get("force_guard_en") != 0;
    force_guard = 2'(get("guard"));
    search_range_2k = 11'(get("range_2k"));
    search_range_8k = 11'(get("range_8k"));
    int_margin = 8'(get("margin"));
    repeat (8) @(posedge clk);
    rst <= 1'b0;
    repeat (4) @(posedge clk);

    // Guard correlation
    $display("[%0d] %s: guard correlation over %0d samples", cycle, test_name, samples);
    start <= 1'b1;
    @(posedge clk);
    start <= 1'b0;
    start_sample = 0;
    for (int index = 0; index < samples; index++) begin
      // Reset or restart in mid-stream, then start in the first cycle after it
      if (index == reset_at || index == restart_at) begin
        $display("[%0d] %s: %s after %0d samples", cycle, test_name,
                 index == reset_at ? "reset" : "restart", index);
        if (index == reset_at) begin
          tap_valid <= 1'b1;
          rst <= 1'b1;
          @(posedge clk);
          tap_valid <= 1'b0;
          repeat (3) @(posedge clk);
          rst <= 1'b0;
          @(posedge clk);
        end
        start <= 1'b1;
        @(posedge clk);
        start <= 1'b0;
        start_sample = index;
        if (det_seen) fail("detection before the restart");
      end
      feed_sample(index, 32'(count_base + index));
      samples_fed = index + 1;
      if (det_seen) begin
        monitor_en <= 1'b1;
        if (samples_fed >= det_sample + monitor_samples) break;
      end
      if (index % 4096 == 4095) $display("[%0d] %s: %0d samples fed", cycle, test_name, index + 1);
    end
    repeat (64) @(posedge clk);
    monitor_en <= 1'b0;

    if (!det_seen) begin
      fail("no detection");
    end else begin
      window0 = get("window0_x1024");
      period = get("period_x1024");
      offset_x1024 = longint'(32'(det_start_seen - 32'(count_base))) * 1024 - window0;
      error_x1024 = offset_x1024 - ((offset_x1024 + period / 2) / period) * period;
      if (offset_x1024 + period / 2 < 0) error_x1024 = error_x1024 - period;
      // The phase is measured over the chosen lag, N - 2 + det_lag samples
      cfo_expect = 16'((get("offset_x65536") * (get("n_fft") + longint'(det_lag_seen) - 2)) /
                       get("n_fft"));
      cfo_error = int'($signed(det_cfo_seen - cfo_expect));
      // Peaks of one run may choose neighbouring lags near a lag midpoint, and
      // det_cfo then lies between their values
      cfo_between = 0;
      lag_step = int'((get("offset_x65536") < 0 ? -get("offset_x65536") : get("offset_x65536")) /
                      get("n_fft")) + 1;
      for (int other = int'(det_lag_seen) - 1; other <= int'(det_lag_seen) + 1; other += 2) begin
        if (mode != 0 && other >= 0 && other <= 4) begin
          cfo_other = cfo_error_at(det_cfo_seen, other);
          if (((cfo_other < 0) != (cfo_error < 0) && cfo_other - cfo_error <= lag_step &&
               cfo_error - cfo_other <= lag_step) ||
              (cfo_other >= -get("cfo_tolerance") && cfo_other <= get("cfo_tolerance")))
            cfo_between = 1;
        end
      end
      lag_error_x1024 = longint'(det_lag_seen) * 1024 - get("lag_expect_x1024");
      $display("[%0d] %s: detected mode %0d guard %0d after %0d samples (%0d.%0d symbols)", cycle,
               test_name, det_mode_seen, det_guard_seen, det_sample, det_sample / symbol_len,
               (det_sample % symbol_len) * 10 / symbol_len);
      $display("[%0d] %s: start error %0d/1024 samples, cfo %0d expected %0d, lag %0d expected %0d/1024",
               cycle, test_name, error_x1024, $signed(det_cfo_seen), $signed(cfo_expect),
               det_lag_seen, get("lag_expect_x1024"));
      if (det_mode_seen != mode[0]) fail("wrong mode");
      if (det_guard_seen != 2'(get("guard"))) fail("wrong guard");
      if (error_x1024 < -16 * 1024 || error_x1024 > 16 * 1024)
        fail("symbol start out of tolerance");
      if ((cfo_error < -get("cfo_tolerance") || cfo_error > get("cfo_tolerance")) && !cfo_between)
        fail("fractional offset out of tolerance");
      if (det_count_pulses != 1) fail($sformatf("det_valid pulsed %0d times", det_count_pulses));
      // The chosen 8K lag must be the nearest unless the copy lies near a midpoint
      if (mode != 0 && (lag_error_x1024 < -768 || lag_error_x1024 > 768)) fail("wrong 8K lag");
      if (mode == 0 && det_lag_seen != 3'd2) fail("2K peak reported an outer lag");
      // The stronger path comes first and the echo lies G/4 later. A lead that
      // the window loop takes (above N/32) must not move the window by more
      // than the echo leaves of the guard, 3G/4 less the backoff of 16.
      $display("[%0d] %s: lead %0d at detection (N/32 = %0d, limit %0d)", cycle, test_name,
               det_lead_seen, get("n_fft") / 32, (get("n_fft") >> (5 - det_guard_seen)) * 3 / 4 - 16);
      if (det_lead_seen > get("n_fft") / 32 &&
          det_lead_seen >= (get("n_fft") >> (5 - det_guard_seen)) * 3 / 4 - 16)
        fail("lead of a first path ahead of the strongest");
      // The default echo, 6 dB down at G/4, leaves no tail above the noise of
      // the edge, which reaches L on short guards. A case with a stronger
      // late echo states its tail. The noise of the correlation keeps the
      // metric above the threshold longer, so the tail may read up to G/4
      // late and G/8 early.
      $display("[%0d] %s: tail %0d at detection, expected %0d", cycle, test_name, det_tail_seen,
               get("tail_expect"));
      if (get("tail_expect") >= 0 && (det_tail_seen > get("tail_expect") +
          (get("n_fft") >> (7 - det_guard_seen)) || det_tail_seen + (get("n_fft") >> (8 -
          det_guard_seen)) < get("tail_expect")))
        fail("tail of the late echo out of tolerance");
    end
    if (get("expect_mismatch") != 0 && mismatch_count == 0) fail("no mode mismatch reported");
    if (get("expect_mismatch") == 0 && mismatch_count != 0)
      fail($sformatf("%0d unexpected mode mismatches", mismatch_count));
    $display("[%0d] %s: %0d mode mismatch pulses", cycle, test_name, mismatch_count);

    // Integer search over two transforms of each enabled branch, four in 8K at
    // an outer lag, retried on the next symbols after int_fail as the
    // supervisor does
    attempts = int'(get("attempts"));
    needed = (mode != 0 && det_lag_seen != 3'd2) ? 4 : 2;
    position = 0;
    for (int attempt = 0; attempt < attempts; attempt++) begin
      $display("[%0d] %s: integer search, attempt %0d", cycle, test_name, attempt + 1);
      int_pulses = 0;
      search_start <= 1'b1;
      @(posedge clk);
      search_start <= 1'b0;
      // Abandon the first search after one transform and start again
      if (search_restart && attempt == 0) begin
        feed_bins(0, 1 << (get("mode") != 0 ? 13 : 11));
        $display("[%0d] %s: integer search restarted", cycle, test_name);
        search_start <= 1'b1;
        @(posedge clk);
        search_start <= 1'b0;
      end
      if (table_swap && attempt == 0 && number == 1) begin
        fork
          copy_moved_list(1360);
        join_none
      end
      feed_bins(int'(get($sformatf("words_%0d", position))), int'(get(
                $sformatf("words_%0d", position + needed))));
      position += needed;
      wait_int_result(wait_cycles);
      if (table_swap && attempt == 0 && number == 1) begin
        wait (!cp_busy);
        cp_table = cp_saved;
        swapped = 1;
      end
      if (int_pulses != 1) begin
        fail($sformatf("integer search gave %0d results", int_pulses));
        break;
      end
      $display(
          "[%0d] %s: integer search %s offset %0d expected %0d, %0d cycles after the last point",
          cycle, test_name, int_valid_seen ? "valid" : "failed its margin",
          $signed(int_offset_seen), get("int_expect"), wait_cycles);
      if (int_valid_seen) begin
        $display("[%0d] %s: integer search took %0d symbols", cycle, test_name, position);
        if ($signed(int_offset_seen) != get("int_expect") - (swapped ? SwapShift : 0))
          fail($sformatf("wrong integer offset%s", swapped ? " after the list copy" : ""));
        if (first_attempt && attempt != 0) fail("integer search needed a retry");
        break;
      end
      if (attempt == attempts - 1) fail("integer search failed on every attempt");
    end

    // Scattered-pilot phase over one transform of each enabled branch
    $display("[%0d] %s: pilot phase", cycle, test_name);
    phase_start <= 1'b1;
    @(posedge clk);
    phase_start <= 1'b0;
    position = int'(get("search_symbols"));
    feed_bins(int'(get($sformatf("words_%0d", position))), int'(get(
              $sformatf("words_%0d", position + 1))));
    wait_cycles = 0;
    while (!phase_seen && wait_cycles < 1000) begin
      @(posedge clk);
      wait_cycles++;
    end
    if (!phase_seen) begin
      fail("no pilot phase");
    end else begin
      $display("[%0d] %s: pilot phase %0d expected %0d, 1 symbol", cycle, test_name,
               phase_value_seen, get("phase_expect"));
      if (phase_value_seen != 2'(get("phase_expect"))) fail("wrong pilot phase");
    end
    $display("[%0d] %s: case %0d done, %0d errors so far", cycle, test_name, number, errors);
  endtask

  initial begin
    string case_args;

    errors = 0;
    cycle = 0;
    if (!$value$plusargs("test=%s", test_name)) test_name = "acq";
    if (!$value$plusargs("root=%s", root)) root = "../../..";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("reset_at=%d", reset_at)) reset_at = -1;
    if (!$value$plusargs("restart_at=%d", restart_at)) restart_at = -1;
    search_restart = $test$plusargs("search_restart");
    first_attempt = $test$plusargs("first_attempt");
    table_swap = $test$plusargs("table_swap");
    read_pilots(0, {root, "/dv/tests/cases/tables/cp_2k.txt"});
    read_pilots(1, {root, "/dv/tests/cases/tables/cp_8k.txt"});

    // Idle ports
    rst = 1'b1;
    tap_valid = 1'b0;
    tap_branch = '0;
    tap_count = '0;
    {tap_i, tap_q, tap_i_2k, tap_q_2k, tap_i_8k, tap_q_8k} = '0;
    bin_valid = 1'b0;
    {bin_first, bin_last, bin_index, bin_i, bin_q, bin_exp, bin_tag, bin_log2n} = '0;
    start = 1'b0;
    search_start = 1'b0;
    phase_start = 1'b0;
    monitor_en = 1'b0;
    cp_count_2k = 8'(cp_size[0]);
    cp_count_8k = 8'(cp_size[1]);

    // One case per +gen, +gen2 and +gen3, each a full acquisition
    if (!$value$plusargs("gen=%s", case_args)) case_args = "--mode,2k,--guard,4";
    run_case(1, case_args, 1'b1);
    if ($value$plusargs("gen2=%s", case_args)) run_case(2, case_args, 1'b0);
    if ($value$plusargs("gen3=%s", case_args)) run_case(3, case_args, 1'b0);

    if (errors == 0) $display("PASS %s", test_name);
    else $display("FAIL %s: %0d errors", test_name, errors);
    $finish;
  end

endmodule
