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
