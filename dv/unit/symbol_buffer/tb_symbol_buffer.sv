// Symbol buffer test

module tb_symbol_buffer #(
    parameter int NUM_BRANCHES = 4,
    parameter int FFT_LOG2_MAX = 13
);

  localparam int Nb = NUM_BRANCHES;
  localparam int Depth = 1 << (FFT_LOG2_MAX + 1);
  localparam int HistoryLog2 = 16;
  localparam int History = 1 << HistoryLog2;
  localparam int MaxCycles = 1_500_000;
  localparam int Windows8k = (FFT_LOG2_MAX == 13) ? 2 : 0;
  localparam int Windows2k = 5;

  string test_name = "symbol_buffer";
  int errors;
  int seed;
  longint cycle;

  logic clk = 1'b0;
  logic rst;

  always #1 clk = ~clk;

  // DUT ports
  logic s_valid;
  logic [1:0] s_branch;
  logic [11:0] s_i;
  logic [11:0] s_q;
  logic s_blank;
  logic [31:0] s_count;
  logic m_tap_valid;
  logic [1:0] m_tap_branch;
  logic [31:0] m_tap_count;
  logic [11:0] m_tap_i;
  logic [11:0] m_tap_q;
  logic [11:0] m_tap_i_2k;
  logic [11:0] m_tap_q_2k;
  logic [11:0] m_tap_i_8k;
  logic [11:0] m_tap_q_8k;
  logic s_win_valid;
  logic s_win_ready;
  logic [1:0] s_win_branch;
  logic [31:0] s_win_start;
  logic [3:0] s_win_log2n;
  logic [15:0] s_win_symbol;
  logic m_fft_valid;
  logic m_fft_ready;
  logic m_fft_first;
  logic m_fft_last;
  logic [17:0] m_fft_i;
  logic [17:0] m_fft_q;
  logic [5:0] m_fft_exp;
  logic [18:0] m_fft_tag;
  logic [3:0] m_fft_log2n;
  logic m_stat_valid;
  logic [1:0] m_stat_branch;
  logic [15:0] m_stat_symbol;
  logic [13:0] m_stat_blank;
  logic [31:0] m_stat_energy;

  ool_symbol_buffer #(
      .NUM_BRANCHES(NUM_BRANCHES),
      .FFT_LOG2_MAX(FFT_LOG2_MAX)
  ) u_dut (
      .clk          (clk),
      .rst          (rst),
      .s_valid      (s_valid),
      .s_branch     (s_branch),
      .s_i          (s_i),
      .s_q          (s_q),
      .s_blank      (s_blank),
      .s_count      (s_count),
      .m_tap_valid  (m_tap_valid),
      .m_tap_branch (m_tap_branch),
      .m_tap_count  (m_tap_count),
      .m_tap_i      (m_tap_i),
      .m_tap_q      (m_tap_q),
      .m_tap_i_2k   (m_tap_i_2k),
      .m_tap_q_2k   (m_tap_q_2k),
      .m_tap_i_8k   (m_tap_i_8k),
      .m_tap_q_8k   (m_tap_q_8k),
      .s_win_valid  (s_win_valid),
      .s_win_ready  (s_win_ready),
      .s_win_branch (s_win_branch),
      .s_win_start  (s_win_start),
      .s_win_log2n  (s_win_log2n),
      .s_win_symbol (s_win_symbol),
      .m_fft_valid  (m_fft_valid),
      .m_fft_ready  (m_fft_ready),
      .m_fft_first  (m_fft_first),
      .m_fft_last   (m_fft_last),
      .m_fft_i      (m_fft_i),
      .m_fft_q      (m_fft_q),
      .m_fft_exp    (m_fft_exp),
      .m_fft_tag    (m_fft_tag),
      .m_fft_log2n  (m_fft_log2n),
      .m_stat_valid (m_stat_valid),
      .m_stat_branch(m_stat_branch),
      .m_stat_symbol(m_stat_symbol),
      .m_stat_blank (m_stat_blank),
      .m_stat_energy(m_stat_energy)
  );

  task automatic fail(string text);
    errors++;
    if (errors < 20) $error("%s", text);
  endtask

  // Reference store: every sample written, with the first count of its unbroken run
  logic [24:0] history[Nb][History];
  logic [31:0] run_start[Nb];
  logic [31:0] next_count[Nb];
  logic started[Nb];
  logic [31:0] written_count;

  typedef struct {
    logic [1:0]  branch;
    logic [31:0] count;
    logic [23:0] now;
    logic [23:0] lag_2k;
    logic [23:0] lag_8k;
  } tap_t;
  tap_t expected_taps[$];
  int taps_checked;

  function automatic logic [23:0] tap_value(int branch, logic [31:0] count, int lag);
    if (lag >= Depth) return '0;
    if (count - run_start[branch] < lag) return '0;
    return history[branch][(count-lag)%History][23:0];
  endfunction

  // Drive one sample of one branch
  task automatic write_sample(int branch, logic [31:0] count);
    logic [24:0] word;
    tap_t tap;
    word[11:0] = 12'($urandom);
    word[23:12] = 12'($urandom);
    word[24] = ($urandom % 16) == 0;
    if (!started[branch] || (count != next_count[branch])) begin
      run_start[branch] = count;
    end
    started[branch] = 1'b1;
    next_count[branch] = count + 1;
    history[branch][count%History] = word;
    tap.branch = 2'(branch);
    tap.count = count;
    tap.now = word[23:0];
    tap.lag_2k = tap_value(branch, count, 2048);
    tap.lag_8k = tap_value(branch, count, 8192);
    expected_taps.push_back(tap);
    s_valid  <= 1'b1;
    s_branch <= 2'(branch);
    s_i      <= word[11:0];
    s_q      <= word[23:12];
    s_blank  <= word[24];
    s_count  <= count;
    @(posedge clk);
    s_valid <= 1'b0;
    @(posedge clk);
  endtask

  // Writer: branch order 0 to B-1 per sample; the last branch skips a stretch early on
  logic writer_done;
  logic [31:0] first_count;

  task automatic writer(int samples);
    logic [31:0] count;
    count = first_count;
    for (int n = 0; n < samples; n++) begin
      for (int b = 0; b < Nb; b++) begin
        if (!((b == Nb - 1) && (n >= 1000) && (n < 1300))) begin
          write_sample(b, count);
        end
      end
      written_count = count;
      repeat ($urandom % 6) @(posedge clk);
      count++;
      if (n % 4000 == 0) $display("[%0t] writer at sample %0d", $time, n);
    end
  endtask

  // Tap monitor
  always @(posedge clk) begin
    if (!rst && m_tap_valid) begin
      tap_t tap;
      if (expected_taps.size() == 0) begin
        fail("tap beat with nothing written");
      end else begin
        tap = expected_taps.pop_front();
        if (m_tap_branch != tap.branch || m_tap_count != tap.count ||
            {m_tap_q, m_tap_i} != tap.now || {m_tap_q_2k, m_tap_i_2k} != tap.lag_2k ||
            {m_tap_q_8k, m_tap_i_8k} != tap.lag_8k) begin
          fail($sformatf(
               "tap branch %0d count %0d: got %h %h %h, expected %h %h %h",
               tap.branch,
               tap.count,
               {m_tap_q, m_tap_i},
               {m_tap_q_2k, m_tap_i_2k},
               {m_tap_q_8k, m_tap_i_8k},
               tap.now,
               tap.lag_2k,
               tap.lag_8k
               ));
        end
        taps_checked++;
      end
    end
  end

  // Expected window
  typedef struct {
    int branch;
    logic [31:0] start;
    int log2n;
    logic [15:0] symbol;
    int shift;
    int blank;
    logic [31:0] energy;
  } window_t;
  window_t expected_windows[$];
  window_t pending_stat[$];
  int windows_checked;
  int points_checked;

  function automatic window_t model_window(int branch, logic [31:0] start, int log2n,
                                           logic [15:0] symbol);
    window_t window;
    logic [10:0] headroom;
    longint energy;
    int blank;
    headroom = 0;
    energy = 0;
    blank = 0;
    for (int k = 0; k < (1 << log2n); k++) begin
      logic [24:0] word;
      int i;
      int q;
      word = history[branch][(start+k)%History];
      i = $signed(word[11:0]);
      q = $signed(word[23:12]);
      energy += i * i + q * q;
      blank += word[24];
      headroom |= (i < 0) ? 11'(~i) : 11'(i);
    end
    window.branch = branch;
    window.start = start;
    window.log2n = log2n;
    window.symbol = symbol;
    window.shift = 17;
    for (int bit_index = 0; bit_index < 11; bit_index++) begin
      if (headroom[bit_index]) window.shift = 16 - bit_index;
    end
    window.blank = blank;
    energy = energy >> 4;
    window.energy = (energy > 64'hFFFF_FFFF) ? 32'hFFFF_FFFF : 32'(energy);
    return window;
  endfunction

  // Requester: pick windows that stay clear of the writer
  task automatic requester();
    int log2n;
    int branch;
    logic [31:0] low;
    logic [31:0] high;
    logic [31:0] start;
    window_t window;
    for (int w = 0; w < Windows8k + Windows2k; w++) begin
      log2n = (w < Windows8k) ? 13 : 11;
      branch = $urandom % Nb;
      forever begin
        @(posedge clk);
        high = written_count - (1 << log2n) - 16;
        if ($signed(high - run_start[branch]) > 0 && $signed(high - first_count) > 0) break;
      end
      low = written_count + 2500 - Depth;
      if ($signed(low - run_start[branch]) < 0) low = run_start[branch];
      if ($signed(high - low) <= 0) start = high;
      else start = low + ($urandom % (high - low));
      window = model_window(branch, start, log2n, 16'($urandom));
      expected_windows.push_back(window);
      pending_stat.push_back(window);
      s_win_valid  <= 1'b1;
      s_win_branch <= 2'(branch);
      s_win_start  <= start;
      s_win_log2n  <= 4'(log2n);
      s_win_symbol <= window.symbol;
      @(posedge clk);
      while (!s_win_ready) @(posedge clk);
      s_win_valid <= 1'b0;
      $display("[%0t] window %0d: branch %0d start %0d size %0d", $time, w, branch, start,
               1 << log2n);
      repeat ($urandom % 3000) @(posedge clk);
    end
  endtask

  // Statistics monitor
  always @(posedge clk) begin
    if (!rst && m_stat_valid) begin
      window_t window;
      if (pending_stat.size() == 0) begin
        fail("statistics with no window requested");
      end else begin
        window = pending_stat.pop_front();
        if (m_stat_branch != 2'(window.branch) || m_stat_symbol != window.symbol ||
            m_stat_blank != 14'(window.blank) || m_stat_energy != window.energy) begin
          fail($sformatf(
               "stat: got branch %0d symbol %0d blank %0d energy %0d, expected %0d %0d %0d %0d",
               m_stat_branch,
               m_stat_symbol,
               m_stat_blank,
               m_stat_energy,
               window.branch,
               window.symbol,
               window.blank,
               window.energy
               ));
        end
      end
    end
  end

  // FFT side: grant after a random wait, then hold ready for the whole transform
  int point;
  window_t current;
  logic granted;

  always @(posedge clk) begin
    if (rst) begin
      m_fft_ready <= 1'b0;
      granted <= 1'b0;
      point <= 0;
    end else begin
      if (m_fft_valid && !granted && ($urandom % 40 == 0)) begin
        m_fft_ready <= 1'b1;
        granted <= 1'b1;
      end
      if (m_fft_valid && m_fft_ready) begin
        logic [24:0] word;
        logic signed [17:0] want_i;
        logic signed [17:0] want_q;
        if (point == 0) begin
          if (expected_windows.size() == 0) begin
            fail("transform with no window requested");
          end else begin
            current = expected_windows.pop_front();
          end
        end
        word = history[current.branch][(current.start+point)%History];
        want_i = 18'($signed(word[11:0])) <<< current.shift;
        want_q = 18'($signed(word[23:12])) <<< current.shift;
        if (m_fft_i != want_i || m_fft_q != want_q) begin
          fail($sformatf("point %0d: got %0d %0d, expected %0d %0d", point, $signed(m_fft_i),
                         $signed(m_fft_q), want_i, want_q));
        end
        if (m_fft_first != (point == 0) || m_fft_last != (point == (1 << current.log2n) - 1)) begin
          fail($sformatf("point %0d: first %b last %b", point, m_fft_first, m_fft_last));
        end
        if ($signed(m_fft_exp) != -current.shift || m_fft_log2n != 4'(current.log2n) ||
            m_fft_tag != {1'b0, 2'(current.branch), current.symbol}) begin
          fail($sformatf("point %0d: exp %0d tag %h log2n %0d", point, $signed(m_fft_exp),
                         m_fft_tag, m_fft_log2n));
        end
        points_checked <= points_checked + 1;
        if (m_fft_last) begin
          point <= 0;
          m_fft_ready <= 1'b0;
          granted <= 1'b0;
          windows_checked <= windows_checked + 1;
        end else begin
          point <= point + 1;
        end
      end
    end
  end

  // Watchdog
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > MaxCycles) begin
      $error("FAIL %s: watchdog after %0d cycles", test_name, cycle);
      $finish;
    end
  end

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("test=%s", test_name)) test_name = (Nb == 4) ? "symbol_buffer" : "symbol_buffer_small";
    void'($urandom(seed));
    errors = 0;
    cycle = 0;
    taps_checked = 0;
    windows_checked = 0;
    points_checked = 0;
    foreach (started[b]) started[b] = 1'b0;
    foreach (run_start[b]) run_start[b] = '0;
    // Start close to the top so that the count wraps
    first_count = 32'hFFFF_FFFF - 32'(3000 + ($urandom % 1000));
    written_count = first_count - 1;
    rst = 1'b1;
    s_valid = 1'b0;
    s_win_valid = 1'b0;
    s_branch = '0;
    s_i = '0;
    s_q = '0;
    s_blank = '0;
    s_count = '0;
    s_win_branch = '0;
    s_win_start = '0;
    s_win_log2n = '0;
    s_win_symbol = '0;
    repeat (5) @(posedge clk);
    rst <= 1'b0;
    $display("[%0t] %s: reset released, seed %0d", $time, test_name, seed);
    fork
      writer(16000);
      requester();
    join
    repeat (200) @(posedge clk);
    if (windows_checked != Windows8k + Windows2k) begin
      fail($sformatf("%0d of %0d windows streamed", windows_checked, Windows8k + Windows2k));
    end
    if (expected_taps.size() != 0) fail($sformatf("%0d taps missing", expected_taps.size()));
    $display("[%0t] checked %0d taps, %0d windows, %0d points", $time, taps_checked,
             windows_checked, points_checked);
    if (errors == 0) $display("PASS %s", test_name);
    else $error("FAIL %s: %0d errors", test_name, errors);
    $finish;
  end

endmodule
