// Supervisor unit testbench

`timescale 1ns / 1ps

module tb_supervisor;

  localparam int NB = 4;
  localparam int META_W = 132;
  localparam int N = 2048;
  localparam int G = 512;
  localparam int SYMBOL_LEN = N + G;
  localparam int SAMPLE_DIV = 2;
  localparam int MARGIN = 8;
  localparam int GRID0 = 3000;
  localparam int DETECT_TIMEOUT = 60000;
  localparam int STEP_TIMEOUT = 40000;
  localparam int SYMBOL_TIMEOUT = 30000;
  localparam int DRAIN_TIMEOUT = 20000;
  localparam int WATCHDOG = 3000000;
  localparam int EV_LOCK = 1, EV_LOSS = 2, EV_EXCLUDED = 3, EV_RECOVERING = 4, EV_READMITTED = 5;
  localparam int META_MODE = 16, META_GUARD_LSB = 17, META_VALID_LSB = 19, META_OFFSET_LSB = 103;
  localparam int META_CASCADE = 121, META_SEND = 122, META_LIVE = 123, META_EPOCH_LSB = 128;
  localparam int BACKOFF = 16;
  localparam int EPOCH_LIMIT = BACKOFF + N / 32;
  localparam int EV_SAMPLE_BREAK = 7, EV_DRAIN_DONE = 8, EV_ACQ_FAIL = 9;

  logic clk = 1'b0;
  logic rst = 1'b1;
  always #1 clk = ~clk;

  // Stimulus
  logic go = 1'b0;
  logic abort = 1'b0;
  logic capture_cfg_ack = 1'b1;
  logic adc_in_reset = 1'b0;
  logic sample_break = 1'b0;
  logic sample_overflow = 1'b0;
  logic [NB-1:0] branch_en = '1;

  // Sample counter
  logic s_count_valid = 1'b0;
  logic [31:0] s_count = 32'd0;
  int sample_phase = 0;

  // DUT ports
  logic acq_start, acq_search_start, acq_phase_start, acq_monitor_en;
  logic acq_det_valid = 0, acq_int_valid = 0, acq_int_fail = 0, acq_phase_valid = 0;
  logic acq_mode_mismatch = 0;
  logic [31:0] acq_det_start = 0;
  logic [1:0] acq_phase = 0;
  logic trk_load, trk_enable;
  logic trk_carrier_settled = 1'b1;
  logic win_adj_valid = 0;
  logic [15:0] win_adj = 0;
  logic m_win_valid, m_win_ready;
  logic [1:0] m_win_branch;
  logic [31:0] m_win_start;
  logic [3:0] m_win_log2n;
  logic [15:0] m_win_symbol;
  logic s_stat_valid = 0;
  logic [1:0] s_stat_branch = 0;
  logic [15:0] s_stat_symbol = 0;
  logic [13:0] s_stat_blank = 0;
  logic [31:0] s_stat_energy = 0;
  logic s_bin_valid = 0, s_bin_first = 0;
  logic [5:0] s_bin_exp = 0;
  logic [18:0] s_bin_tag = 0;
  logic s_cp_valid = 0;
  logic [1:0] s_cp_branch = 0;
  logic [15:0] s_cp_symbol = 0;
  logic [31:0] s_cp_sum_i = 0, s_cp_sum_q = 0, s_cp_energy = 0;
  logic routed_valid = 0;
  logic [15:0] routed_symbol = 0;
  logic m_pass_valid, m_pass_ready, m_pass_drain;
  logic [15:0] m_pass_symbol;
  logic pass_done = 0;
  logic map_mode, map_ready;
  logic [2:0] gstate;
  logic [2*NB-1:0] bstate;
  logic rx_mode;
  logic [1:0] rx_guard;
  logic [16*META_W-1:0] meta_table;
  logic hist_pop = 0;
  logic [63:0] node_table;
  logic casc_accepted;
  bit casc_on = 0;
  bit drain_block = 0;
  logic [31:0] hist_data;
  logic [5:0] hist_level;
  logic [8:0] irq_events;
  logic [15:0] count_events;

  ool_supervisor #(
      .NUM_BRANCHES  (NB),
      .FFT_LOG2_MAX  (13),
      .DETECT_TIMEOUT(DETECT_TIMEOUT),
      .STEP_TIMEOUT  (STEP_TIMEOUT),
      .SYMBOL_TIMEOUT(SYMBOL_TIMEOUT),
      .DRAIN_TIMEOUT (DRAIN_TIMEOUT)
  ) dut (
      .clk              (clk),
      .rst              (rst),
      .go               (go),
      .abort            (abort),
      .steps_ready      (1'b1),
      .branch_en        (branch_en),
      .force_mode_en    (1'b0),
      .force_mode       (1'b0),
      .lock_recover     (4'd2),
      .lock_loss        (4'd4),
      .blank_limit      (14'd256),
      .quality_thr      (8'd96),
      .energy_floor     (16'd64),
      .window_backoff   (8'(BACKOFF)),
      .capture_cfg_ack  (capture_cfg_ack),
      .s_count_valid    (s_count_valid),
      .s_count          (s_count),
      .sample_break     (sample_break),
      .sample_overflow  (sample_overflow),
      .adc_in_reset     (adc_in_reset),
      .acq_start        (acq_start),
      .acq_det_valid    (acq_det_valid),
      .acq_det_mode     (1'b0),
      .acq_det_guard    (2'd3),
      .acq_det_start    (acq_det_start),
      .acq_search_start (acq_search_start),
      .acq_int_valid    (acq_int_valid),
      .acq_int_fail     (acq_int_fail),
      .acq_phase_start  (acq_phase_start),
      .acq_phase_valid  (acq_phase_valid),
      .acq_phase        (acq_phase),
      .acq_monitor_en   (acq_monitor_en),
      .acq_mode_mismatch(acq_mode_mismatch),
      .trk_settled      (1'b1),
      .trk_carrier_settled(trk_carrier_settled),
      .trk_load         (trk_load),
      .trk_enable       (trk_enable),
      .win_adj_valid    (win_adj_valid),
      .win_adj          (win_adj),
      .m_win_valid      (m_win_valid),
      .m_win_ready      (m_win_ready),
      .m_win_branch     (m_win_branch),
      .m_win_start      (m_win_start),
      .m_win_log2n      (m_win_log2n),
      .m_win_symbol     (m_win_symbol),
      .s_stat_valid     (s_stat_valid),
      .s_stat_branch    (s_stat_branch),
      .s_stat_symbol    (s_stat_symbol),
      .s_stat_blank     (s_stat_blank),
      .s_stat_energy    (s_stat_energy),
      .s_bin_valid      (s_bin_valid),
      .s_bin_first      (s_bin_first),
      .s_bin_exp        (s_bin_exp),
      .s_bin_tag        (s_bin_tag),
      .s_cp_valid       (s_cp_valid),
      .s_cp_branch      (s_cp_branch),
      .s_cp_symbol      (s_cp_symbol),
      .s_cp_sum_i       (s_cp_sum_i),
      .s_cp_sum_q       (s_cp_sum_q),
      .s_cp_energy      (s_cp_energy),
      .routed_valid     (routed_valid),
      .routed_symbol    (routed_symbol),
      .m_pass_valid     (m_pass_valid),
      .m_pass_ready     (m_pass_ready),
      .m_pass_symbol    (m_pass_symbol),
      .m_pass_drain     (m_pass_drain),
      .pass_done        (pass_done),
      .casc_accepted    (casc_accepted),
      .map_mode         (map_mode),
      .map_ready        (map_ready),
      .gstate           (gstate),
      .bstate           (bstate),
      .rx_mode          (rx_mode),
      .rx_guard         (rx_guard),
      .meta_table       (meta_table),
      .node_table       (node_table),
      .hist_pop         (hist_pop),
      .hist_data        (hist_data),
      .hist_level       (hist_level),
      .irq_events       (irq_events),
      .count_events     (count_events)
  );

  // Scoreboard state
  int errors = 0;
  string test_name;
  initial if (!$value$plusargs("test=%s", test_name)) test_name = "supervisor";
  longint cycle = 0;
  int offset_now = 0;
  int tx_of_index[int];
  bit branch_fails[int];
  bit branch_blanked[int];
  bit all_fail = 0;
  bit glitch_first_track = 1;
  int first_tracked = -1;
  bit acq_answer = 1;
  bit drain_stall = 0;
  int lock_count = 0;
  int track_completed = 0;
  int loss_count = 0;
  int excluded_count = 0;
  int readmitted_count = 0;
  longint last_drain_pass = -1;
  int drain_passes = 0;
  int drain_min_gap = 1 << 30;
  int passes_sent[$];
  int last_sent_index = -1;
  int history_events[$];
  int history_index[$];
  int history_branch[$];

  task automatic fail(input string why);
    errors++;
    $error("%s", why);
  endtask

  function automatic int tx_number(input int start, input int offset);
    return (start - offset - GRID0) / SYMBOL_LEN;
  endfunction

  function automatic bit branch_passes(input int b, input int tx);
    if (all_fail) return 1'b0;
    return !branch_fails.exists(b * 100000 + tx);
  endfunction

  function automatic logic [META_W-1:0] meta_entry(input int index);
    return meta_table[(index%16)*META_W+:META_W];
  endfunction

  always @(posedge clk) cycle++;

  // Elementary sample count
  always @(posedge clk) begin
    s_count_valid <= 1'b0;
    if (!adc_in_reset) begin
      sample_phase <= (sample_phase + 1) % SAMPLE_DIV;
      if (sample_phase == 0) begin
        s_count_valid <= 1'b1;
        s_count <= s_count + 1;
      end
    end
  end

  // Acquisition model
  // Sample at the falling edge, clear of the design's updates
  int phase_tx;
  int searches = 0;
  initial begin
    forever begin
      @(negedge clk);
      if (acq_start && acq_answer) begin
        fork
          begin
            int now, k;
            repeat (4000) @(posedge clk);
            if (gstate == 3'd1 && acq_answer) begin
              now = s_count;
              k   = (now - GRID0) / SYMBOL_LEN - 1;
              acq_det_start <= GRID0 + k * SYMBOL_LEN;
              offset_now = 0;
              acq_det_valid <= 1'b1;
              @(posedge clk);
              acq_det_valid <= 1'b0;
              $display("[%0t] acquisition: detected grid at %0d", $time, GRID0 + k * SYMBOL_LEN);
            end
          end
        join_none
      end
      if (acq_search_start) begin
        searches++;
        fork
          begin
            repeat (2 * SYMBOL_LEN * SAMPLE_DIV) @(posedge clk);
            // The first search fails and must be retried
            if (searches == 1) begin
              acq_int_fail <= 1'b1;
              @(posedge clk);
              acq_int_fail <= 1'b0;
              $display("[%0t] acquisition: integer search failed", $time);
            end else begin
              acq_int_valid <= 1'b1;
              @(posedge clk);
              acq_int_valid <= 1'b0;
              $display("[%0t] acquisition: integer offset found", $time);
            end
          end
        join_none
      end
      if (acq_phase_start) begin
        fork
          begin
            int index;
            // The phase is relative to the index of the next transform
            @(negedge clk);
            while (!(s_bin_valid && s_bin_first && !s_bin_tag[18])) @(negedge clk);
            index = s_bin_tag[15:0];
            phase_tx = tx_of_index[index] - index;
            repeat (500) @(posedge clk);
            acq_phase <= phase_tx[1:0];
            acq_phase_valid <= 1'b1;
            @(posedge clk);
            acq_phase_valid <= 1'b0;
            $display("[%0t] acquisition: pilot phase %0d", $time, phase_tx % 4);
          end
        join_none
      end
    end
  end

  assign map_ready = 1'b1;

  // Symbol buffer and FFT model, one window at a time in request order
  typedef struct {
    int branch;
    int index;
    int start;
  } window_t;
  window_t windows[$];

  always @(posedge clk) m_win_ready <= ($urandom_range(0, 3) != 0);

  always @(posedge clk) begin
    if (m_win_valid && m_win_ready && !rst) begin
      int tx, end_sample;
      window_t w;
      tx = tx_number(m_win_start, offset_now);
      end_sample = m_win_start + N - 1 + MARGIN;
      if (m_win_log2n != 4'd11) fail($sformatf("window log2n %0d", m_win_log2n));
      if (m_win_start != GRID0 + tx * SYMBOL_LEN + offset_now)
        fail($sformatf("window start %0d off the grid (offset %0d)", m_win_start, offset_now));
      if ($signed(s_count - end_sample) < 0)
        fail($sformatf("window %0d requested before its samples", m_win_start));
      if ($signed(s_count - end_sample) > 64 && (gstate == 3'd2 || gstate == 3'd3))
        fail($sformatf("window %0d requested late at %0d", m_win_start, s_count));
      tx_of_index[int'(m_win_symbol)] = tx;
      w.branch = m_win_branch;
      w.index = m_win_symbol;
      w.start = m_win_start;
      windows.push_back(w);
    end
  end

  initial begin
    window_t w;
    forever begin
      @(posedge clk);
      if (windows.size() != 0) begin
        w = windows.pop_front();
        repeat (10) @(posedge clk);
        s_stat_valid <= 1'b1;
        s_stat_branch <= w.branch;
        s_stat_symbol <= w.index;
        s_stat_blank <= branch_blanked.exists(
            w.branch * 100000 + tx_number(w.start, offset_at(w.index))
        ) ? 14'd300 : 14'd0;
        s_stat_energy <= 32'd1000 << 16;
        @(posedge clk);
        s_stat_valid <= 1'b0;
        repeat (20) @(posedge clk);
        s_bin_valid <= 1'b1;
        s_bin_first <= 1'b1;
        s_bin_exp   <= 6'd3;
        s_bin_tag   <= {1'b0, 2'(w.branch), 16'(w.index)};
        @(posedge clk);
        s_bin_valid <= 1'b0;
        s_bin_first <= 1'b0;
        repeat (300) @(posedge clk);
        s_cp_valid <= 1'b1;
        s_cp_branch <= w.branch;
        s_cp_symbol <= w.index;
        s_cp_sum_i <= (branch_passes(
            w.branch, tx_number(w.start, offset_at(w.index))
        ) && !(glitch_first_track && w.index == first_tracked)) ? 32'd1000000 : 32'd1000;
        s_cp_sum_q <= 32'd1000;
        s_cp_energy <= 32'd2000000;
        routed_valid <= 1'b1;
        routed_symbol <= w.index;
        @(posedge clk);
        s_cp_valid   <= 1'b0;
        routed_valid <= 1'b0;
      end
    end
  end

  int offset_of_index[int];
  always @(posedge clk)
    if (m_win_valid && m_win_ready && !rst)
      offset_of_index[int'(m_win_symbol)] = offset_now;
  function automatic int offset_at(input int index);
    return offset_of_index.exists(index) ? offset_of_index[index] : 0;
  endfunction

  // Channel estimator model
  bit pass_busy = 0;
  assign m_pass_ready = (!pass_busy || (drain_stall && m_pass_drain)) && !(drain_block && gstate == 3'd4);

  // Second chip: its symbol is accepted with every normal pass while casc_on is set
  assign casc_accepted = casc_on && m_pass_valid && m_pass_ready && !m_pass_drain;
  int cascade_passes = 0;
  always @(posedge clk) begin
    if (casc_accepted && !rst) begin
      int index;
      index = m_pass_symbol;
      fork
        begin
          @(posedge clk);
          #0.1;
          if (!meta_entry(index) [META_CASCADE])
            fail($sformatf("symbol %0d accepted a cascade symbol without CASCADE", index));
          cascade_passes++;
        end
      join_none
    end
  end

  always @(posedge clk) begin
    if (m_pass_valid && m_pass_ready && !rst) begin
      int index;
      index = m_pass_symbol;
      if (last_sent_index >= 0 && index != ((last_sent_index + 1) & 16'hFFFF) && !m_pass_drain)
        $display("[%0t] note: pass %0d follows %0d", $time, index, last_sent_index);
      last_sent_index = index;
      passes_sent.push_back(index);
      if (!meta_entry(index) [META_SEND]) fail($sformatf("pass of symbol %0d without SEND", index));
      if (m_pass_drain) begin
        if (last_drain_pass >= 0 && cycle - last_drain_pass < drain_min_gap)
          drain_min_gap = cycle - last_drain_pass;
        last_drain_pass = cycle;
        drain_passes++;
      end
      if (!(drain_stall && m_pass_drain)) begin
        fork
          begin
            pass_busy = 1;
            repeat (300) @(posedge clk);
            pass_done <= 1'b1;
            pass_busy = 0;
            @(posedge clk);
            pass_done <= 1'b0;
          end
        join_none
      end
    end
  end

  // Validity decided per symbol
  logic [3:0] valid_of_index[int];
  logic [3:0] node_of_index[int];
  always @(posedge clk)
    if (dut.complete_valid && !rst) begin
      valid_of_index[int'(dut.complete_symbol)] = dut.complete_mask;
      node_of_index[int'(dut.complete_symbol)] = node_table[(dut.complete_symbol%16)*4+:4];
    end

  // Symbols completed since TRACK began
  always @(posedge clk) begin
    if (gstate != 3'd2 && gstate != 3'd3) track_completed <= 0;
    else if (gstate == 3'd2 && dut.complete_valid) track_completed <= track_completed + 1;
  end

  // Events
  always @(posedge clk) begin
    if (irq_events[0] && !rst) lock_count++;
    if (irq_events[1] && !rst) loss_count++;
    if (irq_events[2] && !rst) excluded_count++;
    if (irq_events[3] && !rst) readmitted_count++;
    hist_pop <= 1'b0;
    if (hist_data[31] && !hist_pop && !rst) begin
      history_events.push_back(hist_data[19:16]);
      history_index.push_back(hist_data[15:0]);
      history_branch.push_back(hist_data[21:20]);
      $display("[%0t] history: event %0d index %0d branch %0d", $time, hist_data[19:16],
               hist_data[15:0], hist_data[21:20]);
      hist_pop <= 1'b1;
    end
  end

  // Window epoch: a symbol takes the next epoch after a grid load or a move
  // earlier by more than BACKOFF, once however many such events came before it
  int epoch_model = 0;
  bit epoch_step = 0;
  int epoch_of_index[int];

  // Metadata written for each symbol
  always @(posedge clk) begin
    if (dut.issue_valid && !rst) begin
      epoch_model = (epoch_model + int'(epoch_step)) % 16;
      epoch_step = 0;
      epoch_of_index[int'(dut.issue_symbol)] = epoch_model;
      fork
        begin
          int index, expect_offset, expect_epoch;
          logic [META_W-1:0] e;
          index = dut.issue_symbol;
          expect_offset = offset_now;
          expect_epoch = epoch_model;
          @(posedge clk);
          #0.1;
          e = meta_entry(index);
          if (e[15:0] != 16'(index)) fail($sformatf("meta INDEX %0d for %0d", e[15:0], index));
          if (e[META_MODE] != 1'b0) fail("meta MODE");
          if (e[META_GUARD_LSB+:2] != 2'd3) fail("meta GUARD");
          if (e[META_VALID_LSB+:4] != 4'd0) fail("meta VALID not cleared");
          if (e[META_LIVE] != 1'b1) fail("meta LIVE");
          if (e[META_SEND] != (gstate == 3'd3)) fail("meta SEND");
          if ($signed(e[META_OFFSET_LSB+:16]) != expect_offset) fail("meta OFFSET");
          if (e[META_EPOCH_LSB+:4] != 4'(expect_epoch))
            fail($sformatf("meta EPOCH %0d for %0d, expected %0d", e[META_EPOCH_LSB+:4], index,
                           expect_epoch));
        end
      join_none
    end
    if (rst) begin
      epoch_model = 0;
      epoch_step = 0;
    end
    if (win_adj_valid && $signed(win_adj) < -EPOCH_LIMIT) epoch_step = 1;
    if (acq_det_valid) epoch_step = 1;
  end

  // Pilot phase alignment of tracked symbols
  always @(posedge clk) begin
    if (m_win_valid && m_win_ready && !rst && (gstate == 3'd2 || gstate == 3'd3)) begin
      if (((m_win_symbol - tx_number(m_win_start, offset_now)) & 3) != 0)
        fail($sformatf("symbol %0d is not aligned to its pilot phase", m_win_symbol));
    end
  end

  task automatic wait_state(input logic [2:0] state, input int limit, input string what);
    int n;
    n = 0;
    while (gstate != state && n < limit) begin
      @(posedge clk);
      n++;
    end
    if (gstate != state) fail($sformatf("timed out waiting for %s", what));
    else $display("[%0t] state %0d reached: %s", $time, state, what);
  endtask

  // A move that arrives during a symbol's requests and is applied after them
  task automatic move_during_requests(input int samples);
    @(posedge clk);
    wait (dut.u_seq.state_reg == 2'd3);
    win_adj <= 16'(samples);
    win_adj_valid <= 1'b1;
    @(posedge clk);
    win_adj_valid <= 1'b0;
    wait (dut.u_seq.state_reg != 2'd3);
    offset_now = offset_now + samples;
  endtask

  task automatic wait_symbols(input int count);
    repeat (count * SYMBOL_LEN * SAMPLE_DIV) @(posedge clk);
  endtask

  function automatic int find_event(input int code, input int from);
    for (int i = from; i < history_events.size(); i++) if (history_events[i] == code) return i;
    return -1;
  endfunction

  function automatic int tx_to_index(input int tx);
    foreach (tx_of_index[index]) if (tx_of_index[index] == tx && index >= 0) return index;
    return -1;
  endfunction

  // Watchdog
  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $error("FAIL %s: watchdog", test_name);
    $finish;
  end

  // Scenarios
  initial begin
    int tx_drop, index_drop, index_back, pos, last_before, first_after, lock_pos, epoch_before;
    $display("supervisor: reset");
    repeat (10) @(posedge clk);
    rst <= 1'b0;
    repeat (10) @(posedge clk);

    // Unanswered detection restarts acquisition
    $display("supervisor: detection timeout");
    acq_answer = 0;
    go <= 1'b1;
    @(posedge clk);
    go <= 1'b0;
    wait_state(3'd1, 100, "ACQUIRE after GO");
    repeat (DETECT_TIMEOUT + 200) @(posedge clk);
    if (find_event(EV_ACQ_FAIL, 0) < 0) fail("no ACQUISITION_FAIL after the detection timeout");
    acq_answer = 1;

    // Bring-up
    // The first tracked symbol fails on every branch
    $display("supervisor: bring-up to LOCKED");
    wait_state(3'd2, 400000, "TRACK");
    first_tracked = dut.ptr_value_reg;
    wait_state(3'd3, 400000, "LOCKED");
    repeat (4) @(posedge clk);
    if (lock_count != 1) fail("LOCK interrupt missing");
    glitch_first_track = 0;
    if (bstate != 8'hFF) fail($sformatf("branch states %h at lock", bstate));
    if (searches != 2) fail($sformatf("%0d integer searches, expected a retry", searches));
    // Branch events are logged in TRACK too
    lock_pos = find_event(EV_LOCK, 0);
    for (int b = 0; b < NB; b++) begin
      int found;
      found = 0;
      for (int i = 0; i < lock_pos; i++)
        if (history_events[i] == EV_EXCLUDED && history_branch[i] == b
            && history_index[i] == first_tracked)
          found = 1;
      if (!found) fail($sformatf("EXCLUDED of branch %0d in TRACK not logged", b));
    end
    wait_symbols(14);
    if (passes_sent.size() < 5) fail($sformatf("only %0d passes after lock", passes_sent.size()));
    $display("supervisor: %0d passes sent", passes_sent.size());

    // Window move
    $display("supervisor: window move of 8 samples");
    @(posedge clk);
    wait (dut.u_seq.state_reg == 2'd3);
    win_adj <= 16'd8;
    win_adj_valid <= 1'b1;
    @(posedge clk);
    win_adj_valid <= 1'b0;
    wait (dut.u_seq.state_reg != 2'd3);
    offset_now = 8;
    wait_symbols(3);

    // A move while the sequencer waits for samples applies to the very next
    // window, whose start and OFFSET the monitors check
    $display("supervisor: window move of -8 samples while waiting");
    wait (dut.u_seq.state_reg != 2'd2);
    wait (dut.u_seq.state_reg == 2'd2);
    win_adj <= -16'sd8;
    win_adj_valid <= 1'b1;
    @(posedge clk);
    win_adj_valid <= 1'b0;
    offset_now = 0;
    wait_symbols(3);

    // Moves earlier by more than BACKOFF + N/32 start a new window epoch, at
    // most one per symbol, and neither a move of exactly that size nor a move
    // later does
    $display("supervisor: window epochs");
    epoch_before = epoch_model;
    move_during_requests(-(EPOCH_LIMIT + 8));
    wait_symbols(2);
    if (epoch_model != (epoch_before + 1) % 16)
      fail($sformatf("epoch %0d after a move of %0d", epoch_model, -(EPOCH_LIMIT + 8)));
    move_during_requests(-EPOCH_LIMIT);
    wait_symbols(2);
    if (epoch_model != (epoch_before + 1) % 16) fail("a move of -(BACKOFF + N/32) started an epoch");
    move_during_requests(-(EPOCH_LIMIT + 4));
    wait (dut.u_seq.state_reg == 2'd2);
    win_adj <= -16'(EPOCH_LIMIT + 4);
    win_adj_valid <= 1'b1;
    @(posedge clk);
    win_adj_valid <= 1'b0;
    offset_now = offset_now - (EPOCH_LIMIT + 4);
    wait_symbols(2);
    if (epoch_model != (epoch_before + 2) % 16)
      fail($sformatf("epoch %0d after two moves before one symbol", epoch_model));
    move_during_requests(-offset_now);
    wait_symbols(2);
    if (epoch_model != (epoch_before + 2) % 16) fail("a move later started an epoch");
    foreach (epoch_of_index[index]) begin
      int step;
      if (epoch_of_index.exists(index + 1)) begin
        step = (epoch_of_index[index+1] - epoch_of_index[index] + 16) % 16;
        if (step > 1) fail($sformatf("epoch stepped by %0d at symbol %0d", step, index + 1));
      end
    end
    $display("supervisor: epoch %0d after the moves", epoch_model);

    // Branch 1 blanked beyond the limit for one symbol
    $display("supervisor: branch 1 blanked for one symbol");
    tx_drop = tx_number(m_win_start, offset_now) + 3;
    branch_blanked[1*100000+tx_drop] = 1;
    wait_symbols(6);
    index_drop = tx_to_index(tx_drop);
    if (valid_of_index[index_drop] != 4'b1101)
      fail($sformatf("blanked symbol %0d VALID %b", index_drop, valid_of_index[index_drop]));
    if (valid_of_index[index_drop+1] != 4'b1111) fail("blanked branch not back on the next symbol");
    if (find_event(EV_EXCLUDED, lock_pos) >= 0) fail("blanking excluded the branch");

    // Branch 2 dies for ten symbols
    $display("supervisor: branch 2 dropout");
    tx_drop = tx_number(m_win_start, offset_now) + 3;
    // The first symbol back still fails, its product is with a dead symbol
    for (int k = 0; k < 11; k++) branch_fails[2*100000+tx_drop+k] = 1;
    wait_symbols(22);
    index_drop = tx_to_index(tx_drop);
    index_back = tx_to_index(tx_drop + 10);
    pos = find_event(EV_EXCLUDED, lock_pos);
    if (pos < 0) fail("no EXCLUDED event");
    else if (history_index[pos] != index_drop || history_branch[pos] != 2)
      fail($sformatf(
           "EXCLUDED at %0d branch %0d, expected %0d",
           history_index[pos],
           history_branch[pos],
           index_drop
           ));
    pos = find_event(EV_READMITTED, lock_pos);
    if (pos < 0) fail("no READMITTED event");
    else if (history_index[pos] != index_back + 4)
      fail($sformatf("READMITTED at %0d, expected %0d", history_index[pos], index_back + 4));
    if (excluded_count != 1 || readmitted_count != 1) fail("branch interrupts");
    for (int i = index_drop - 1; i <= index_back + 5; i++) begin
      logic [3:0] valid;
      valid = valid_of_index.exists(i) ? valid_of_index[i] : 4'hx;
      if (valid[2] != (i < index_drop || i >= index_back + 4))
        fail($sformatf("symbol %0d branch 2 VALID %0d", i, valid[2]));
      if (valid[1:0] != 2'b11 || valid[3] != 1'b1)
        fail($sformatf("symbol %0d lost a good branch", i));
      // Passing symbols before the readmission are usable pilot nodes
      if (node_of_index.exists(i) && node_of_index[i][2] != (i < index_drop || i > index_back))
        fail($sformatf("symbol %0d branch 2 node %0d", i, node_of_index[i][2]));
    end
    $display("supervisor: branch 2 excluded at %0d, readmitted at %0d", index_drop, index_back + 4);

    // Global loss with stalled drain passes
    $display("supervisor: global loss and drain");
    drain_stall = 1;
    last_before = last_sent_index;
    all_fail = 1;
    wait_state(3'd4, 200000, "DRAIN");
    repeat (4) @(posedge clk);
    if (loss_count != 1) fail("LOSS interrupt missing");
    all_fail = 0;
    wait_state(3'd1, 400000, "ACQUIRE after drain");
    repeat (4) @(posedge clk);
    if (drain_passes < 7) fail($sformatf("only %0d drain passes", drain_passes));
    if (drain_min_gap < dut.u_seq.period_reg - 2)
      fail($sformatf(
           "drain passes %0d cycles apart, period %0d", drain_min_gap, dut.u_seq.period_reg));
    $display("supervisor: %0d drain passes, closest %0d cycles apart", drain_passes, drain_min_gap);
    if (find_event(EV_DRAIN_DONE, 0) < 0) fail("no DRAIN_DONE event");
    drain_stall = 0;
    last_before = last_sent_index;
    offset_now  = 0;
    wait_state(3'd3, 400000, "LOCKED again");
    wait_symbols(10);
    first_after = passes_sent[$] - 1;
    if (passes_sent.size() == 0 || $signed(16'(passes_sent[$] - last_before)) <= 0)
      fail("symbol index went back after relock");

    // Cascade symbols keep the receiver locked without any local branch
    $display("supervisor: cascade alone");
    casc_on = 1;
    all_fail = 1;
    wait_symbols(10);
    if (gstate != 3'd3) fail("loss while cascade symbols were accepted");
    if (cascade_passes < 8) fail($sformatf("only %0d passes with a cascade symbol", cascade_passes));
    casc_on = 0;
    wait_state(3'd4, 12 * SYMBOL_LEN * SAMPLE_DIV, "DRAIN once the cascade stops");
    all_fail = 0;
    wait_state(3'd3, 400000, "LOCKED after the cascade test");

    // A drain pass that the estimator never takes is withdrawn after DRAIN_TIMEOUT
    $display("supervisor: drain pass timeout");
    drain_block = 1;
    pos = history_events.size();
    all_fail = 1;
    wait_state(3'd4, 200000, "DRAIN with a blocked estimator");
    all_fail = 0;
    wait_state(3'd1, DRAIN_TIMEOUT + 4 * SYMBOL_LEN * SAMPLE_DIV, "ACQUIRE after a drain timeout");
    repeat (10) @(posedge clk);
    if (m_pass_valid) fail("drain pass still requested after the timeout");
    if (find_event(EV_DRAIN_DONE, pos) < 0) fail("no DRAIN_DONE after the drain timeout");
    drain_block = 0;
    wait_state(3'd3, 400000, "LOCKED after the drain timeout");

    // ADC reset while locked
    $display("supervisor: ADC reset");
    capture_cfg_ack <= 1'b0;
    adc_in_reset <= 1'b1;
    wait_state(3'd4, 1000, "DRAIN after ADC reset");
    repeat (2000) @(posedge clk);
    adc_in_reset <= 1'b0;
    wait_state(3'd1, 400000, "ACQUIRE after ADC reset drain");
    repeat (5000) @(posedge clk);
    if (dut.step_reg != 0) fail("acquisition restarted before capture_cfg_ack");
    offset_now = 0;
    capture_cfg_ack <= 1'b1;
    wait_state(3'd3, 400000, "LOCKED after ADC reset");

    // Another mode seen by the monitor
    $display("supervisor: mode mismatch");
    pos = history_events.size();
    @(negedge clk);
    acq_mode_mismatch <= 1'b1;
    @(negedge clk);
    acq_mode_mismatch <= 1'b0;
    wait_state(3'd4, 10, "DRAIN after mode mismatch");
    repeat (10) @(posedge clk);
    if (find_event(6, pos) < 0) fail("no MODE_CHANGE event");
    // TRACK that never locks gives up after 16 symbols
    wait_state(3'd2, 400000, "TRACK after mode mismatch");
    pos = history_events.size();
    all_fail = 1;
    wait_state(3'd4, 16 * 2 * SYMBOL_LEN * SAMPLE_DIV, "DRAIN from TRACK");
    all_fail = 0;
    repeat (10) @(posedge clk);
    if (find_event(EV_ACQ_FAIL, pos) < 0) fail("no ACQUISITION_FAIL from an expired TRACK");
    if (find_event(EV_LOSS, pos) >= 0) fail("LOSS from TRACK");
    wait_state(3'd3, 400000, "LOCKED after mode mismatch");

    // With the clock loop settled, LOCK also waits for the carrier loops,
    // or for the twelfth symbol completed in TRACK
    $display("supervisor: relock with the carrier loops never settled");
    trk_carrier_settled = 1'b0;
    @(negedge clk);
    acq_mode_mismatch <= 1'b1;
    @(negedge clk);
    acq_mode_mismatch <= 1'b0;
    wait_state(3'd2, 400000, "TRACK with the carrier loops unsettled");
    wait_state(3'd3, 20 * 2 * SYMBOL_LEN * SAMPLE_DIV, "LOCKED after twelve tracked symbols");
    $display("supervisor: LOCKED after %0d symbols completed in TRACK", track_completed);
    if (track_completed != 12)
      fail($sformatf("LOCKED after %0d tracked symbols with the carrier loops unsettled, expected 12",
                     track_completed));

    $display("supervisor: relock with the carrier loops settling at the sixth tracked symbol");
    @(negedge clk);
    acq_mode_mismatch <= 1'b1;
    @(negedge clk);
    acq_mode_mismatch <= 1'b0;
    wait_state(3'd2, 400000, "TRACK with the carrier loops unsettled");
    while (gstate == 3'd2 && track_completed < 6) @(posedge clk);
    if (gstate != 3'd2) fail("left TRACK before the carrier loops settled");
    trk_carrier_settled = 1'b1;
    wait_state(3'd3, 2 * SYMBOL_LEN * SAMPLE_DIV, "LOCKED once the carrier loops settled");
    $display("supervisor: LOCKED after %0d symbols completed in TRACK", track_completed);
    if (track_completed != 6)
      fail($sformatf("LOCKED after %0d tracked symbols, expected 6 with the carrier loops settled there",
                     track_completed));

    // Abort
    $display("supervisor: abort");
    abort <= 1'b1;
    @(posedge clk);
    abort <= 1'b0;
    @(posedge clk);
    if (gstate != 3'd0) fail("abort did not return to IDLE");
    repeat (2000) @(posedge clk);
    if (gstate != 3'd0 || m_pass_valid) fail("activity after abort");

    if (errors == 0) $display("PASS %s", test_name);
    else $error("FAIL %s: %0d errors", test_name, errors);
    $finish;
  end

endmodule
