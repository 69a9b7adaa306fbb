// Corner-case tests

  // Exclusion of a branch that dies in transmitted symbol first, and readmission from its
  // return at back (back < 0: it stays dead)
  task automatic check_branch_events(int branch, int first, int back);
    int tx;
    int earlier = 0;
    int excluded_tx = -1;
    int readmitted_tx = -1;
    foreach (history_event[i]) begin
      if (history_branch[i] != branch) continue;
      if (history_event[i] != EventExcluded && history_event[i] != EventReadmitted) continue;
      tx = sb.to_tx(history_symbol[i]);
      if (tx < first) earlier = history_event[i];
      else if (history_event[i] == EventExcluded) begin
        if (excluded_tx < 0 && (back < 0 || tx < back)) excluded_tx = tx;
      end else if (back >= 0 && tx < back)
        tb_error($sformatf("branch %0d readmitted from symbol %0d while dead (%0d to %0d)",
                           branch, tx, first, back - 1));
      else if (readmitted_tx < 0) readmitted_tx = tx;
    end
    $display("branch: branch %0d dead from transmitted symbol %0d%s", branch, first,
             back >= 0 ? $sformatf(" to %0d", back - 1) : "");
    $display("branch: excluded from symbol %0d, readmitted from %0d%s", excluded_tx,
             readmitted_tx, earlier == EventExcluded ? " (already excluded before it died)" : "");
    if (earlier == EventExcluded) ;
    else if (excluded_tx < 0) tb_error($sformatf("no EXCLUDED event for branch %0d", branch));
    else if (excluded_tx > first + 1)
      tb_error($sformatf("branch %0d excluded from symbol %0d, so it weighted %0d dead symbols",
                         branch, excluded_tx, excluded_tx - first));
    if (back < 0) begin
      if (readmitted_tx >= 0)
        tb_error($sformatf("branch %0d readmitted at %0d, but it never returns", branch,
                           readmitted_tx));
    end else if (readmitted_tx < 0)
      tb_error($sformatf("no READMITTED event for branch %0d", branch));
    else if (readmitted_tx > back + 8)
      tb_error($sformatf("branch %0d readmitted from symbol %0d, limit %0d", branch,
                         readmitted_tx, back + 8));
  endtask

  // Every output symbol from the first measured one on arrived whole
  function automatic void check_complete(string what);
    int incomplete = 0;
    foreach (sb.done_index[d])
      if (sb.done_missing[d] != 0 || sb.done_overflow[d]) incomplete++;
    if (incomplete != 0) tb_error($sformatf("%s: %0d symbols incomplete", what, incomplete));
    if (sb.partial_symbols != 0)
      tb_error($sformatf("%s: %0d symbols cut short", what, sb.partial_symbols));
  endfunction

  // Branch zeroed for ten symbols under the requirements' command conditions
  task automatic test_dropout();
    bit ok;
    int branch;
    int first;
    int back;
    int measured;
    int skip = 2;
    int count = 0;
    real mer;
    real limit_db = 1.0;
    void'($value$plusargs("model_margin=%f", limit_db));
    void'($value$plusargs("mer_skip=%d", skip));
    void'($value$plusargs("mer_symbols=%d", count));
    if (tc.dropout_branch.size() == 0) begin
      tb_error("the case has no dropout");
      return;
    end
    branch = tc.dropout_branch[0];
    first = tc.dropout_first[0];
    back = first + tc.dropout_count[0];
    bring_up({NumBranches{1'b1}});
    wait_lock(40, ok);
    if (!ok) return;
    if (lock_adc > tc.start_adc[first])
      tb_error($sformatf("locked at ADC sample %0d, after the dropout starts at %.0f", lock_adc,
                         tc.start_adc[first]));

    // Run until the readmission limit has been output
    read_history();
    run_to_symbol(back + 8 + 2 < tc.n_symbols ? back + 8 + 2 : tc.n_symbols - 1, ok);
    mer = sb.measure(skip, count, 1, measured);
    $display("dropout: combined MER %.2f dB over %0d locked symbols", mer, measured);
    if (count > 0 && measured < count)
      tb_error($sformatf("only %0d of %0d symbols measured", measured, count));
    check_branch_events(branch, first, back);
    check_complete("dropout");
    check_impulse_truth("dropout");
    expect_events('{EventLock, EventExcluded, EventRecovering, EventReadmitted}, "dropout");
    if (count_events(EventLoss) != 0) tb_error("LOSS during the dropout");

    // Combined MER against the fixed-point model of the same case
    if (!tc.have_fixed) begin
      tb_error("no fixed-point model MER in the case folder");
      return;
    end
    $display("dropout: design %.2f dB, fixed-point model %.2f dB, difference %.2f dB (limit %.2f)",
             mer, tc.model_fixed_mer, tc.model_fixed_mer - mer, limit_db);
    if (tc.model_fixed_mer - mer > limit_db)
      tb_error($sformatf("combined MER %.2f dB is %.2f dB below the fixed-point model", mer,
                         tc.model_fixed_mer - mer));
  endtask

  // A branch that dies in mid-symbol and stays dead
  task automatic test_branch_dies();
    bit ok;
    int branch = -1;
    int died = -1;
    int measured;
    int d;
    real mer;
    if (tc.die_branch.size() != 0) begin
      branch = tc.die_branch[0];
      died = $rtoi($floor(tc.die_at[0]));
    end
    if (died < 0 || branch < 0) begin
      tb_error("the case has no branch that dies");
      return;
    end
    $display("branch_dies: branch %0d dies at symbol %.2f, inside transmitted symbol %0d", branch,
             tc.die_at[0], died);
    bring_up((1 << tc.branches) - 1);
    wait_lock(40, ok);
    if (!ok) return;
    read_history();
    run_to_symbol(died + 4, ok);
    mer = sb.measure(1, 0, 1, measured);
    $display("branch_dies: combined MER %.2f dB over %0d symbols", mer, measured);
    check_branch_events(branch, died, -1);
    check_complete("branch_dies");

    // The symbol it died in
    d = -1;
    foreach (sb.done_index[i]) if (sb.to_tx(sb.done_index[i]) == died) d = i;
    if (d < 0) tb_error($sformatf("transmitted symbol %0d never left", died));
    else begin
      $display("branch_dies: symbol %0d (tx %0d) left with %0d cells, %0d missing, %0d erased",
               sb.done_index[d], died, sb.done_count[d], sb.done_missing[d], sb.done_erased[d]);
      if (sb.done_count[d] != tc.data_count(tc.mode == "8k", sb.done_index[d] % 4))
        tb_error($sformatf("symbol %0d of the death left %0d cells", sb.done_index[d],
                           sb.done_count[d]));
    end
    if (count_events(EventLoss) != 0) tb_error("LOSS after one branch died");
  endtask

  // An echo stronger than the first path at the guard edge. Acquisition can place the
  // symbol start on the echo, and the window loop must then pull the window back to the
  // first path, at most G/8 samples a symbol, without dropping or repeating a symbol.
  task automatic test_echo_guard_edge();
    bit ok;
    int measured;
    int recovered = 0;
    int recover_limit;
    real settle_db = 1.5;
    real min_mer = -100.0;
    real mer;
    real final_mer;
    real tail[$];
    real delay = tc.path_delay;
    void'($value$plusargs("settle_db=%f", settle_db));
    void'($value$plusargs("min_mer=%f", min_mer));
    recover_limit = $rtoi($ceil(8.0 * delay / tc.guard_len())) + 8;
    void'($value$plusargs("recover_limit=%d", recover_limit));
    $display("echo_guard_edge: echo %.1f dB above the first path near %.0f samples, guard %0d",
             tc.path_gain_db, delay, tc.guard_len());
    bring_up(1);
    wait_lock(40, ok);
    if (!ok) return;
    read_history();
    run_to_symbol(tc.n_symbols - 10, ok);
    mer = sb.measure(0, 0, 1, measured);
    $display("echo_guard_edge: MER %.2f dB over %0d symbols", mer, measured);
    check_complete("echo_guard_edge");
    if (count_events(EventLoss) != 0) tb_error("LOSS while the window moved");
    if (measured < recover_limit + 4) begin
      tb_error($sformatf("only %0d symbols measured", measured));
      return;
    end

    // Final MER from the last four symbols, and the first symbol from which every later
    // one stays within settle_db of it
    for (int i = measured - 4; i < measured; i++) tail.push_back(sb.mer_value[i]);
    tail.sort();
    final_mer = (tail[1] + tail[2]) / 2.0;
    recovered = measured;
    for (int i = measured - 1; i >= 0 && sb.mer_value[i] >= final_mer - settle_db; i--)
      recovered = i;
    $display("echo_guard_edge: first symbol sent %.2f dB, settled %.2f dB from the %0d-th symbol sent (limit %0d)",
             sb.mer_value[0], final_mer, recovered, recover_limit);
    if (recovered > recover_limit)
      tb_error($sformatf("MER settled only from the %0d-th symbol sent, limit %0d", recovered,
                         recover_limit));
    if (final_mer < min_mer)
      tb_error($sformatf("settled MER %.2f dB, below %.2f dB", final_mer, min_mer));
  endtask

  // Whether blanked samples reach transmitted symbol t's FFT window: 2 a burst lies well
  // inside it, 0 none can reach it, 1 either. The window is taken BACKOFF samples ahead of
  // the useful part, with 60 ADC samples of placement tolerance, and a burst's blanked span
  // grows by 80 ADC samples on each side (blank window, Farrow and half-band spans).
  function automatic int impulse_class(int t);
    real ratio = tc.fs_adc / tc.fs_el / (1.0 + tc.sfo_ppm * 1.0e-6);
    int n = tc.tx_8k[t] ? 8192 : 2048;
    real window_start = tc.start_adc[t] + (n / tc.guard_den - 16) * ratio;
    real window_end = window_start + n * ratio;
    real width;
    real burst_start;
    int result = 0;
    for (int i = 0; i < tc.burst_adc.size(); i++) begin
      burst_start = tc.impulse_start(i);
      width = tc.impulse_width(i);
      if (burst_start + width > window_start + 60 && burst_start < window_end - 60) return 2;
      if (burst_start + width + 80 > window_start - 60 && burst_start - 80 < window_end + 60)
        result = 1;
    end
    return result;
  endfunction

  function automatic real impulse_width_adc();
    return tc.burst_width.size() ? tc.impulse_width(0) : 0.0;
  endfunction

  // IMPULSE flags of one output symbol against the bursts that reach its window
  function automatic int check_impulse_flags(int d, int t);
    int cls = impulse_class(t);
    int flagged = sb.done_impulse[d];
    int cells = sb.done_count[d] - sb.done_erased[d];
    if (flagged != 0 && flagged != cells)
      tb_error($sformatf("symbol %0d (tx %0d): IMPULSE on %0d of %0d cells", sb.done_index[d], t,
                         flagged, cells));
    if (cls == 2 && flagged == 0)
      tb_error($sformatf("symbol %0d (tx %0d): a burst lies in its window but no IMPULSE flag",
                         sb.done_index[d], t));
    if (cls == 0 && flagged != 0)
      tb_error($sformatf("symbol %0d (tx %0d): IMPULSE with no burst near its window",
                         sb.done_index[d], t));
    return cls;
  endfunction

  // Whether the generator placed a burst in transmitted symbol t, by the symbol it names for
  // the burst, the next one when the burst straddles, or a blanked span that reaches t's window
  function automatic bit impulse_placed(int t);
    foreach (tc.burst_symbol[i])
      if (t == tc.burst_symbol[i] || (tc.burst_straddle[i] && t == tc.burst_symbol[i] + 1))
        return 1;
    return impulse_class(t) != 0;
  endfunction

  // IMPULSE only on output symbols whose transmitted symbol the generator hit. Call it after
  // measure(), which aligns the output index to the transmitted symbols.
  function automatic void check_impulse_truth(string what);
    int t;
    int flagged = 0;
    int wrong = 0;
    if (sb.segment_shift.size() == 0) begin
      tb_error($sformatf("%s: no aligned output symbol to check the IMPULSE flags on", what));
      return;
    end
    foreach (sb.done_index[d]) begin
      if (sb.done_impulse[d] == 0) continue;
      flagged++;
      t = sb.to_tx(sb.done_index[d]);
      if (t >= 0 && t < tc.n_symbols && impulse_placed(t)) continue;
      wrong++;
      tb_error($sformatf("%s: symbol %0d (tx %0d) has IMPULSE on %0d of %0d cells, but the generator placed no burst there",
                         what, sb.done_index[d], t, sb.done_impulse[d], sb.done_count[d]));
    end
    $display("%s: IMPULSE on %0d of %0d symbols, %0d of them without a burst (%0d bursts in the case)",
             what, flagged, sb.done_index.size(), wrong, tc.burst_adc.size());
  endfunction

  // Ignition-like impulse train while locked in 8K
  task automatic test_impulse();
    bit ok;
    int measured;
    int cls;
    int hit = 0;
    int clean = 0;
    int changes = 0;
    int code_sample[$];
    int code_value[$];
    int last_code;
    real mer;
    real hit_error = 0.0;
    real clean_error = 0.0;
    real hit_mer;
    real clean_mer;
    real fraction;
    real allowed;
    real burst_start;
    longint lock_sample;
    logic [31:0] status;
    logic [31:0] clips;
    if (tc.burst_adc.size() == 0) begin
      tb_error("the case has no impulse train");
      return;
    end
    $display("impulse: %0d bursts of %.1f us every %.0f us from ADC sample %0d",
             tc.burst_adc.size(), tc.impulse_width_us, tc.impulse_period_us, tc.impulse_first);
    bring_up(1);

    // Record every change of the tuner gain code
    fork
      begin
        last_code = int'(tuner_gain[7:0]);
        forever begin
          @(posedge adc_clk);
          if (int'(tuner_gain[7:0]) != last_code) begin
            last_code = int'(tuner_gain[7:0]);
            code_sample.push_back(int'(adc_model.sample_count));
            code_value.push_back(last_code);
          end
        end
      end
    join_none
    wait_lock(45, ok);
    if (!ok) return;
    lock_sample = adc_model.sample_count;
    read_history();

    // Trace the impulse counter across each later burst
    for (int b = 0; b < tc.burst_adc.size(); b++) begin
      burst_start = tc.impulse_start(b);
      if (burst_start < adc_model.sample_count || burst_start + 4000 > tc.n_adc) continue;
      wait_adc(burst_start + 2000);
      host.read(RegBranchBase + 12, clips);
      host.read(RegIrqStatus, status);
      $display("impulse: burst %0d at ADC sample %.0f: clips %0d, impulses %0d, IRQ_STATUS %03h",
               b, burst_start, clips[15:0], clips[31:16], status[8:0]);
    end
    run_to_symbol(tc.n_symbols - 10, ok);
    service_irq(status);
    read_history();
    if (!irq_seen[IrqImpulse]) tb_error("no IMPULSE interrupt: the train was not learned");
    host.read(RegBranchBase + 12, clips);
    $display("impulse: BRANCH0_CLIPS clips %0d, impulses %0d", clips[15:0], clips[31:16]);
    if (clips[31:16] == 0) tb_error("the impulse count is 0");
    if (count_events(EventLoss) != 0) tb_error("LOSS during the impulse train");

    // Flags, erasures and MER per symbol
    mer = sb.measure(1, 0, 1, measured);
    foreach (sb.mer_done[i]) begin
      cls = check_impulse_flags(sb.mer_done[i], sb.mer_tx[i]);
      if (sb.done_erased[sb.mer_done[i]] != 0)
        tb_error($sformatf("symbol %0d: %0d cells erased", sb.done_index[sb.mer_done[i]],
                           sb.done_erased[sb.mer_done[i]]));
      if (cls == 2) begin
        hit++;
        hit_error += 10.0 ** (-sb.mer_value[i] / 10.0);
      end else if (cls == 0) begin
        clean++;
        clean_error += 10.0 ** (-sb.mer_value[i] / 10.0);
      end
    end
    check_complete("impulse");
    if (hit == 0 || clean == 0) begin
      tb_error($sformatf("%0d symbols hit and %0d clean: nothing to compare", hit, clean));
      return;
    end
    hit_mer = -10.0 * $log10(hit_error / hit);
    clean_mer = -10.0 * $log10(clean_error / clean);
    fraction = ((impulse_width_adc() + 16.0) * tc.fs_el / tc.fs_adc + 39.0) / tc.n_fft;
    allowed = 10.0 * $log10(1.0 + fraction * 10.0 ** (clean_mer / 10.0)) + 0.5;
    $display("impulse: MER %.2f dB over %0d symbols: %0d hit at %.2f dB, %0d clean at %.2f dB",
             mer, measured, hit, hit_mer, clean, clean_mer);
    $display("impulse: loss %.2f dB, allowed %.2f dB for a blanked fraction of %.4f", clean_mer - hit_mer,
             allowed, fraction);
    if (clean_mer - hit_mer > allowed)
      tb_error($sformatf("symbols with bursts lose %.2f dB, allowed %.2f dB", clean_mer - hit_mer,
                         allowed));

    // The gain code moves at most one step at a time and never on a burst while locked
    foreach (code_sample[i]) begin
      if (code_sample[i] < lock_sample) continue;
      changes++;
      if (i > 0 && (code_value[i] - code_value[i-1] > 1 || code_value[i-1] - code_value[i] > 1))
        tb_error($sformatf("gain code steps from %0d to %0d at ADC sample %0d while locked",
                           code_value[i-1], code_value[i], code_sample[i]));
      for (int b = 0; b < tc.burst_adc.size(); b++) begin
        burst_start = tc.impulse_start(b);
        if (code_sample[i] >= burst_start && code_sample[i] < burst_start + 1000)
          tb_error($sformatf("gain code moves to %0d at ADC sample %0d, %.0f samples after burst %0d",
                             code_value[i], code_sample[i], code_sample[i] - burst_start, b));
      end
    end
    $display("impulse: %0d gain code changes while locked, code now %0d", changes, last_code);
  endtask

  // One burst across a symbol boundary
  task automatic test_impulse_straddle();
    bit ok;
    int measured;
    int boundary = -1;
    int found;
    real mer;
    real burst_start;
    if (tc.burst_adc.size() == 0) begin
      tb_error("the case has no impulse");
      return;
    end
    burst_start = tc.impulse_start(0);
    foreach (tc.start_adc[t])
      if (tc.start_adc[t] > burst_start && tc.start_adc[t] < burst_start + impulse_width_adc())
        boundary = t;
    if (boundary < 1) begin
      tb_error($sformatf("the burst at ADC sample %.0f crosses no symbol boundary", burst_start));
      return;
    end
    $display("impulse_straddle: burst at ADC samples %.0f to %.0f, boundary of symbols %0d and %0d at %.0f",
             burst_start, burst_start + impulse_width_adc(), boundary - 1, boundary,
             tc.start_adc[boundary]);
    bring_up(1);
    wait_lock(40, ok);
    if (!ok) return;
    if (lock_adc > burst_start) tb_error("locked after the burst");
    read_history();
    run_to_symbol(boundary + 3, ok);
    mer = sb.measure(1, 0, 1, measured);
    $display("impulse_straddle: MER %.2f dB over %0d symbols", mer, measured);
    check_complete("impulse_straddle");
    foreach (sb.mer_done[i]) void'(check_impulse_flags(sb.mer_done[i], sb.mer_tx[i]));

    // Both symbols of the boundary left whole
    for (int t = boundary - 1; t <= boundary; t++) begin
      found = -1;
      foreach (sb.done_index[d]) if (sb.to_tx(sb.done_index[d]) == t) found = d;
      if (found < 0) tb_error($sformatf("transmitted symbol %0d never left", t));
      else begin
        $display("impulse_straddle: tx %0d left as symbol %0d with %0d cells, %0d with IMPULSE, %0d erased (class %0d)",
                 t, sb.done_index[found], sb.done_count[found], sb.done_impulse[found],
                 sb.done_erased[found], impulse_class(t));
        if (sb.done_count[found] != tc.data_count(tc.tx_8k[t], sb.done_index[found] % 4))
          tb_error($sformatf("symbol %0d of the boundary left %0d cells", sb.done_index[found],
                             sb.done_count[found]));
        if (sb.done_impulse[found] == 0)
          tb_error($sformatf("symbol %0d of the boundary has no IMPULSE flag",
                             sb.done_index[found]));
      end
    end
    if (count_events(EventLoss) != 0) tb_error("LOSS after the burst");
  endtask
