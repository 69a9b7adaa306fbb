// Table bank tests

  // Gain of the cells from position first to last of a completed symbol against the cells sent
  function automatic real cell_gain(int d, int first, int last);
    int tx = sb.to_tx(sb.done_index[d]);
    real ri;
    real rq;
    real dot = 0.0;
    real power = 0.0;
    for (int n = sb.done_first[d] + first; n < sb.done_first[d] + last; n++) begin
      ri = tc.tx_i[tc.tx_offset[tx] + sb.cell_carrier[n]] / 4096.0;
      rq = tc.tx_q[tc.tx_offset[tx] + sb.cell_carrier[n]] / 4096.0;
      dot += (sb.cell_i[n] * ri + sb.cell_q[n] * rq) / 4096.0;
      power += ri * ri + rq * rq;
    end
    return power > 0.0 ? dot / power : 0.0;
  endfunction

  // Which FIR sets equalized a completed symbol: 0 the first, 1 the second, -1 a mix or
  // neither. A set scaled by s scales every cell by 1/s, so quarters of the symbol are
  // compared with both gains.
  function automatic int symbol_set(int d, real gain_first, real gain_second, output real gains[4]);
    int votes[2] = '{0, 0};
    int size = sb.done_count[d];
    for (int q = 0; q < 4; q++) begin
      gains[q] = cell_gain(d, q * size / 4, (q + 1) * size / 4);
      if (gains[q] > gain_first - 0.08 && gains[q] < gain_first + 0.08) votes[0]++;
      else if (gains[q] > gain_second - 0.08 && gains[q] < gain_second + 0.08) votes[1]++;
    end
    if (votes[0] == 4) return 0;
    if (votes[1] == 4) return 1;
    return -1;
  endfunction

  // Write every FIR set scaled by numerator/4, into the shadow bank
  task automatic write_fir_sets(ref logic [31:0] taps[4][49], input int numerator);
    for (int s = 0; s < 4; s++)
      for (int t = 0; t < 49; t++)
        host.write(RegFir + 256 * s + 4 * t, 32'((int'($signed(taps[s][t])) * numerator) / 4));
  endtask

  // COMMIT while LOCKED and wait for the boundary. Returns the cycles of the write and of
  // the first read that found COMMIT_PENDING clear.
  task automatic commit_locked(output longint written, output longint taken);
    logic [31:0] status;
    longint limit;
    host.write(RegCtrl, CtrlCommit);
    written = cycle;
    host.read(RegStatus, status);
    if (status[2:0] != StateLocked) tb_error($sformatf("COMMIT in state %0d, not LOCKED", status[2:0]));
    if (!status[4]) tb_error("COMMIT_PENDING clear right after COMMIT in LOCKED");
    limit = cycle + 2 * tc.symbol_clk();
    while (status[4] && cycle < limit) host.read(RegStatus, status);
    taken = cycle;
    if (status[4]) tb_error("COMMIT_PENDING still set two symbol periods after COMMIT");
    $display("table_commit: COMMIT at cycle %0d, taken by cycle %0d (%.2f symbol periods)",
             written, taken, real'(taken - written) / tc.symbol_clk());
  endtask

  // The first completed symbol that used the second set, checking that every symbol used
  // exactly one set and that the sets change once. Returns -1 if none did.
  function automatic int find_switch(int first_done, real gain_first, real gain_second,
                                     string what);
    int set;
    int found = -1;
    real gains[4];
    for (int d = first_done; d < sb.done_index.size(); d++) begin
      set = symbol_set(d, gain_first, gain_second, gains);
      $display("%s: symbol %0d left cycles %0d to %0d, quarter gains %.3f %.3f %.3f %.3f, set %0d",
               what, sb.done_index[d], sb.done_start_cycle[d], sb.done_cycle[d], gains[0],
               gains[1], gains[2], gains[3], set);
      if (set < 0)
        tb_error($sformatf("%s: symbol %0d mixes the two FIR sets or neither (gains %.3f %.3f %.3f %.3f)",
                           what, sb.done_index[d], gains[0], gains[1], gains[2], gains[3]));
      else if (set == 1 && found < 0) found = d;
      else if (set == 0 && found >= 0)
        tb_error($sformatf("%s: symbol %0d is back on the first set after symbol %0d", what,
                           sb.done_index[d], sb.done_index[found]));
    end
    return found;
  endfunction

  // The switch came on a symbol that began to leave after the COMMIT and no later than the
  // first one that began a whole symbol period after the boundary
  function automatic void check_switch(int found, longint written, longint taken, string what);
    longint late = taken + tc.symbol_clk();
    if (found < 0) begin
      tb_error($sformatf("%s: no symbol used the committed FIR sets", what));
      return;
    end
    $display("%s: first symbol on the new sets %0d began to leave at cycle %0d, %.2f periods after the boundary",
             what, sb.done_index[found], sb.done_start_cycle[found],
             real'(sb.done_start_cycle[found] - taken) / tc.symbol_clk());
    if (sb.done_start_cycle[found] < written)
      tb_error($sformatf("%s: symbol %0d used the new sets before the COMMIT", what,
                         sb.done_index[found]));
    if (found > 0 && sb.done_start_cycle[found-1] > late)
      tb_error($sformatf("%s: symbol %0d began %.2f periods after the boundary on the old sets",
                         what, sb.done_index[found-1],
                         real'(sb.done_start_cycle[found-1] - taken) / tc.symbol_clk()));
  endfunction

  // New FIR sets committed while LOCKED, then the old ones again
  task automatic test_table_commit();
    bit ok;
    int first_done;
    int found;
    int measured;
    real mer;
    longint written;
    longint taken;
    logic [31:0] taps[4][49];
    logic [31:0] status;
    bring_up(1);
    wait_lock(40, ok);
    if (!ok) return;
    wait_symbols(3, ok);
    if (!ok) return;

    // Align the output with the cells sent
    mer = sb.measure(0, 0, 0, measured);

    // Built-in sets, read back from the shadow bank
    for (int s = 0; s < 4; s++)
      for (int t = 0; t < 49; t++) host.read(RegFir + 256 * s + 4 * t, taps[s][t]);

    // Three quarters of every tap: cells grow by 4/3 from the switch on. The check starts at
    // the last symbol that left before the COMMIT, which must be on the built-in sets.
    first_done = sb.done_index.size() - 1;
    write_fir_sets(taps, 3);
    commit_locked(written, taken);
    wait_symbols(6, ok);
    if (!ok) return;
    found = find_switch(first_done, 1.0, 4.0 / 3.0, "table_commit");
    check_switch(found, written, taken, "table_commit");

    // Back to the built-in values
    first_done = found >= 0 ? found : sb.done_index.size() - 1;
    write_fir_sets(taps, 4);
    commit_locked(written, taken);
    wait_symbols(6, ok);
    if (!ok) return;
    found = find_switch(first_done, 4.0 / 3.0, 1.0, "table_commit back");
    check_switch(found, written, taken, "table_commit back");

    // Nothing lost on the way
    check_complete("table_commit");
    service_irq(status);
    read_history();
    if (count_events(EventLoss) != 0) tb_error("LOSS after a COMMIT while LOCKED");
    if (count_events(EventExcluded) != 0) tb_error("branch excluded after a COMMIT while LOCKED");
    mer = sb.measure(sb.done_index.size() - 3, 0, 0, measured);
    $display("table_commit: MER %.2f dB over the last %0d symbols", mer, measured);
    if (mer < 15.0) tb_error($sformatf("MER %.2f dB after the built-in sets came back", mer));
  endtask

  // Reset every domain and replay the case from its first sample into a new dump
  task automatic restart_case(string dump);
    rst_n = 0;
    sb.core_reset();
    sb.close();
    sb = new(tc, dump);
    sink.sb = sb;
    history_event.delete();
    history_symbol.delete();
    history_branch.delete();
    history_cycle.delete();
    history_adc.delete();
    irq_seen = 0;
    adc_model.restart({tc.folder, "/adc.hex"});
    reset_all();
  endtask

  task automatic write_table_count(int cp_2k_count);
    host.write(RegTableCount, cp_2k_count | (tc.cp_8k.size() << 8) | (tc.tps_2k.size() << 16) |
               (tc.tps_8k.size() << 24));
  endtask

  // Bring up on the old continual-pilot list, put the case's own list in the shadow bank, and
  // poll DETECT until its integer offset first changes. With commit_at at or above zero,
  // COMMIT once the ADC model reaches that sample.
  task automatic search_run(int old_list[$], real commit_at, output real decided_adc,
                            output int decided, output real commit_adc);
    int own_list[$] = tc.cp_2k;
    int start_value;
    logic [31:0] value;
    longint limit = cycle + 30 * tc.symbol_clk();
    tc.cp_2k = old_list;
    bring_up((1 << tc.branches) - 1);
    tc.cp_2k = own_list;

    // Own list into the shadow bank
    foreach (tc.cp_2k[i]) host.write(RegCp2k + 4 * i, tc.cp_2k[i]);
    write_table_count(tc.cp_2k.size());
    host.read(RegDetect, value);
    start_value = int'($signed(value[10:0]));
    $display("commit_search: own list in the shadow bank at ADC sample %0d, DETECT %0d",
             adc_model.sample_count, start_value);

    decided_adc = -1.0;
    commit_adc = -1.0;
    decided = start_value;
    while (cycle < limit) begin
      if (commit_at >= 0.0 && commit_adc < 0.0 && adc_model.sample_count >= commit_at) begin
        host.read(RegStatus, value);
        host.write(RegCtrl, CtrlCommit);
        commit_adc = adc_model.sample_count;
        $display("commit_search: COMMIT at ADC sample %0d, cycle %0d, state %0d", adc_model.sample_count,
                 cycle, value[2:0]);
        if (value[2:0] != StateAcquire)
          tb_error($sformatf("COMMIT in state %0d, not ACQUIRE", value[2:0]));
      end
      host.read(RegDetect, value);
      if (int'($signed(value[10:0])) != start_value) begin
        decided = int'($signed(value[10:0]));
        decided_adc = adc_model.sample_count;
        $display("commit_search: DETECT %0d at ADC sample %0d, cycle %0d", decided, decided_adc,
                 cycle);
        break;
      end
    end

    // Log every later change for four symbol periods, such as a search run again
    limit = cycle + 4 * tc.symbol_clk();
    start_value = decided;
    while (decided_adc >= 0.0 && cycle < limit) begin
      host.read(RegDetect, value);
      if (int'($signed(value[10:0])) != start_value) begin
        start_value = int'($signed(value[10:0]));
        $display("commit_search: DETECT changes to %0d at ADC sample %0d, cycle %0d", start_value,
                 adc_model.sample_count, cycle);
      end
    end
  endtask

  // New continual-pilot list committed while the integer search runs
  task automatic test_commit_search();
    bit ok;
    int shift = 7;
    int expected_offset;
    int decided;
    int measured;
    int old_list[$];
    real decided_adc;
    real commit_adc;
    real calibrated;
    real mer;
    real bound;
    real lead[3] = '{90.0, 160.0, 20.0};
    string names[3] = '{"mid-search", "search start", "search end"};
    logic [31:0] detect;
    logic [31:0] status;
    expected_offset = $rtoi(tc.cfo_hz / tc.carrier_spacing() + (tc.cfo_hz >= 0 ? 0.5 : -0.5));
    foreach (tc.cp_2k[i]) if (tc.cp_2k[i] + shift < tc.k_active) old_list.push_back(tc.cp_2k[i] + shift);
    $display("commit_search: integer offset %0d, old list the own one moved up by %0d carriers (%0d of %0d entries)",
             expected_offset, shift, old_list.size(), tc.cp_2k.size());

    // Calibration on the old list alone, which finds the offset less the shift
    $display("commit_search: calibration run on the old list");
    search_run(old_list, -1.0, decided_adc, decided, commit_adc);
    if (decided_adc < 0.0) begin
      tb_error("no integer decision on the old list");
      return;
    end
    if (decided != expected_offset - shift)
      tb_error($sformatf("the old list gives DETECT %0d, expected %0d", decided,
                         expected_offset - shift));
    calibrated = decided_adc;

    // A pass that meets the copy starts again after it, so the decision may come later by
    // the longest copy (800 cycles), one pass of 65 shifts over the list and 64 cycles of
    // polling
    bound = (800.0 + 65.0 * tc.cp_2k.size() + 30.0 + 64.0) * tc.fs_adc / ClkHz;
    $display("commit_search: decision at ADC sample %.0f, a COMMIT may delay it by %.0f samples",
             calibrated, bound);

    // The search of 2,931 cycles spans about 166 ADC samples before the decision
    for (int run = 0; run < 3; run++) begin
      $display("commit_search: %s run, COMMIT %.0f ADC samples before the calibrated decision",
               names[run], lead[run]);
      restart_case($sformatf("out_cells_%0d.txt", run + 1));
      search_run(old_list, calibrated - lead[run], decided_adc, decided, commit_adc);
      if (commit_adc < 0.0) begin
        tb_error($sformatf("%s: no COMMIT before the search decided", names[run]));
        continue;
      end
      if (decided_adc < 0.0) tb_error($sformatf("%s: no integer decision", names[run]));
      else if (decided != expected_offset)
        tb_error($sformatf("%s: DETECT %0d after the COMMIT, expected %0d from the new list",
                           names[run], decided, expected_offset));
      else if (decided_adc > calibrated + bound)
        tb_error($sformatf("%s: decision %.0f ADC samples after the calibrated one, limit %.0f",
                           names[run], decided_adc - calibrated, bound));

      // Lock on the new list and send every cell
      wait_lock(40, ok);
      if (!ok) continue;
      host.read(RegDetect, detect);
      $display("commit_search: %s DETECT %0d at lock", names[run], $signed(detect[10:0]));
      if (int'($signed(detect[10:0])) != expected_offset)
        tb_error($sformatf("%s: locked with DETECT %0d, expected %0d", names[run],
                           $signed(detect[10:0]), expected_offset));
      wait_symbols(6, ok);
      if (!ok) continue;
      mer = sb.measure(1, 0, 1, measured);
      $display("commit_search: %s MER %.2f dB over %0d symbols", names[run], mer, measured);
      if (mer < 10.0) tb_error($sformatf("%s: MER %.2f dB after lock", names[run], mer));
      check_complete(names[run]);
      service_irq(status);
      read_history();
      if (count_events(EventLoss) != 0) tb_error($sformatf("%s: LOSS", names[run]));
    end
  endtask

  // Pop every TPS entry into the test's own list
  int tps_entries[$];
  task automatic collect_tps();
    logic [31:0] entry;
    for (int n = 0; n < 70; n++) begin
      host.read(RegTps, entry);
      if (!entry[31]) break;
      tps_entries.push_back(int'(entry[30:0]));
    end
  endtask

  // Write a 2K CP or TPS list and its count into the shadow bank
  task automatic write_2k_lists(int cp[$], int tps[$]);
    foreach (cp[i]) host.write(RegCp2k + 4 * i, cp[i]);
    foreach (tps[i]) host.write(RegTps2k + 4 * i, tps[i]);
    host.write(RegTableCount, cp.size() | (tc.cp_8k.size() << 8) | (tps.size() << 16) |
               (tc.tps_8k.size() << 24));
  endtask

  // Every TPS entry from the first symbol sent on carries the bit sent, and every symbol
  // sent but the last two has one
  function automatic void check_tps_entries(int first_index, int last_index, string what);
    int index;
    int tx;
    int compared = 0;
    int wrong = 0;
    int seen[int];
    foreach (tps_entries[i]) begin
      index = tps_entries[i] & 16'hFFFF;
      if (((index - first_index) & 16'hFFFF) >= 16'h8000) continue;
      if (seen.exists(index)) tb_error($sformatf("%s: two TPS entries for symbol %0d", what, index));
      seen[index] = 1;
      tx = sb.to_tx(index);
      if (tx <= 0 || tx >= tc.n_symbols || (tx + tc.first_symbol) % 68 == 0) continue;
      compared++;
      if (((tps_entries[i] >> 16) & 1) != tc.tps_bit[tx]) begin
        wrong++;
        tb_error($sformatf("%s: TPS entry of symbol %0d (tx %0d) reads %0d, sent %0d, magnitude %0d",
                           what, index, tx, (tps_entries[i] >> 16) & 1, tc.tps_bit[tx],
                           (tps_entries[i] >> 17) & 16'h3FFF));
      end
    end
    for (int s = first_index; s <= last_index - 2; s++)
      if (!seen.exists(s & 16'hFFFF)) tb_error($sformatf("%s: no TPS entry for symbol %0d", what, s));
    $display("%s: %0d TPS entries compared, %0d wrong", what, compared, wrong);
  endfunction

  // The TPS list (table_switch_tps) or the CP list (table_switch_cp) switched between the
  // case's own list and every other entry of it, with a COMMIT at each eighth of the symbol
  // period while LOCKED
  task automatic test_table_switch();
    bit ok;
    bit on_half;
    bit change_cp = (test_name == "table_switch_cp" || test_name == "table_switch_cp_1b");
    int measured;
    int first_sent;
    int half[$];
    int cp[$];
    int tps[$];
    longint sos_cycle;
    longint written;
    longint limit;
    real mer;
    logic [31:0] status;
    int events_seen = 0;
    string what = test_name;
    if (change_cp) foreach (tc.cp_2k[i]) begin
      if (i % 2 == 0) half.push_back(tc.cp_2k[i]);
    end
    else foreach (tc.tps_2k[i]) if (i % 2 == 0) half.push_back(tc.tps_2k[i]);
    if (change_cp) tc.set_alt_lists(half, tc.tps_2k);
    else tc.set_alt_lists(tc.cp_2k, half);
    bring_up((1 << tc.branches) - 1);
    wait_lock(40, ok);
    if (!ok) return;
    collect_tps();
    tps_entries.delete();
    wait_symbols(2, ok);
    if (!ok) return;
    first_sent = sb.done_index[0];

    for (int phase = 0; phase < 8; phase++) begin
      on_half = (phase % 2 == 0);
      cp = change_cp && on_half ? half : tc.cp_2k;
      tps = !change_cp && on_half ? half : tc.tps_2k;
      write_2k_lists(cp, tps);

      // Wait for the next symbol to start leaving, then phase eighths of a period
      sos_cycle = sb.start_cycle;
      while (sb.start_cycle == sos_cycle) @(posedge clk);
      sos_cycle = sb.start_cycle;
      wait_cycles(phase * tc.symbol_clk() / 8 + 16);
      host.read(RegStatus, status);
      if (status[2:0] != StateLocked) begin
        tb_error($sformatf("%s: STATE %0d before COMMIT %0d, not LOCKED", what, status[2:0],
                           phase));
        break;
      end
      host.write(RegCtrl, CtrlCommit);
      written = cycle;
      limit = cycle + 2 * tc.symbol_clk();
      do host.read(RegStatus, status); while (status[4] && cycle < limit);
      if (status[4]) tb_error($sformatf("%s: COMMIT %0d still pending after two periods", what, phase));
      $display("%s: COMMIT %0d (%s list %0d entries) %0d cycles after a symbol start (%0d/8), taken by cycle %0d",
               what, phase, change_cp ? "CP" : "TPS", change_cp ? cp.size() : tps.size(),
               written - sos_cycle, phase, cycle);

      // Report exclusions and losses as they come
      wait_symbols(1, ok);
      if (!ok) break;
      collect_tps();
      read_history();
      if (count_events(EventExcluded) + count_events(EventLoss) != events_seen) begin
        events_seen = count_events(EventExcluded) + count_events(EventLoss);
        tb_error($sformatf("%s: %0d EXCLUDED and %0d LOSS events by COMMIT %0d", what,
                           count_events(EventExcluded), count_events(EventLoss), phase));
      end
    end

    // Let a late exclusion or loss show, and the last TPS entries arrive
    wait_symbols(6, ok);
    collect_tps();
    service_irq(status);
    read_history();
    if (count_events(EventExcluded) != 0)
      tb_error($sformatf("%s: %0d EXCLUDED events", what, count_events(EventExcluded)));
    if (count_events(EventLoss) != 0) tb_error($sformatf("%s: LOSS", what));
    foreach (sb.done_index[d])
      if (sb.done_erased[d] != 0)
        tb_error($sformatf("%s: symbol %0d has %0d erased cells", what, sb.done_index[d],
                           sb.done_erased[d]));
    check_complete(what);
    mer = sb.measure(0, 0, 0, measured);
    $display("%s: MER %.2f dB over %0d symbols", what, mer, measured);
    if (mer < 18.0) tb_error($sformatf("%s: MER %.2f dB", what, mer));
    check_tps_entries(first_sent, sb.done_index[$], what);
  endtask
