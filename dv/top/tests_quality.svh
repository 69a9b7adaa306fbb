  // Receiver quality at lock, on echoes and through fades

  // Mean CSI of a completed output symbol, erased cells included
  function automatic real symbol_mean_csi(int d);
    real sum = 0.0;
    if (sb.done_count[d] == 0) return 0.0;
    for (int n = sb.done_first[d]; n < sb.done_first[d] + sb.done_count[d]; n++)
      sum += sb.cell_csi[n];
    return sum / sb.done_count[d];
  endfunction

  function automatic real ratio_db(real value, real reference);
    if (value <= 0.0 || reference <= 0.0) return -99.0;
    return 10.0 * $log10(value / reference);
  endfunction

  // BRANCHn_MER of each branch after each output symbol, by 4 d + b, taken with +read_mer
  bit read_mer;
  int mer_reading[int];

  // Wait for more output symbols and, with +read_mer, read every branch's BRANCHn_MER as each
  // one leaves, which is after its combine pass has ended and long before the next one's
  task automatic wait_symbols_reading(int count, output bit ok);
    logic [31:0] value;
    int d;
    read_mer = $test$plusargs("read_mer");
    if (!read_mer) begin
      wait_symbols(count, ok);
      return;
    end
    for (int n = 0; n < count; n++) begin
      wait_symbols(1, ok);
      if (!ok) return;
      d = sb.done_index.size() - 1;
      for (int b = 0; b < tc.branches && b < NumBranches; b++) begin
        host.read(RegBranchBase + 16 * b, value);
        mer_reading[4 * d + b] = value[15:0];
      end
    end
  endtask

  // Print the BRANCHn_MER readings after output symbol d against each branch's truth for
  // transmitted symbol t
  function automatic void print_mer_readings(string what, int sent, int d, int t);
    string text = "";
    real truth;
    if (!mer_reading.exists(4 * d)) return;
    for (int b = 0; b < 4 && mer_reading.exists(4 * d + b); b++) begin
      truth = tc.figure($sformatf("branch_true_db_%0d_%0d", b, t));
      text = {text, $sformatf("%s %0d %.2f dB true %.2f dB", b ? "," : "", b,
                              ratio_db(mer_reading[4*d+b] / 16.0, 1.0), truth)};
    end
    $display("%s: symbol sent %0d first cell at cycle %0d, BRANCHn_MER%s", what, sent,
             sb.done_start_cycle[d], text);
  endfunction

  // Check measured symbols first to first + count - 1 (counted from 0 over every symbol sent)
  // against the channel the generator drew: MER within mer_bound below the ideal MRC receiver
  // (a negative bound skips it), mean CSI within csi_bound of 16 sum |H|^2 / sigma^2
  function automatic void check_sent_symbols(string what, int first, int count, real mer_bound,
                                             real csi_bound);
    int d;
    int t;
    real ideal;
    real csi;
    real truth;
    int checked = 0;
    for (int i = first; i < sb.mer_value.size() && (count <= 0 || i < first + count); i++) begin
      d = sb.mer_done[i];
      t = sb.mer_tx[i];
      ideal = tc.figure($sformatf("mrc_ideal_db_%0d", t));
      truth = tc.figure($sformatf("csi_true_%0d", t));
      csi = symbol_mean_csi(d);
      $display("%s: symbol sent %0d (index %0d, tx %0d): MER %6.2f dB, ideal MRC %6.2f dB, CSI %8.1f, true %8.1f (%.2f dB)%s%s",
               what, i + 1, sb.done_index[d], t, sb.mer_value[i], ideal, csi, truth,
               ratio_db(csi, truth), sb.done_erased[d] ? $sformatf(", %0d erased", sb.done_erased[d]) : "",
               sb.done_impulse[d] ? $sformatf(", %0d with IMPULSE", sb.done_impulse[d]) : "");
      print_mer_readings(what, i + 1, d, t);
      if (mer_bound >= 0.0 && sb.mer_value[i] < ideal - mer_bound)
        tb_error($sformatf("%s: symbol sent %0d (tx %0d) MER %.2f dB, more than %.1f dB below the ideal MRC %.2f dB",
                           what, i + 1, t, sb.mer_value[i], mer_bound, ideal));
      if (csi_bound >= 0.0 && (ratio_db(csi, truth) > csi_bound || ratio_db(csi, truth) < -csi_bound))
        tb_error($sformatf("%s: symbol sent %0d (tx %0d) mean CSI %.1f against %.1f true, %.2f dB (bound %.1f dB)",
                           what, i + 1, t, csi, truth, ratio_db(csi, truth), csi_bound));
      checked++;
    end
    $display("%s: %0d symbols checked", what, checked);
    if (checked == 0 || (count > 0 && checked < count))
      tb_error($sformatf("%s: %0d of %0d symbols to check", what, checked, count));
  endfunction

  // Every symbol sent from the first is combined with each branch's own noise estimate. With a
  // weak branch its MER also follows the ideal MRC receiver.
  task automatic test_csi_first();
    bit ok;
    int measured;
    int count = 6;
    real mer_bound = -1.0;
    real csi_bound = 1.0;
    void'($value$plusargs("check_symbols=%d", count));
    void'($value$plusargs("mer_bound=%f", mer_bound));
    void'($value$plusargs("csi_bound=%f", csi_bound));
    bring_up((1 << tc.branches) - 1);
    wait_lock(40, ok);
    if (!ok) return;
    wait_symbols_reading(count, ok);
    if (!ok) return;
    void'(sb.measure(0, count, 0, measured, 1));
    check_sent_symbols(test_name, 0, count, mer_bound, csi_bound);
    read_history();
    if (count_events(EventLoss) != 0) tb_error("LOSS during the run");
  endtask

  // Stop adc_clk in LOCKED, so that the sample break drains the receiver and it locks again.
  // Every symbol sent, drained ones included, is checked against the CSI of the channel.
  task automatic test_csi_adc_stop();
    bit ok;
    int measured;
    int sent_before = 3;
    int sent_after = 4;
    int stop_cycles = 5000;
    real csi_bound = 1.0;
    void'($value$plusargs("stop_cycles=%d", stop_cycles));
    bring_up((1 << tc.branches) - 1);
    wait_lock(40, ok);
    if (!ok) return;
    wait_symbols(sent_before, ok);
    if (!ok) return;

    // Hold adc_clk low
    $display("csi_adc_stop: adc_clk stopped at cycle %0d for %0d clk cycles", cycle, stop_cycles);
    adc_clk_hold = 1;
    wait_cycles(stop_cycles);
    adc_clk_hold = 0;
    $display("csi_adc_stop: adc_clk runs again at cycle %0d", cycle);

    // Drain, acquire again and send a few symbols
    sb.allow_gap = 1;
    wait_lock(40, ok);
    if (!ok) return;
    wait_symbols(sent_after, ok);
    if (!ok) return;
    read_history();
    expect_events('{EventLoss, EventSampleBreak, EventDrainDone, EventLock}, "csi_adc_stop");
    void'(sb.measure(0, 0, 0, measured, 1));
    check_sent_symbols("csi_adc_stop", 0, 0, -1.0, csi_bound);
  endtask

  // The window sits BACKOFF samples ahead of the first path from the first symbol sent, so
  // with every path within G - BACKOFF samples of the first no symbol sent takes interference
  // from its neighbour
  task automatic test_window_backoff();
    bit ok;
    int measured;
    int count = 10;
    real mer_bound = 2.0;
    void'($value$plusargs("check_symbols=%d", count));
    void'($value$plusargs("mer_bound=%f", mer_bound));
    bring_up((1 << tc.branches) - 1);
    wait_lock(40, ok);
    if (!ok) return;
    wait_symbols(count, ok);
    if (!ok) return;
    void'(sb.measure(0, count, 0, measured, 1));
    check_sent_symbols("window_backoff", 0, count, mer_bound, -1.0);
    read_history();
    if (count_events(EventLoss) != 0) tb_error("LOSS during the run");
  endtask

  // A static echo stronger than the first path, inside the guard. The settled MER, from the
  // last four of settle + count - 1 symbols sent, must be that of the first path, and every
  // symbol from the ceil(8 d / G) + 8-th sent must stay within settle_db of it. A larger
  // +check_symbols also catches a window that returns to the echo after reaching the first path.
  // +mer_bound sets how far the settled MER may lie below the ideal MRC receiver.
  task automatic test_echo_first_path();
    bit ok;
    int measured;
    int settle;
    int count = 7;
    real settle_db = 1.5;
    real ideal_db = 2.0;
    real ideal = 0.0;
    real settled;
    real tail[$];
    void'($value$plusargs("check_symbols=%d", count));
    void'($value$plusargs("mer_bound=%f", ideal_db));
    if (count < 4) begin
      tb_error($sformatf("echo_first_path: +check_symbols=%0d, at least 4 are needed for the settled MER", count));
      return;
    end
    settle = $rtoi($ceil(8.0 * tc.path_delay / tc.guard_len())) + 8;
    $display("echo_first_path: echo %.1f dB above the first path at %.0f samples, guard %0d, check the %0d-th to %0d-th symbols sent",
             tc.path_gain_db, tc.path_delay, tc.guard_len(), settle, settle + count - 1);
    bring_up((1 << tc.branches) - 1);
    wait_lock(40, ok);
    if (!ok) return;
    wait_symbols_reading(settle + count - 1, ok);
    if (!ok) return;
    void'(sb.measure(0, settle + count - 1, 0, measured, 1));
    check_sent_symbols("echo_first_path (settling)", 0, settle - 1, -1.0, -1.0);
    check_sent_symbols("echo_first_path", settle - 1, count, -1.0, -1.0);
    if (measured < settle + count - 1) return;

    // Settled MER from the middle two of the last four symbols
    for (int i = measured - 4; i < measured; i++) begin
      tail.push_back(sb.mer_value[i]);
      ideal += tc.figure($sformatf("mrc_ideal_db_%0d", sb.mer_tx[i])) / 4.0;
    end
    tail.sort();
    settled = (tail[1] + tail[2]) / 2.0;
    $display("echo_first_path: settled %.2f dB, ideal MRC %.2f dB (bound %.1f dB below), symbols from the %0d-th within %.1f dB of it",
             settled, ideal, ideal_db, settle, settle_db);
    if (settled < ideal - ideal_db)
      tb_error($sformatf("echo_first_path: settled MER %.2f dB, more than %.1f dB below the ideal MRC %.2f dB",
                         settled, ideal_db, ideal));
    for (int i = settle - 1; i < measured; i++)
      if (sb.mer_value[i] < settled - settle_db)
        tb_error($sformatf("echo_first_path: symbol sent %0d (tx %0d) MER %.2f dB, more than %.1f dB below the settled %.2f dB",
                           i + 1, sb.mer_tx[i], sb.mer_value[i], settle_db, settled));
    read_history();
    if (count_events(EventLoss) != 0) tb_error("LOSS during the run");
  endtask

  // Fading branches: no symbol sent may lose more than excess_db against the ideal MRC beyond
  // the run's median loss, as it does when the window follows one branch's faded first path
  task automatic test_window_fading();
    bit ok;
    int measured;
    int count = 16;
    real excess_db = 3.0;
    real loss[$];
    real sorted[$];
    real median;
    real ideal;
    void'($value$plusargs("check_symbols=%d", count));

    // Force linear interpolation from the start when asked
    if ($test$plusargs("force_linear")) begin
      $display("window_fading: linear interpolation forced");
      host.write(RegForce, ForceInterpEn);
    end
    bring_up((1 << tc.branches) - 1);
    wait_lock(40, ok);
    if (!ok) return;
    wait_symbols(count, ok);
    if (!ok) return;
    void'(sb.measure(0, count, 0, measured, 1));
    check_sent_symbols("window_fading", 0, count, -1.0, -1.0);
    foreach (sb.mer_value[i]) begin
      ideal = tc.figure($sformatf("mrc_ideal_db_%0d", sb.mer_tx[i]));
      loss.push_back(ideal - sb.mer_value[i]);
    end
    if (loss.size() < count) begin
      tb_error($sformatf("window_fading: only %0d symbols measured", loss.size()));
      return;
    end
    sorted = loss;
    sorted.sort();
    median = (sorted[(sorted.size() - 1) / 2] + sorted[sorted.size() / 2]) / 2.0;
    $display("window_fading: median loss against the ideal MRC %.2f dB, largest %.2f dB (bound median + %.1f)",
             median, sorted[$], excess_db);
    foreach (loss[i])
      if (loss[i] > median + excess_db)
        tb_error($sformatf("window_fading: symbol sent %0d (tx %0d) loses %.2f dB against the ideal MRC, median %.2f dB",
                           i + 1, sb.mer_tx[i], loss[i], median));
    read_history();
    if (count_events(EventLoss) != 0) tb_error("LOSS during the run");
  endtask

  // A branch whose input fades by no more than fade_db (signal and noise alike, so its pilots
  // stay coherent) is never excluded, and no symbol goes out erased
  task automatic test_energy_fade();
    bit ok;
    int measured;
    int t;
    int d;
    int last_tx;
    int attenuated[$];
    real fade_db = 10.0;
    real depth;
    bring_up((1 << tc.branches) - 1);
    wait_lock(40, ok);
    if (!ok) return;
    read_history();
    last_tx = tc.n_symbols - 10;
    void'($value$plusargs("last_tx=%d", last_tx));

    // Run on through any loss and relock, reading the history once a symbol
    sb.allow_gap = 1;
    while (adc_model.sample_count < tc.start_adc[last_tx] + 9 * tc.symbol_adc() &&
           !adc_model.exhausted) begin
      wait_cycles(tc.symbol_clk());
      read_history();
    end
    void'(sb.measure(0, 0, 0, measured, 1));
    if (measured == 0) begin
      tb_error("energy_fade: no symbol sent");
      return;
    end
    $display("energy_fade: LOCK at signal symbol %.1f, %0d symbols sent", adc_to_symbol(lock_adc),
             measured);

    // Depth of every branch per symbol from the channel, lowered by any attenuation
    foreach (sb.mer_value[i]) begin
      d = sb.mer_done[i];
      t = sb.mer_tx[i];
      $display("energy_fade: symbol sent %0d (tx %0d): MER %6.2f dB, %0d of %0d cells erased",
               i + 1, t, sb.mer_value[i], sb.done_erased[d], sb.done_count[d]);
      if (sb.done_erased[d] != 0 && branch_depth_db(-1, t) >= -fade_db - 0.001)
        tb_error($sformatf("energy_fade: symbol sent %0d (tx %0d) has %0d erased cells, no branch below -%.0f dB",
                           i + 1, t, sb.done_erased[d], fade_db));
    end
    foreach (history_event[i]) begin
      if (history_event[i] != EventExcluded && history_event[i] != EventLoss) continue;
      t = sb.to_tx(history_symbol[i]);
      depth = branch_depth_db(history_event[i] == EventExcluded ? history_branch[i] : -1, t);
      $display("energy_fade: %s at index %0d (tx %0d), depth %.1f dB", event_name(history_event[i]),
               history_symbol[i], t, depth);
      if (depth >= -fade_db - 0.001)
        tb_error($sformatf("energy_fade: %s at tx %0d while the %s faded only %.1f dB",
                           event_name(history_event[i]), t,
                           history_event[i] == EventExcluded ? "branch" : "deepest branch", depth));
    end
  endtask

  // Channel power of branch b at transmitted symbol t in dB, less any attenuation of the case.
  // Branch -1 gives the least faded branch.
  function automatic real branch_depth_db(int b, int t);
    real best = -99.0;
    real depth;
    int first;
    int count;
    int branch;
    real loss;
    for (int n = 0; n < tc.branches; n++) begin
      if (b >= 0 && n != b) continue;
      depth = tc.has_figure($sformatf("channel_db_%0d_%0d", n, t)) ?
          tc.figure($sformatf("channel_db_%0d_%0d", n, t)) : 0.0;
      foreach (tc.events[i])
        if ($sscanf(tc.events[i], "event attenuate %d %d %d %f", branch, first, count, loss) == 4 &&
            branch == n && t >= first && t < first + count)
          depth -= loss;
      if (depth > best) best = depth;
    end
    return best;
  endfunction
