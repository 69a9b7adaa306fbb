// Tracking unit testbench

`timescale 1ns / 1ps

module tb_tracking;

  localparam int NB = 4;
  localparam int META_W = 132;
  localparam int META_VALID_LSB = 19, META_OFFSET_LSB = 103, META_LIVE = 123;
  localparam real PI = 3.14159265358979;
  localparam int WATCHDOG = 2000000;

  // Nominal words for 20.3685 MHz ADC and 64/7 MHz elementary rate
  localparam logic [31:0] NCO_IF = 32'h396D_0000;
  localparam logic [31:0] NCO_CARRIER = 32'd941343;
  localparam logic [31:0] RATE_NOMINAL = 32'd1196012000;

  logic clk = 1'b0;
  logic rst = 1'b1;
  always #1 clk = ~clk;

  logic mode = 1'b1;
  logic [1:0] guard = 2'd2;
  logic load = 1'b0;
  logic restart = 1'b0;
  logic [7:0] path_fraction = 8'd32;
  logic enable = 1'b0;
  logic [15:0] det_cfo = 16'd0;
  logic [2:0] det_lag = 3'd2;
  logic [11:0] det_lead = 12'd0;
  logic [11:0] det_tail = 12'd0;
  logic int_valid = 1'b0;
  logic [10:0] int_offset = 11'd0;
  logic [16*META_W-1:0] meta_table = '0;
  logic s_cp_valid = 0;
  logic [1:0] s_cp_branch = 0;
  logic [15:0] s_cp_symbol = 0;
  logic [31:0] s_cp_sum_i = 0, s_cp_sum_q = 0;
  logic [31:0] s_cp_upper_i = 0, s_cp_upper_q = 0, s_cp_lower_i = 0, s_cp_lower_q = 0;
  logic [31:0] s_cp_top_i = 0, s_cp_top_q = 0, s_cp_bottom_i = 0, s_cp_bottom_q = 0;
  logic [15:0] s_cp_drift = 0;
  logic s_bin_valid = 0, s_bin_first = 0, s_bin_last = 0;
  logic [12:0] s_bin_index = 0;
  logic [17:0] s_bin_i = 0, s_bin_q = 0;
  logic [ 5:0] s_bin_exp = 0;
  logic [18:0] s_bin_tag = 0;
  logic [ 3:0] s_bin_log2n = 4'd11;
  logic [32*NB-1:0] nco_freq, cfo;
  logic [31:0] rate_step, clock_offset;
  logic win_adj_valid;
  logic [15:0] win_adj, timing_drift;
  logic settled, carrier_settled;

  ool_tracking #(
      .NUM_BRANCHES(NB),
      .FFT_LOG2_MAX(13)
  ) dut (
      .clk           (clk),
      .rst           (rst),
      .nco_if        (NCO_IF),
      .nco_carrier   (NCO_CARRIER),
      .rate_nominal  (RATE_NOMINAL),
      .loop_carrier  (16'h0804),
      .loop_clock    (16'h0703),
      .window_backoff(8'd16),
      .path_fraction (path_fraction),
      .mode          (mode),
      .guard         (guard),
      .load          (load),
      .restart       (restart),
      .enable        (enable),
      .det_cfo       (det_cfo),
      .det_lag       (det_lag),
      .det_lead      (det_lead),
      .det_tail      (det_tail),
      .int_valid     (int_valid),
      .int_offset    (int_offset),
      .meta_table    (meta_table),
      .s_cp_valid    (s_cp_valid),
      .s_cp_branch   (s_cp_branch),
      .s_cp_symbol   (s_cp_symbol),
      .s_cp_sum_i    (s_cp_sum_i),
      .s_cp_sum_q    (s_cp_sum_q),
      .s_cp_upper_i  (s_cp_upper_i),
      .s_cp_upper_q  (s_cp_upper_q),
      .s_cp_lower_i  (s_cp_lower_i),
      .s_cp_lower_q  (s_cp_lower_q),
      .s_cp_top_i    (s_cp_top_i),
      .s_cp_top_q    (s_cp_top_q),
      .s_cp_bottom_i (s_cp_bottom_i),
      .s_cp_bottom_q (s_cp_bottom_q),
      .s_cp_drift    (s_cp_drift),
      .s_bin_valid   (s_bin_valid),
      .s_bin_first   (s_bin_first),
      .s_bin_last    (s_bin_last),
      .s_bin_index   (s_bin_index),
      .s_bin_i       (s_bin_i),
      .s_bin_q       (s_bin_q),
      .s_bin_exp     (s_bin_exp),
      .s_bin_tag     (s_bin_tag),
      .s_bin_log2n   (s_bin_log2n),
      .nco_freq      (nco_freq),
      .rate_step     (rate_step),
      .win_adj_valid (win_adj_valid),
      .win_adj       (win_adj),
      .timing_drift  (timing_drift),
      .cfo           (cfo),
      .clock_offset  (clock_offset),
      .settled       (settled),
      .carrier_settled(carrier_settled)
  );

  int errors = 0;
  string root;
  bit realistic_cp = 0;
  string test_name;
  initial if (!$value$plusargs("test=%s", test_name)) test_name = "tracking";
  int offset_now = 0;

  task automatic fail(input string why);
    errors++;
    $error("%s", why);
  endtask

  task automatic write_meta(input int index, input logic [3:0] valid, input int offset);
    logic [META_W-1:0] e;
    e = '0;
    e[15:0] = index[15:0];
    e[META_VALID_LSB+:4] = valid;
    e[META_OFFSET_LSB+:16] = offset[15:0];
    e[META_LIVE] = 1'b1;
    meta_table[(index%16)*META_W+:META_W] = e;
  endtask

  function automatic logic [31:0] to_fixed(input real value);
    return $rtoi(value);
  endfunction

  task automatic pulse_load(input logic new_mode, input logic [1:0] new_guard,
                            input real cfo_carriers);
    mode <= new_mode;
    guard <= new_guard;
    det_cfo <= 16'($rtoi(cfo_carriers * 65536.0));
    load <= 1'b1;
    @(posedge clk);
    load <= 1'b0;
    repeat (10) @(posedge clk);
  endtask

  // Continual-pilot carriers of the project's tables
  int cp_2k[$];
  int cp_8k[$];

  task automatic read_cp(input string path, inout int carriers[$]);
    int fd, value;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      fail($sformatf("cannot open %s", path));
      return;
    end
    while ($fscanf(fd, "%d", value) == 1) carriers.push_back(value);
    $fclose(fd);
    $display("tracking: %0d continual pilots in %s", carriers.size(), path);
  endtask

  // Two-path Rayleigh channel per branch, sums of sinusoids
  localparam int RAYS = 12;
  real ray_angle[NB][2][RAYS];
  real ray_phase[NB][2][RAYS];
  real path_power[2] = '{1.0, 0.25};
  real path_delay[2] = '{0.0, 128.0};
  real doppler_hz = 0.0;
  real symbol_time = 0.0;
  real noise_sigma = 0.0;

  function automatic real magnitude(real value);
    return (value < 0.0) ? -value : value;
  endfunction

  function automatic real uniform();
    return (real'($urandom) + 0.5) / 4294967296.0;
  endfunction

  function automatic real gaussian();
    return $sqrt(-2.0 * $ln(uniform())) * $cos(2.0 * PI * uniform());
  endfunction

  task automatic draw_channel();
    for (int b = 0; b < NB; b++)
    for (int p = 0; p < 2; p++)
    for (int r = 0; r < RAYS; r++) begin
      ray_angle[b][p][r] = 2.0 * PI * uniform();
      ray_phase[b][p][r] = 2.0 * PI * uniform();
    end
  endtask

  // Path gain at symbol index l
  task automatic path_gain(input int b, input int p, input int l, output real re, output real im);
    real t, arg;
    t = l * symbol_time;
    re = 0.0;
    im = 0.0;
    if (doppler_hz == 0.0) begin
      re = (p == 0) ? 1.0 : 0.0;
      return;
    end
    for (int r = 0; r < RAYS; r++) begin
      arg = 2.0 * PI * doppler_hz * $cos(ray_angle[b][p][r]) * t + ray_phase[b][p][r];
      re += $cos(arg);
      im += $sin(arg);
    end
    re = re * $sqrt(path_power[p] / RAYS);
    im = im * $sqrt(path_power[p] / RAYS);
  endtask

  // Received pilot cell of carrier frequency f for a signal tau samples late
  real gain_re[NB][2], gain_im[NB][2];

  task automatic pilot_cell(input int b, input int f, input int n, input real tau, input real phase,
                      input real amplitude, output real re, output real im);
    real h_re, h_im, arg;
    h_re = 0.0;
    h_im = 0.0;
    for (int p = 0; p < 2; p++) begin
      arg = -2.0 * PI * f * path_delay[p] / n;
      h_re += gain_re[b][p] * $cos(arg) - gain_im[b][p] * $sin(arg);
      h_im += gain_re[b][p] * $sin(arg) + gain_im[b][p] * $cos(arg);
    end
    arg = phase - 2.0 * PI * f * tau / n;
    re = amplitude * (h_re * $cos(arg) - h_im * $sin(arg)) + noise_sigma * gaussian();
    im = amplitude * (h_re * $sin(arg) + h_im * $cos(arg)) + noise_sigma * gaussian();
  endtask

  // Router sums of one branch and symbol: the older cell is turned by the
  // window move less the applied drift, and the products are split at the
  // centre carrier and again at a quarter of the active carriers
  real old_re[NB][256], old_im[NB][256];
  real sum_re, sum_im, upper_re, upper_im, lower_re, lower_im;
  real top_re, top_im, bottom_re, bottom_im;
  real top_turn = 0.0;

  task automatic router_sums(input int b, input int l, input logic long_mode, input real tau,
                             input real phase, input int move, input real applied);
    int n, k_count, centre, quarter, f;
    real amplitude, y_re, y_im, o_re, o_im, arg, p_re, p_im, t_re;
    n = long_mode ? 8192 : 2048;
    k_count = long_mode ? 6817 : 1705;
    centre = long_mode ? 3408 : 852;
    quarter = k_count / 4;
    amplitude = 2000.0;
    for (int p = 0; p < 2; p++) path_gain(b, p, l, gain_re[b][p], gain_im[b][p]);
    sum_re = 0.0;
    sum_im = 0.0;
    upper_re = 0.0;
    upper_im = 0.0;
    lower_re = 0.0;
    lower_im = 0.0;
    top_re = 0.0;
    top_im = 0.0;
    bottom_re = 0.0;
    bottom_im = 0.0;
    for (int c = 0; c < (long_mode ? cp_8k.size() : cp_2k.size()); c++) begin
      f = (long_mode ? cp_8k[c] : cp_2k[c]) - centre;
      pilot_cell(b, f, n, tau, phase, amplitude, y_re, y_im);
      arg = 2.0 * PI * f * (move - applied) / n;
      o_re = old_re[b][c] * $cos(arg) - old_im[b][c] * $sin(arg);
      o_im = old_re[b][c] * $sin(arg) + old_im[b][c] * $cos(arg);
      p_re = (y_re * o_re + y_im * o_im) / 256.0;
      p_im = (y_im * o_re - y_re * o_im) / 256.0;
      // Turn the top quarter's products alone, as noise on one band would
      if (f > quarter && top_turn != 0.0) begin
        arg  = 2.0 * PI * top_turn;
        t_re = p_re * $cos(arg) - p_im * $sin(arg);
        p_im = p_re * $sin(arg) + p_im * $cos(arg);
        p_re = t_re;
      end
      sum_re += p_re;
      sum_im += p_im;
      if (f > 0) begin
        upper_re += p_re;
        upper_im += p_im;
      end else if (f < 0) begin
        lower_re += p_re;
        lower_im += p_im;
      end
      if (f > quarter) begin
        top_re += p_re;
        top_im += p_im;
      end else if (f < -quarter) begin
        bottom_re += p_re;
        bottom_im += p_im;
      end
      old_re[b][c] = y_re;
      old_im[b][c] = y_im;
    end

  endtask

  // Branches' sums come this many cycles apart, longer than the arctangent,
  // so the next symbol's first angle is out before its second sum arrives
  localparam int CP_TO_SP = 40;

  // Present one branch's continual-pilot sums
  task automatic send_cp(input int b, input int index, input logic [15:0] drift_bits);
    s_cp_valid   <= 1'b1;
    s_cp_branch  <= b[1:0];
    s_cp_symbol  <= index[15:0];
    s_cp_sum_i   <= to_fixed(sum_re);
    s_cp_sum_q   <= to_fixed(sum_im);
    s_cp_upper_i <= to_fixed(upper_re);
    s_cp_upper_q <= to_fixed(upper_im);
    s_cp_lower_i <= to_fixed(lower_re);
    s_cp_lower_q <= to_fixed(lower_im);
    s_cp_top_i   <= to_fixed(top_re);
    s_cp_top_q   <= to_fixed(top_im);
    s_cp_bottom_i <= to_fixed(bottom_re);
    s_cp_bottom_q <= to_fixed(bottom_im);
    s_cp_drift   <= drift_bits;
  endtask

  // Loops on synthetic pilot products
  task automatic run_loops(input real eps_ppm);
    int n, g, index, window_move;
    real eps_true, tau, carrier_word, corr, resid, drift_model, theta;
    real freq[NB];
    real cfo_carriers[NB];
    real expected_offset;
    real applied;
    real phase[NB];
    logic [15:0] drift_bits;
    logic [3:0] valid;

    n = 8192;
    g = 1024;
    eps_true = eps_ppm * 1.0e-6;
    freq[0] = 0.020;
    freq[1] = -0.030;
    freq[2] = 0.010;
    freq[3] = 0.0;
    carrier_word = real'(NCO_CARRIER) / 4.0;

    $display("tracking: load 0.25 carrier and add 3 carriers in 8K");
    pulse_load(1'b1, 2'd2, 0.25);
    int_offset <= 11'd3;
    int_valid  <= 1'b1;
    @(posedge clk);
    int_valid <= 1'b0;
    repeat (20) @(posedge clk);
    for (int b = 0; b < NB; b++) begin
      real got;
      got = real'($signed(cfo[32*b+:32])) / carrier_word;
      if (got < 3.249 || got > 3.251)
        fail($sformatf("branch %0d cfo %f carriers after load", b, got));
      if (nco_freq[32*b+:32] != NCO_IF + cfo[32*b+:32]) fail("nco word is not IF plus cfo");
    end
    if (rate_step != RATE_NOMINAL) fail("rate does not start at nominal");

    $display("tracking: %.0f ppm in 8K, every branch failing its quality check", eps_ppm);
    doppler_hz = 0.0;
    noise_sigma = 0.0;
    for (int b = 0; b < NB; b++) phase[b] = 0.0;
    enable <= 1'b1;
    tau = 0.0;
    for (index = 0; index < 1400; index++) begin
      // Clock: drift left after the loop's correction
      corr = real'($signed(clock_offset)) / real'(RATE_NOMINAL);
      drift_model = (eps_true - corr) * (n + g);
      tau = tau + drift_model;
      window_move = 0;
      if (tau > 24.0 || tau < -24.0) begin
        window_move = $rtoi(tau);
        offset_now = offset_now + window_move;
        tau = tau - window_move;
      end
      valid = (index < 1000) ? 4'b0000 : 4'b1111;
      write_meta(index, valid, offset_now);
      @(posedge clk);

      // The router takes the drift once per symbol
      drift_bits = timing_drift;
      applied = real'($signed(drift_bits)) / 256.0;
      for (int b = 0; b < NB; b++) begin
        cfo_carriers[b] = real'($signed(cfo[32*b+:32])) / carrier_word;
        resid = (3.25 + freq[b]) - cfo_carriers[b];
        theta = 2.0 * PI * resid * (n + g) / n;
        phase[b] = phase[b] + theta;
        router_sums(b, index, 1'b1, tau, phase[b], window_move, applied);
        // The whole sum keeps its ideal angle here. tracking_realistic_cp
        // forms it from the cells, where the residual drift turns it by its
        // value at the table's mean carrier (168 carriers above the centre in
        // 8K) until tracking corrects it.
        if (!realistic_cp) begin
          sum_re = 1.0e7 * $cos(theta);
          sum_im = 1.0e7 * $sin(theta);
        end
        send_cp(b, index, drift_bits);
        @(posedge clk);
        s_cp_valid <= 1'b0;
        repeat (CP_TO_SP + 1) @(posedge clk);
        repeat (4) @(posedge clk);
      end
      repeat (60) @(posedge clk);

      // The first closed symbol is too early for the clock detector, so it
      // gives no carrier update
      if (index == 1) begin
        for (int b = 0; b < 3; b++) begin
          if (cfo[32*b+:32] != cfo[32*3+:32])
            fail($sformatf("branch %0d carrier loop updated by the first closed symbol", b));
        end
      end

      // Drift estimate against the model, once the detector has history
      if (index > 3 && index % 100 == 0) begin
        real est;
        est = real'($signed(timing_drift)) / 256.0;
        $display("tracking: symbol %0d drift model %f estimate %f clock offset %f ppm", index,
                 drift_model, est, 1.0e6 * real'($signed(clock_offset)) / real'(RATE_NOMINAL));
        if (est - drift_model > 0.15 || drift_model - est > 0.15)
          fail($sformatf("drift estimate %f against %f", est, drift_model));
      end
    end

    expected_offset = eps_true * RATE_NOMINAL;
    $display("tracking: clock offset %f ppm after %0d symbols", 1.0e6 * real'($signed(clock_offset)
             ) / real'(RATE_NOMINAL), index);
    if (magnitude(real'($signed(clock_offset)) - expected_offset) > 0.03 * magnitude(expected_offset))
      fail($sformatf("clock offset %0d, expected %f", $signed(clock_offset), expected_offset));
    if (rate_step != RATE_NOMINAL + clock_offset) fail("rate word is not nominal plus offset");
    if (!dut.settled_reg) fail("clock loop not settled");
    for (int b = 0; b < NB; b++) begin
      real got;
      got = real'($signed(cfo[32*b+:32])) / carrier_word;
      $display("tracking: branch %0d carrier offset %f carriers, expected %f", b, got,
               3.25 + freq[b]);
      if (got - (3.25 + freq[b]) > 0.002 || (3.25 + freq[b]) - got > 0.002)
        fail($sformatf("branch %0d carrier loop at %f", b, got));
    end
  endtask

  // Clock loop in 2K, guard 1/4, on a two-path channel whose paths fade
  // apart at 80 Hz. The echo 128 samples late ripples the channel with a
  // period of 16 carriers, which the scattered-pilot spacing aliases into
  // the slope.
  localparam int FADE_SYMBOLS = 300;
  localparam int FADE_SETTLE = 30;

  task automatic run_fading_clock(input bit long_mode, input real eps_ppm);
    int n, g, index, window_move;
    real eps_true, tau, corr, drift_model, applied, ppm, worst, mean_ppm;
    int clamp_hits, mean_count;
    logic [15:0] drift_bits;

    n = long_mode ? 8192 : 2048;
    g = n / 4;
    path_delay[1] = g / 4;
    eps_true = eps_ppm * 1.0e-6;
    doppler_hz = 80.0;
    symbol_time = (n + g) * 7.0 / 64.0e6;
    // 12 dB SNR on the data cells, whose mean power is that of both paths
    noise_sigma = 2000.0 * $sqrt(1.25 / $pow(10.0, 1.2) / 2.0);
    draw_channel();

    $display("tracking: %.0f ppm in %s, two-path Rayleigh at 80 Hz, echo at %0d samples, 12 dB",
             eps_ppm, long_mode ? "8K" : "2K", g / 4);
    pulse_load(long_mode, 2'd3, 0.0);
    offset_now = 0;
    tau = 0.0;
    worst = 0.0;
    mean_ppm = 0.0;
    mean_count = 0;
    clamp_hits = 0;
    for (int b = 0; b < NB; b++)
    for (int c = 0; c < 256; c++) begin
      old_re[b][c] = 0.0;
      old_im[b][c] = 0.0;
    end
    enable <= 1'b1;
    for (index = 0; index < FADE_SYMBOLS; index++) begin
      corr = real'($signed(clock_offset)) / real'(RATE_NOMINAL);
      drift_model = (eps_true - corr) * (n + g);
      tau = tau + drift_model;
      window_move = 0;
      if (tau > 24.0 || tau < -24.0) begin
        window_move = $rtoi(tau);
        offset_now = offset_now + window_move;
        tau = tau - window_move;
      end
      write_meta(index, 4'b1111, offset_now);
      @(posedge clk);

      drift_bits = timing_drift;
      applied = real'($signed(drift_bits)) / 256.0;
      for (int b = 0; b < NB; b++) begin
        router_sums(b, index, long_mode, tau, 0.0, window_move, applied);
        send_cp(b, index, drift_bits);
        @(posedge clk);
        s_cp_valid  <= 1'b0;
        repeat (CP_TO_SP + 1) @(posedge clk);
        repeat (4) @(posedge clk);
      end
      repeat (60) @(posedge clk);

      ppm = 1.0e6 * real'($signed(clock_offset)) / real'(RATE_NOMINAL);
      // The clamp is 202 ppm, so only a target well inside it counts a hit
      if ((ppm > 202.0 || ppm < -202.0) && eps_ppm < 185.0 && eps_ppm > -185.0) clamp_hits++;
      if (index % 10 == 0)
        $display("tracking: fading symbol %0d clock offset %.1f ppm, drift model %.3f estimate %.3f",
                 index, ppm, drift_model, real'($signed(timing_drift)) / 256.0);
      if (index >= FADE_SETTLE) begin
        if (ppm - eps_ppm > worst) worst = ppm - eps_ppm;
        if (eps_ppm - ppm > worst) worst = eps_ppm - ppm;
        mean_ppm += ppm;
        mean_count++;
      end
    end
    mean_ppm = mean_ppm / mean_count;
    $display("tracking: fading clock offset from symbol %0d: mean %.2f ppm, worst error %.2f ppm, %0d symbols at the clamp",
             FADE_SETTLE, mean_ppm, worst, clamp_hits);
    if (clamp_hits != 0) fail($sformatf("clock offset at the clamp in %0d symbols", clamp_hits));
    if (worst > 15.0)
      fail($sformatf("clock offset %.2f ppm off %.0f after symbol %0d", worst, eps_ppm, FADE_SETTLE));
    if (mean_ppm < eps_ppm - 3.0 || mean_ppm > eps_ppm + 3.0)
      fail($sformatf("mean clock offset %.2f ppm", mean_ppm));
    enable <= 1'b0;
    doppler_hz = 0.0;
    noise_sigma = 0.0;
    repeat (4) @(posedge clk);
  endtask

  // Clock loop in 8K, guard 1/4, seeded from the acquisition lag. Lag 0 is
  // a symbol two samples in 8192 short, which the loop corrects with a
  // negative offset clamped to its limit of 202 ppm. The model's clock error
  // has the loop's sign, opposite to the generator's.
  localparam int SEED_SYMBOLS = 120;
  localparam int SEED_SETTLE = 40;

  function automatic longint seed_word(input int lag);
    longint unit, limit, value;
    unit  = longint'(RATE_NOMINAL >> 13);
    limit = longint'((RATE_NOMINAL >> 13) + (RATE_NOMINAL >> 14) + (RATE_NOMINAL >> 16)
                     + (RATE_NOMINAL >> 18));
    value = (lag - 2) * unit;
    if (value > limit) value = limit;
    if (value < -limit) value = -limit;
    return value;
  endfunction

  task automatic run_seed_words();
    // Check the seed of every lag right after the load
    for (int lag = 0; lag < 5; lag++) begin
      det_lag <= lag[2:0];
      pulse_load(1'b1, 2'd3, 0.0);
      $display("tracking: lag %0d seeds the clock offset at %0d (%.1f ppm)", lag,
               $signed(clock_offset), 1.0e6 * real'($signed(clock_offset)) / real'(RATE_NOMINAL));
      if (longint'($signed(clock_offset)) != seed_word(lag))
        fail($sformatf("lag %0d seed %0d, expected %0d", lag, $signed(clock_offset), seed_word(lag)));
      if (rate_step != RATE_NOMINAL + clock_offset) fail("seeded rate word is not nominal plus offset");
    end

    // A restart clears the seed
    restart <= 1'b1;
    @(posedge clk);
    restart <= 1'b0;
    repeat (10) @(posedge clk);
    check_cleared("restart after a seeded load");
    det_lag <= 3'd2;
  endtask

  // Pull in from the seed of a lag at 10 dB
  task automatic run_seeded_clock(input int lag, input real eps_ppm);
    int n, g, index, window_move;
    real eps_true, tau, corr, drift_model, applied, ppm, worst, mean_ppm;
    int mean_count;
    logic [15:0] drift_bits;

    n = 8192;
    g = n / 4;
    eps_true = eps_ppm * 1.0e-6;
    doppler_hz = 0.0;
    noise_sigma = 2000.0 * $sqrt(1.0 / $pow(10.0, 1.0) / 2.0);
    $display("tracking: %.0f ppm in 8K, guard 1/4, 10 dB, seeded from lag %0d", eps_ppm, lag);
    det_lag <= lag[2:0];
    pulse_load(1'b1, 2'd3, 0.0);
    offset_now = 0;
    tau = 0.0;
    worst = 0.0;
    mean_ppm = 0.0;
    mean_count = 0;
    for (int b = 0; b < NB; b++)
    for (int c = 0; c < 256; c++) begin
      old_re[b][c] = 0.0;
      old_im[b][c] = 0.0;
    end
    enable <= 1'b1;
    for (index = 0; index < SEED_SYMBOLS; index++) begin
      corr = real'($signed(clock_offset)) / real'(RATE_NOMINAL);
      drift_model = (eps_true - corr) * (n + g);
      tau = tau + drift_model;
      window_move = 0;
      if (tau > 24.0 || tau < -24.0) begin
        window_move = $rtoi(tau);
        offset_now = offset_now + window_move;
        tau = tau - window_move;
      end
      write_meta(index, 4'b1111, offset_now);
      @(posedge clk);

      drift_bits = timing_drift;
      applied = real'($signed(drift_bits)) / 256.0;
      for (int b = 0; b < NB; b++) begin
        router_sums(b, index, 1'b1, tau, 0.0, window_move, applied);
        send_cp(b, index, drift_bits);
        @(posedge clk);
        s_cp_valid  <= 1'b0;
        repeat (CP_TO_SP + 1) @(posedge clk);
        repeat (4) @(posedge clk);
      end
      repeat (60) @(posedge clk);

      ppm = 1.0e6 * real'($signed(clock_offset)) / real'(RATE_NOMINAL);
      if (index % 10 == 0)
        $display("tracking: seeded symbol %0d clock offset %.1f ppm, drift model %.3f estimate %.3f",
                 index, ppm, drift_model, real'($signed(timing_drift)) / 256.0);
      if (index >= SEED_SETTLE) begin
        if (ppm - eps_ppm > worst) worst = ppm - eps_ppm;
        if (eps_ppm - ppm > worst) worst = eps_ppm - ppm;
        mean_ppm += ppm;
        mean_count++;
      end
    end
    mean_ppm = mean_ppm / mean_count;
    $display("tracking: seeded clock offset from symbol %0d: mean %.2f ppm, worst error %.2f ppm",
             SEED_SETTLE, mean_ppm, worst);
    if (worst > 15.0) fail($sformatf("seeded clock offset %.2f ppm off %.0f", worst, eps_ppm));
    if (mean_ppm < eps_ppm - 4.0 || mean_ppm > eps_ppm + 4.0)
      fail($sformatf("seeded mean clock offset %.2f ppm", mean_ppm));
    enable <= 1'b0;
    noise_sigma = 0.0;
    det_lag <= 3'd2;
    repeat (4) @(posedge clk);
  endtask

  // First 8K quarter measurements after a load, read from the first drift
  // value (timing_drift is the mean of it and zero). At 2.15 samples per
  // symbol the top quarter is also turned by -0.04 turn, so the difference
  // across the widest spacing (1,786 carriers) alone passes half a turn and
  // only the majority unwrap reads it.
  task automatic run_quarter_first(input real ppm, input real turn);
    int n, g;
    real drift_model, got;
    logic [15:0] drift_bits;

    n = 8192;
    g = n / 4;
    drift_model = ppm * 1e-6 * (n + g);
    doppler_hz = 0.0;
    noise_sigma = 0.0;
    top_turn = turn;
    $display("tracking: first quarter measurement at %.3f samples per symbol, top quarter turned by %.2f",
             drift_model, turn);
    pulse_load(1'b1, 2'd3, 0.0);
    for (int b = 0; b < NB; b++)
    for (int c = 0; c < 256; c++) begin
      old_re[b][c] = 0.0;
      old_im[b][c] = 0.0;
    end
    enable <= 1'b1;
    for (int index = 0; index < 3; index++) begin
      write_meta(index, 4'b1111, 0);
      @(posedge clk);
      drift_bits = timing_drift;
      for (int b = 0; b < NB; b++) begin
        router_sums(b, index, 1'b1, drift_model * index, 0.0, 0, real'($signed(drift_bits)) / 256.0);
        send_cp(b, index, drift_bits);
        @(posedge clk);
        s_cp_valid <= 1'b0;
        repeat (CP_TO_SP + 5) @(posedge clk);
      end
      repeat (60) @(posedge clk);
    end
    got = 2.0 * real'($signed(timing_drift)) / 256.0;
    $display("tracking: first quarter drift %.3f samples per symbol, expected %.3f", got, drift_model);
    if (got - drift_model > 0.1 || drift_model - got > 0.1)
      fail($sformatf("first quarter drift %.3f, expected %.3f", got, drift_model));
    top_turn = 0.0;
    enable <= 1'b0;
    repeat (4) @(posedge clk);
  endtask

  // Window loop on synthetic impulse responses
  int first_path[NB];
  int late_path[NB];
  bit fade[NB];

  bit full_scale = 0;
  bit images = 0;
  real weak_amplitude = 0.5;
  real image_amplitude = 0.0;
  real side_amplitude = 0.0;
  bit stale = 0;
  int stale_offset = 0;
  int lead_cases[3] = '{40, 65, 109};

  task automatic send_profile(input int branch, input int index, input int exponent);
    int n;
    longint peak, threshold;
    n = 2048;
    peak = 0;
    for (int k = 0; k < n; k++) begin
      int  delay;
      real amplitude;
      logic signed [17:0] value_i, value_q;
      amplitude = 0.0;
      for (int p = 0; p < 2; p++) begin
        for (int copy = 0; copy < (images ? 3 : 1); copy++) begin
          delay = ((p == 0 ? first_path[branch] : late_path[branch])
                   - (stale ? stale_offset : offset_now) + n
                   + (copy * n + 1) / 3) % n;
          if (k == delay)
            amplitude = (p == 1) ? 1.0 : fade[branch] ? 0.02
                : (copy > 0 && image_amplitude > 0.0) ? image_amplitude : weak_amplitude;
          if (p == 1 && side_amplitude > 0.0 && k == (delay + 1) % n) amplitude = side_amplitude;
        end
      end
      value_i = 18'($rtoi(amplitude * 60000.0 / (1 << exponent)) + ((k * 7) % 5) - 2);
      value_q = 18'(((k * 3) % 5) - 2);
      if (full_scale && amplitude == 1.0) begin
        value_i = 18'sd131071;
        value_q = -18'sd131072;
      end
      if (longint'(value_i) * value_i + longint'(value_q) * value_q > peak)
        peak = longint'(value_i) * value_i + longint'(value_q) * value_q;
      s_bin_valid <= 1'b1;
      s_bin_first <= (k == 0);
      s_bin_last <= (k == n - 1);
      s_bin_index <= k[12:0];
      s_bin_i <= value_i;
      s_bin_q <= value_q;
      s_bin_exp <= exponent[5:0];
      s_bin_tag <= {1'b1, branch[1:0], index[15:0]};
      s_bin_log2n <= 4'd11;
      @(posedge clk);
    end
    s_bin_valid <= 1'b0;
    s_bin_first <= 1'b0;
    s_bin_last  <= 1'b0;
    repeat (20) @(posedge clk);

    // The next profile's threshold is this peak scaled by the fraction
    threshold = (peak * path_fraction) >>> 8;
    if (dut.u_window.ref_reg[branch] != threshold)
      fail($sformatf(
           "branch %0d threshold %0d, expected %0d", branch, dut.u_window.ref_reg[branch], threshold
           ));
  endtask

  int moves;
  int largest_move;
  int last_move;
  always @(posedge clk) begin
    if (win_adj_valid) begin
      moves++;
      last_move = $signed(win_adj);
      if ($signed(win_adj) > largest_move) largest_move = $signed(win_adj);
      if (-$signed(win_adj) > largest_move) largest_move = -$signed(win_adj);
      offset_now = offset_now + $signed(win_adj);
      $display("tracking: window move %0d to offset %0d", $signed(win_adj), offset_now);
    end
  end

  task automatic run_window();
    int index, settled_offset;
    $display("tracking: window loop in 2K, guard 1/4");
    offset_now = 0;
    pulse_load(1'b0, 2'd3, 0.0);
    enable <= 1'b1;
    for (int b = 0; b < NB; b++) begin
      first_path[b] = 40;
      late_path[b] = 100;
      fade[b] = 0;
    end

    // Settle on the first path
    for (index = 0; index < 24; index++) begin
      write_meta(index, 4'b1111, offset_now);
      send_profile(index % NB, index, index % 3);
    end
    settled_offset = offset_now;
    if (settled_offset != 40 - 16)
      fail($sformatf("window offset %0d, expected %0d", settled_offset, 40 - 16));

    // One branch's first path fades in and out, the window holds
    $display("tracking: first path of branch 2 fades");
    moves = 0;
    for (index = 24; index < 64; index++) begin
      fade[2] = ((index / 6) % 2) == 0;
      write_meta(index, 4'b1111, offset_now);
      send_profile(index % NB, index, index % 3);
    end
    if (offset_now != settled_offset || moves != 0)
      fail($sformatf("window wandered to %0d with %0d moves while a path faded", offset_now, moves
           ));
    fade[2] = 0;

    // Every path moves 110 samples later, the window follows G/8 a symbol
    $display("tracking: paths move 110 samples later");
    largest_move = 0;
    for (int b = 0; b < NB; b++) begin
      first_path[b] = 150;
      late_path[b]  = 210;
    end
    for (index = 64; index < 88; index++) begin
      write_meta(index, 4'b1111, offset_now);
      send_profile(index % NB, index, index % 3);
    end
    if (offset_now != 150 - 16)
      fail($sformatf("window offset %0d after the late move", offset_now));
    if (largest_move != 512 / 8)
      fail($sformatf("largest move %0d, expected the G/8 limit", largest_move));

    // An echo ahead of the window start pulls it early
    $display("tracking: echo 50 samples ahead of the window");
    for (int b = 0; b < NB; b++) first_path[b] = 100;
    for (index = 88; index < 112; index++) begin
      write_meta(index, 4'b1111, offset_now);
      send_profile(index % NB, index, index % 3);
    end
    if (offset_now != 100 - 16)
      fail($sformatf("window offset %0d after the early echo", offset_now));

    // A weaker first path 461 samples ahead of the window, which sits on the
    // echo as acquisition places it. The images of the pilot grid repeat every
    // N/3, so the first path also shows 222 samples late. The lead of 340
    // samples is what acquisition's leading edge reads about 120 samples late.
    // The window moves by the lead and the backoff as the loop is enabled,
    // then once more by the rest, which is within the G/4 of a move earlier.
    $display("tracking: first path 461 samples ahead with a lead of 340");
    enable <= 1'b0;
    pulse_load(1'b0, 2'd3, 0.0);
    offset_now = 0;
    images = 1;
    det_lead <= 12'd340;
    repeat (4) @(posedge clk);
    enable <= 1'b1;
    for (int b = 0; b < NB; b++) begin
      first_path[b] = -461;
      late_path[b]  = 0;
    end
    moves = 0;
    for (index = 0; index < 16; index++) begin
      write_meta(index, 4'b1111, offset_now);
      send_profile(index % NB, index, index % 3);
    end
    if (offset_now != -461 - 16)
      fail($sformatf("window offset %0d with a lead of 340, expected %0d", offset_now, -461 - 16));
    if (moves != 2) fail($sformatf("%0d moves to the first path, expected 2", moves));

    // The first path 6 dB below the echo. The leading edge reads it about
    // 200 samples late, so after the move at TRACK it lies 187 samples ahead
    // of the window, beyond the early range, and shows only as its image 496
    // samples late. Its early reading accounts for the lead of 258 and
    // nothing behind det_start needs the late one, so the loop takes it as
    // early and moves to it after the move at TRACK in one step of 203,
    // within the G/2 of a first move. The echo spreads into the next tap at
    // 8.9 dB below it, whose power alone would give the bias of a much
    // weaker path, so the check leaves taps next to the last peak alone.
    $display("tracking: first path 6 dB below an echo 461 samples later, lead 258, tail 0");
    side_amplitude = 0.36;
    start_window(258, 0);
    for (int b = 0; b < NB; b++) begin
      first_path[b] = -461;
      late_path[b]  = 0;
    end
    moves = 0;
    for (index = 0; index < 20; index++) begin
      write_meta(index, 4'b1111, offset_now);
      send_profile(index % NB, index, index % 3);
    end
    if (offset_now != -461 - 16)
      fail($sformatf("window offset %0d with the first path 6 dB down, expected %0d", offset_now,
                     -461 - 16));
    if (moves != 1) fail($sformatf("%0d moves to the first path 6 dB down, expected 1", moves));

    // One response per branch of symbols taken before the moves, at offset -274, in
    // which the first path fell below the threshold. They would move the
    // window back towards the echo, but a move later waits for a response
    // taken at the current offset.
    $display("tracking: four responses from before the moves without the first path");
    stale = 1;
    stale_offset = -274;
    weak_amplitude = 0.0;
    moves = 0;
    for (index = 20; index < 24; index++) begin
      write_meta(index, 4'b1111, stale_offset);
      send_profile(index % NB, index, index % 3);
    end
    stale = 0;
    weak_amplitude = 0.5;
    if (moves != 0 || offset_now != -461 - 16)
      fail($sformatf("window moved %0d times to %0d on responses from before the moves", moves,
                     offset_now));
    side_amplitude = 0.0;

    // The first path 7 dB below the echo. Its images lie between two taps,
    // because N/3 is not a whole number of taps, and the window cuts into its
    // next symbol, so their taps read 9.5 dB below the echo, under the path
    // threshold of 1/8. Read as early, the image still counts as a path.
    $display("tracking: first path 7 dB below an echo 461 samples later, image tap 9.5 dB down");
    side_amplitude = 0.36;
    weak_amplitude  = 0.447;
    image_amplitude = 0.335;
    start_window(258, 0);
    for (int b = 0; b < NB; b++) begin
      first_path[b] = -461;
      late_path[b]  = 0;
    end
    moves = 0;
    for (index = 0; index < 20; index++) begin
      write_meta(index, 4'b1111, offset_now);
      send_profile(index % NB, index, index % 3);
    end
    if (offset_now != -461 - 16)
      fail($sformatf(
           "window offset %0d with the image tap 9.5 dB down, expected %0d", offset_now, -461 - 16
           ));
    if (moves != 1) fail($sformatf("%0d moves with the image tap 9.5 dB down, expected 1", moves));
    weak_amplitude  = 0.5;
    image_amplitude = 0.0;
    side_amplitude = 0.0;

    // An echo 4.4 dB below the first path 380 samples behind it, with a false
    // lead of 150 that its early reading would account for. The tail of 268
    // needs the late reading, so the window returns to the first path.
    $display("tracking: echo 4.4 dB down 380 samples late, false lead 150, tail 268");
    weak_amplitude = 0.6;
    start_window(150, 268);
    for (int b = 0; b < NB; b++) begin
      first_path[b] = 380;
      late_path[b]  = 0;
    end
    moves = 0;
    for (index = 0; index < 16; index++) begin
      write_meta(index, 4'b1111, offset_now);
      send_profile(index % NB, index, index % 3);
    end
    if (offset_now != -16)
      fail($sformatf("window at %0d with a late echo and a false lead, expected -16", offset_now));
    weak_amplitude = 0.5;

    // The same pair reversed, with a lead just above G/8 as noise gives it.
    // The window starts on the stronger first path, the lead moves it 86
    // samples early, and the loop brings it back to the backoff in two moves.
    // The echo's image 222 samples ahead of it never pulls the window.
    $display("tracking: echo 461 samples behind a stronger first path with a lead of 70");
    enable <= 1'b0;
    pulse_load(1'b0, 2'd3, 0.0);
    offset_now = 0;
    det_lead <= 12'd70;
    det_tail <= 12'd269;
    repeat (4) @(posedge clk);
    enable <= 1'b1;
    for (int b = 0; b < NB; b++) begin
      first_path[b] = 461;
      late_path[b]  = 0;
    end
    moves = 0;
    for (index = 0; index < 16; index++) begin
      write_meta(index, 4'b1111, offset_now);
      send_profile(index % NB, index, index % 3);
    end
    if (offset_now != -16 || moves != 3)
      fail($sformatf("window at %0d after %0d moves with the first path at the window, expected -16",
                     offset_now, moves));
    det_lead <= 12'd0;
    det_tail <= 12'd0;
    images = 0;

    // A full-scale tap and an odd fraction reach every slice of the scale product
    $display("tracking: full-scale profile with a fraction of 211/256");
    enable <= 1'b0;
    path_fraction <= 8'd211;
    full_scale = 1;
    for (index = 112; index < 116; index++) begin
      write_meta(index, 4'b1111, offset_now);
      send_profile(index % NB, index, 0);
    end
    full_scale = 0;
    path_fraction <= 8'd32;
  endtask

  // Window after a load: the move at TRACK, then responses of a first path
  // far weaker than the echo and responses while branches report one by one
  task automatic start_window(input int lead, input int tail);
    enable <= 1'b0;
    pulse_load(1'b0, 2'd3, 0.0);
    offset_now = 0;
    det_lead <= 12'(lead);
    det_tail <= 12'(tail);
    repeat (4) @(posedge clk);
    moves = 0;
    enable <= 1'b1;
    repeat (4) @(posedge clk);
  endtask

  task automatic run_window_start();
    int expected;
    $display("tracking: window after a load");

    // A lead within the floor still moves the window by the backoff at TRACK,
    // before any response arrives
    $display("tracking: lead of 8 within the floor, move at TRACK");
    start_window(8, 0);
    if (moves != 1 || offset_now != -16)
      fail($sformatf("%0d moves to %0d at TRACK with a lead of 8, expected one to -16", moves,
                     offset_now));

    // The first path 6 dB below an echo 256 samples later (0.5 G), whose
    // leading edge reads about 190 samples late. Each lead leaves the first
    // path beyond the early range, and it shows only as its late image: 443,
    // 508 and 552 samples late, the last one on the late limit.
    images = 1;
    weak_amplitude = 0.5;
    for (int b = 0; b < NB; b++) begin
      first_path[b] = -256;
      late_path[b]  = 0;
      fade[b] = 0;
    end
    foreach (lead_cases[c]) begin
      $display("tracking: first path 6 dB below an echo 256 samples later, lead %0d, tail 0",
               lead_cases[c]);
      start_window(lead_cases[c], 0);
      for (int index = 0; index < 16; index++) begin
        write_meta(index, 4'b1111, offset_now);
        send_profile(index % NB, index, index % 3);
      end
      if (offset_now != -256 - 16)
        fail($sformatf("window at %0d with a lead of %0d, expected %0d", offset_now,
                       lead_cases[c], -256 - 16));
    end

    // Branch 1 has its first path faded and reports the echo 64 samples late
    // while the other branches hold no position. Branch 0's response comes
    // first and finds no path, because no branch has a profile yet. The
    // others' first responses take branch 0's profile as their threshold and
    // find the first path, so the window never moves later.
    $display("tracking: faded branch 1 reports alone, then the others");
    images = 0;
    for (int b = 0; b < NB; b++) begin
      first_path[b] = 0;
      late_path[b]  = 64;
      fade[b] = (b == 1);
    end
    start_window(0, 0);
    expected = offset_now;
    for (int index = 0; index < 8; index++) begin
      write_meta(index, 4'b1111, offset_now);
      send_profile(index % NB, index, index % 3);
      if (index >= 2 && !dut.u_window.position_have_reg[index % NB])
        fail($sformatf("branch %0d first response found no path", index % NB));
    end
    if (moves != 1 || offset_now != expected)
      fail($sformatf("window at %0d after %0d moves with branch 1 faded, expected %0d", offset_now,
                     moves, expected));
    fade[1] = 0;

    // Branch 2 alone reports a path 48 samples ahead of the others, as a weak
    // echo tap read as early on a false lead does. A move earlier needs a
    // second branch, so the window stays until branch 3 reports that path too.
    $display("tracking: branch 2 alone reports a path 48 samples early, then branch 3");
    for (int b = 0; b < NB; b++) begin
      first_path[b] = (b == 2) ? -48 : 0;
      late_path[b]  = 64;
    end
    start_window(0, 0);
    expected = offset_now;
    for (int index = 0; index < 16; index++) begin
      if (index == 8) begin
        if (offset_now != expected)
          fail($sformatf("window at %0d on branch 2 alone, expected %0d", offset_now, expected));
        first_path[3] = -48;
      end
      write_meta(index, 4'b1111, offset_now);
      send_profile(index % NB, index, index % 3);
    end
    if (offset_now != -48 - 16)
      fail($sformatf("window at %0d with branches 2 and 3 early, expected %0d", offset_now,
                     -48 - 16));

    // A false lead of 245 with a tail of G, which acquisition reports when the
    // correlation never fell. An echo 8 dB below the first path 205 samples
    // behind it has its image where that lead would put a first path, but a
    // tail of G fits nothing, so the window returns to the first path.
    $display("tracking: echo 8 dB down 205 samples late, false lead 245, tail 512");
    images = 1;
    weak_amplitude = 0.4;
    for (int b = 0; b < NB; b++) begin
      first_path[b] = 205;
      late_path[b]  = 0;
    end
    start_window(245, 512);
    for (int index = 0; index < 16; index++) begin
      write_meta(index, 4'b1111, offset_now);
      send_profile(index % NB, index, index % 3);
    end
    if (offset_now != -16)
      fail($sformatf("window at %0d with a false lead and a tail of G, expected -16", offset_now));
    images = 0;
    weak_amplitude = 0.5;
    det_lead <= 12'd0;
    det_tail <= 12'd0;
  endtask

  // Carrier loops that are still pulling in when the clock loop settles, as
  // after an 8K acquisition whose fractional offset is off by 0.05 carrier.
  // carrier_settled must rise exactly when every branch has had two carrier
  // updates in a row below 3/256 turn per symbol.
  localparam real CARRIER_CALM_TURN = 768.0 / 65536.0;
  localparam int SETTLE_SYMBOLS = 30;

  task automatic run_carrier_settle();
    int n, g;
    real carrier_word, resid, turn;
    real freq[NB];
    real phase[NB];
    real angle[NB];
    real prev_angle[NB];
    int run[NB];
    bit calm[NB];
    bit expected, ambiguous, clock_first;
    int run_first;
    logic [15:0] drift_bits;

    n = 8192;
    g = 1024;
    freq = '{0.06, -0.045, 0.03, 0.0};
    carrier_word = real'(NCO_CARRIER) / 4.0;
    doppler_hz = 0.0;
    noise_sigma = 0.0;
    top_turn = 0.0;
    $display("tracking: carrier loops settling after the clock loop in 8K");
    pulse_load(1'b1, 2'd2, 0.0);
    if (carrier_settled) fail("carrier loops settled right after a load");
    for (int b = 0; b < NB; b++) begin
      phase[b] = 0.0;
      run[b]   = 0;
      calm[b]  = 0;
      for (int c = 0; c < 256; c++) begin
        old_re[b][c] = 0.0;
        old_im[b][c] = 0.0;
      end
    end
    ambiguous = 0;
    clock_first = 0;
    run_first = -1;
    enable <= 1'b1;
    for (int index = 0; index < SETTLE_SYMBOLS; index++) begin
      write_meta(index, 4'b1111, 0);
      @(posedge clk);
      drift_bits = timing_drift;
      for (int b = 0; b < NB; b++) begin
        resid = freq[b] - real'($signed(cfo[32*b+:32])) / carrier_word;
        angle[b] = resid * (n + g) / n;
        phase[b] = phase[b] + 2.0 * PI * angle[b];
        router_sums(b, index, 1'b1, 0.0, phase[b], 0, real'($signed(drift_bits)) / 256.0);
        sum_re = 1.0e7 * $cos(2.0 * PI * angle[b]);
        sum_im = 1.0e7 * $sin(2.0 * PI * angle[b]);
        send_cp(b, index, drift_bits);
        @(posedge clk);
        s_cp_valid <= 1'b0;
        repeat (CP_TO_SP + 5) @(posedge clk);
      end
      repeat (60) @(posedge clk);

      // Symbol index - 1 was closed by this symbol's sums. The first closed
      // symbol gives no carrier update.
      if (index >= 2) begin
        for (int b = 0; b < NB; b++) begin
          turn = magnitude(prev_angle[b]);
          if (magnitude(turn - CARRIER_CALM_TURN) < 8.0 / 65536.0) ambiguous = 1;
          run[b] = (turn < CARRIER_CALM_TURN) ? run[b] + 1 : 0;
          if (run[b] >= 2) calm[b] = 1;
        end
      end
      for (int b = 0; b < NB; b++) prev_angle[b] = angle[b];
      expected = calm[0] && calm[1] && calm[2] && calm[3];
      if (settled && !carrier_settled) clock_first = 1;
      if (expected && run_first < 0) begin
        run_first = index;
        $display("tracking: carrier loops settled at symbol %0d", index);
      end
      if (!ambiguous && carrier_settled != expected)
        fail($sformatf("symbol %0d: carrier_settled %0d, expected %0d (angles %.4f %.4f %.4f %.4f turn)",
                       index, carrier_settled, expected, prev_angle[0], prev_angle[1], prev_angle[2],
                       prev_angle[3]));
    end
    $display("tracking: carrier loops %0s after %0d symbols, clock loop settled first: %0d",
             carrier_settled ? "settled" : "not settled", SETTLE_SYMBOLS, clock_first);
    if (!carrier_settled) fail("carrier loops not settled");
    if (!clock_first) fail("the clock loop did not settle ahead of the carrier loops");
    if (ambiguous) fail("an angle came within 8 LSB of the bound, so the check is not exact");
    pulse_load(1'b1, 2'd2, 0.0);
    if (carrier_settled) fail("carrier loops still settled after a load");
    enable <= 1'b0;
    repeat (4) @(posedge clk);
  endtask

  // Every word back at the bare IF mixer and the nominal rate
  task automatic check_cleared(input string when);
    for (int b = 0; b < NB; b++) begin
      if (cfo[32*b+:32] != 32'd0)
        fail($sformatf("%s: branch %0d cfo %0d, expected 0", when, b, $signed(cfo[32*b+:32])));
      if (nco_freq[32*b+:32] != NCO_IF) fail($sformatf("%s: branch %0d nco word not IF", when, b));
    end
    if (rate_step != RATE_NOMINAL) fail($sformatf("%s: rate word not nominal", when));
    if (clock_offset != 32'd0) fail($sformatf("%s: clock offset %0d", when, $signed(clock_offset)));
    if (timing_drift != 16'd0) fail($sformatf("%s: timing drift %0d", when, $signed(timing_drift)));
    if (dut.settled) fail($sformatf("%s: clock loop still settled", when));
  endtask

  // Restart in mid-track with work in flight, then a fresh load
  task automatic run_restart();
    real carrier_word, got;
    int restart_moves;
    carrier_word = real'(NCO_CARRIER) / 4.0;

    $display("tracking: restart in mid-track with a stale detection at the load input");
    restart_moves = moves;
    // Products of a new symbol close the last one, so every loop has an
    // update in flight when the restart arrives with a load beside it
    for (int b = 0; b < NB; b++) begin
      s_cp_valid  <= 1'b1;
      s_cp_branch <= b[1:0];
      s_cp_symbol <= 16'd1400;
      s_cp_sum_i  <= 32'd1000000;
      s_cp_sum_q  <= 32'd300000;
      @(posedge clk);
      s_cp_valid  <= 1'b0;
      @(posedge clk);
    end
    det_cfo    <= 16'($rtoi(0.25 * 65536.0));
    int_offset <= 11'd5;
    int_valid  <= 1'b1;
    @(posedge clk);
    int_valid <= 1'b0;
    restart   <= 1'b1;
    load      <= 1'b1;
    @(posedge clk);
    restart <= 1'b0;
    load    <= 1'b0;
    repeat (40) @(posedge clk);
    check_cleared("after restart");
    repeat (200) @(posedge clk);
    check_cleared("200 cycles after restart");
    // The load beside the restart finds the loop enabled, so the window moves
    // once by the backoff, as it does when TRACK begins
    if (moves != restart_moves + 1 || last_move != -16)
      fail($sformatf("%0d window moves of %0d after the restart, expected one of -16",
                     moves - restart_moves, last_move));

    $display("tracking: restart alone, then a fresh load of -0.125 carrier and -2 carriers");
    restart <= 1'b1;
    @(posedge clk);
    restart <= 1'b0;
    repeat (10) @(posedge clk);
    check_cleared("after a second restart");
    pulse_load(1'b1, 2'd2, -0.125);
    int_offset <= -11'sd2;
    int_valid  <= 1'b1;
    @(posedge clk);
    int_valid <= 1'b0;
    repeat (20) @(posedge clk);
    for (int b = 0; b < NB; b++) begin
      got = real'($signed(cfo[32*b+:32])) / carrier_word;
      $display("tracking: branch %0d cfo %f carriers after the fresh load", b, got);
      if (got < -2.126 || got > -2.124)
        fail($sformatf("branch %0d cfo %f carriers after the fresh load", b, got));
      if (nco_freq[32*b+:32] != NCO_IF + cfo[32*b+:32]) fail("nco word is not IF plus cfo");
    end
    if (rate_step != RATE_NOMINAL) fail("rate word not nominal after the fresh load");
    enable <= 1'b0;
    repeat (4) @(posedge clk);
  endtask

  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $error("FAIL %s: watchdog", test_name);
    $finish;
  end

  initial begin
    $display("tracking: reset");
    if (!$value$plusargs("root=%s", root)) root = "../../..";
    realistic_cp = $test$plusargs("realistic_cp");
    read_cp({root, "/dv/tests/cases/tables/cp_2k.txt"}, cp_2k);
    read_cp({root, "/dv/tests/cases/tables/cp_8k.txt"}, cp_8k);
    repeat (10) @(posedge clk);
    rst <= 1'b0;
    repeat (10) @(posedge clk);
    run_loops(150.0);
    run_restart();
    run_window();
    run_window_start();
    run_fading_clock(1'b0, 150.0);
    run_seed_words();
    run_seeded_clock(0, -200.0);
    run_seeded_clock(1, -180.0);
    run_seeded_clock(3, 180.0);
    run_quarter_first(200.0, 0.0);
    run_quarter_first(-200.0, 0.0);
    run_quarter_first(210.0, -0.04);
    run_carrier_settle();
    if (realistic_cp) run_loops(-200.0);
    if ($test$plusargs("fading_8k")) begin
      run_fading_clock(1'b1, 150.0);
      run_fading_clock(1'b1, -200.0);
      run_fading_clock(1'b0, 200.0);
    end
    if (errors == 0) $display("PASS %s", test_name);
    else $error("FAIL %s: %0d errors", test_name, errors);
    $finish;
  end

endmodule
