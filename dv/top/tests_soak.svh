// Random soak test

  // Load run r of a multi-run case and replay its signal into a new scoreboard
  task automatic start_run(int run, string dump);
    sb.close();
    tc = new();
    void'(tc.load(root, $sformatf("%s/run%0d", case_name, run)));
    sb = new(tc, dump);
    sink.sb = sb;
    history_event.delete();
    history_symbol.delete();
    history_branch.delete();
    history_cycle.delete();
    history_adc.delete();
    irq_seen = 0;
    adc_model.restart({tc.folder, "/adc.hex"});
  endtask

  // Abort and wait until the output is quiet
  task automatic stop_run();
    longint quiet = tc.symbol_clk() / 4;
    host.write(RegCtrl, CtrlAbort);
    wait_cycles(20);
    host.check(RegStatus, StateIdle, 32'h7, "STATE after ABORT");
    while (cycle - sb.last_beat_cycle < quiet) wait_cycles(64);
  endtask

  // One soak run: the invariants of the output stream and the lock bound
  task automatic soak_run(int run, int symbols, int lock_limit);
    bit ok;
    int mask = int'(tc.figure("soak_mask"));
    int permille = int'(tc.figure("soak_ready_permille"));
    int dead = int'(tc.figure("soak_dead"));
    int dead_first = int'(tc.figure("soak_dead_first"));
    int dead_back = dead_first + int'(tc.figure("soak_dead_count"));
    int state;
    bit is_8k;
    int guard;
    bit cubic;
    int first_valid = -1;
    int measured;
    real ideal = 0.0;
    real model_sum = 0.0;
    real truth_db;
    real model_db;
    real mer_margin = 1.0;
    real mer;
    real at_symbol;
    real estimates[4];
    real error;
    real power;
    real error_sum = 0.0;
    real power_sum = 0.0;
    int tx;
    logic [31:0] status;
    void'($value$plusargs("soak_mer_margin=%f", mer_margin));
    for (int b = 0; b < tc.branches && b < NumBranches; b++)
      if (mask[b]) begin
        ideal += 10.0 ** (tc.figure($sformatf("branch_snr_db_%0d", b)) / 10.0);
        model_sum += 10.0 ** (tc.figure($sformatf("model_branch_%0d", b)) / 10.0);
      end
    truth_db = 10.0 * $log10(ideal);
    model_db = 10.0 * $log10(model_sum);
    $display("soak: run %0d, guard 1/%0d, %s, branches %04b at %s dB, %.0f Hz, %.1f ppm, sink %0d per mille, ideal MRC %.2f dB",
             run, tc.guard_den, tc.channel, mask[3:0], snr_text(), tc.cfo_hz, tc.sfo_ppm,
             permille, truth_db);
    if (dead >= 0)
      $display("soak: run %0d, branch %0d zero for symbols %0d to %0d", run, dead, dead_first,
               dead_back - 1);
    sink.ready_permille = permille;
    host.write(counter_address(CountOutDropped), 0);
    host.write(counter_address(CountOutOverflow), 0);
    bring_up(mask);

    // First valid cells within the cold-acquisition bound
    wait_first_cell(cycle + (lock_limit + 8) * tc.symbol_clk(), ok);
    at_symbol = adc_to_symbol(adc_model.sample_count);
    if (!ok) begin
      tb_error($sformatf("run %0d: no valid cells by symbol %.1f of the signal", run, at_symbol));
      read_history();
      return;
    end
    $display("soak: run %0d first valid cells at symbol %.1f (limit %0d)", run, at_symbol,
             lock_limit);
    lock_cycle = cycle;
    if (at_symbol > lock_limit)
      tb_error($sformatf("run %0d: first valid cells at symbol %.1f, limit %0d", run, at_symbol,
                         lock_limit));
    read_status(state, is_8k, guard, cubic);
    if (is_8k || guard != guard_code(tc.guard_den))
      tb_error($sformatf("run %0d: STATUS mode %0d guard code %0d, the case is 2K guard 1/%0d",
                         run, is_8k, guard, tc.guard_den));
    if (dead >= 0) run_to_symbol(dead_back + 8, ok);
    else wait_symbols(symbols, ok);
    if (!ok) return;

    // Combined CSI is the sum of |H|^2 / sigma^2 over the enabled branches alone, so the mean
    // CSI of the last symbol sent equals the sum of their MER estimates
    check_csi_sum(run, mask, dead, truth_db, estimates);

    service_irq(status);
    read_history();

    // Stream invariants beyond the scoreboard's own: no loss, no overflow, no erasure once
    // valid cells have come
    check_complete($sformatf("run %0d", run));
    if (sb.overflow_symbols != 0)
      tb_error($sformatf("run %0d: %0d symbols with OVERFLOW at a sink within the stated rate",
                         run, sb.overflow_symbols));
    check_counter(CountOutDropped, 0, "cells dropped");
    check_counter(CountOutOverflow, 0, "symbols with overflow");
    foreach (sb.done_index[d]) begin
      if (first_valid < 0 && sb.done_erased[d] < sb.done_count[d]) first_valid = d;
      if (first_valid >= 0 && sb.done_erased[d] != 0)
        tb_error($sformatf("run %0d: symbol %0d has %0d erased cells with every branch alive",
                           run, sb.done_index[d], sb.done_erased[d]));
    end
    expect_events('{EventLock}, $sformatf("run %0d", run));
    if (count_events(EventLoss) != 0) tb_error($sformatf("run %0d: LOSS", run));
    foreach (history_event[i])
      if (history_event[i] == EventExcluded && history_branch[i] != dead)
        tb_error($sformatf("run %0d: branch %0d excluded from symbol %0d", run,
                           history_branch[i], history_symbol[i]));

    // Cells against the cells sent, and the model's ideal MRC of the enabled branches, over
    // the symbols before any dropout. The model runs its own loops, so the design may fall
    // short of it by up to 1 dB, as dropout allows.
    void'(sb.measure(2, 0, 0, measured));
    measured = 0;
    foreach (sb.mer_done[i]) begin
      tx = sb.mer_tx[i];
      if (dead >= 0 && tx >= dead_first) continue;
      sb.symbol_error(sb.mer_done[i], tx, error, power);
      error_sum += error;
      power_sum += power;
      measured++;
    end
    mer = 10.0 * $log10(power_sum / (error_sum > 0.0 ? error_sum : 1.0e-30) + 1.0e-30);
    $display("soak: run %0d MER %.2f dB over %0d symbols, model's ideal MRC %.2f dB, truth %.2f dB",
             run, mer, measured, model_db, truth_db);
    if (measured < 3) tb_error($sformatf("run %0d: only %0d symbols to measure MER on", run, measured));
    else if (mer < model_db - mer_margin)
      tb_error($sformatf("run %0d: MER %.2f dB, %.2f dB below the model's ideal MRC of the enabled branches",
                         run, mer, model_db - mer));
    if (dead >= 0) check_valid_steps(run, mask, dead, dead_first, dead_back, first_valid, estimates);
  endtask

  // Mean CSI of the last symbol sent against the sum of the enabled branches' MER estimates,
  // read as soon as it has left
  task automatic check_csi_sum(int run, int mask, int dead, real truth_db,
                               output real estimates[4]);
    bit ok;
    int d;
    real csi_sum = 0.0;
    real estimate_sum = 0.0;
    real csi_db;
    real estimate_db;
    logic [31:0] value;
    wait_symbols(1, ok);
    if (!ok) return;
    for (int b = 0; b < NumBranches; b++) begin
      host.read(RegBranchBase + 16 * b, value);
      $display("soak: run %0d branch %0d %s MER estimate %.2f dB%s", run, b,
               mask[b] ? "enabled," : "disabled,", 10.0 * $log10((value[15:0] + 0.5) / 16.0),
               b < tc.branches ? $sformatf(", truth %.2f dB",
                                           tc.figure($sformatf("branch_snr_db_%0d", b))) : "");
      estimates[b] = value[15:0] / 16.0;
      if (mask[b]) estimate_sum += estimates[b];
    end
    d = sb.done_index.size() - 1;
    for (int n = sb.done_first[d]; n < sb.done_first[d] + sb.done_count[d]; n++)
      csi_sum += sb.cell_csi[n];
    csi_db = 10.0 * $log10(csi_sum / sb.done_count[d] / 16.0 + 1.0e-9);
    estimate_db = 10.0 * $log10(estimate_sum + 1.0e-9);
    $display("soak: run %0d symbol %0d mean CSI %.2f dB, enabled branches' MER estimates %.2f dB, their truth %.2f dB",
             run, sb.done_index[d], csi_db, estimate_db, truth_db);
    if (csi_db > estimate_db + 0.5 || csi_db < estimate_db - 0.5)
      tb_error($sformatf("run %0d: mean CSI %.2f dB, the enabled branches' MER estimates sum to %.2f dB",
                         run, csi_db, estimate_db));
  endtask

  // Mean CSI of a completed symbol in dB
  function automatic real symbol_csi_db(int d);
    real sum = 0.0;
    for (int n = sb.done_first[d]; n < sb.done_first[d] + sb.done_count[d]; n++)
      sum += sb.cell_csi[n];
    return 10.0 * $log10(sum / (sb.done_count[d] > 0 ? sb.done_count[d] : 1) / 16.0 + 1.0e-9);
  endfunction

  // The combiner uses exactly the branches valid for each symbol. The dead branch leaves
  // from the symbol its EXCLUDED event names and returns on the one READMITTED names, so
  // the mean CSI steps by its share exactly there and stays level from two symbols before
  // to two symbols after. The share comes from the MER estimates at the end of the run,
  // which can differ from those of the dropout, so a step must reach half of it to half
  // again more, and any other step must stay below half of it and 0.5 dB.
  task automatic check_valid_steps(int run, int mask, int dead, int dead_first, int dead_back,
                                   int first_valid, real estimates[4]);
    int excluded = -1;
    int readmitted = -1;
    real all = 0.0;
    real share_db;
    real step;
    real expected;
    real limit;
    foreach (history_event[i]) begin
      if (history_branch[i] != dead) continue;
      if (history_event[i] == EventExcluded && excluded < 0) excluded = history_symbol[i];
      if (history_event[i] == EventReadmitted && excluded >= 0 && readmitted < 0)
        readmitted = history_symbol[i];
    end
    for (int b = 0; b < NumBranches; b++) if (mask[b]) all += estimates[b];
    share_db = 10.0 * $log10((all - estimates[dead]) / all + 1.0e-9);
    $display("soak: run %0d branch %0d excluded from symbol %0d, readmitted from %0d, CSI step %.2f dB expected",
             run, dead, excluded, readmitted, share_db);
    if (excluded < 0) begin
      tb_error($sformatf("run %0d: no EXCLUDED event for the dead branch %0d", run, dead));
      return;
    end
    if (readmitted < 0) tb_error($sformatf("run %0d: no READMITTED event for branch %0d", run, dead));

    // Target 3: excluded before it weights a second dead symbol, back within eight symbols
    if (sb.to_tx(excluded) < dead_first || sb.to_tx(excluded) > dead_first + 1)
      tb_error($sformatf("run %0d: branch %0d excluded from transmitted symbol %0d, dead from %0d",
                         run, dead, sb.to_tx(excluded), dead_first));
    if (readmitted >= 0 && (sb.to_tx(readmitted) < dead_back || sb.to_tx(readmitted) > dead_back + 8))
      tb_error($sformatf("run %0d: branch %0d readmitted from transmitted symbol %0d, back from %0d",
                         run, dead, sb.to_tx(readmitted), dead_back));
    if (share_db > -1.0) begin
      $display("soak: run %0d the dead branch's share is too small to show in the CSI", run);
      return;
    end
    limit = -share_db / 2.0 < 0.5 ? -share_db / 2.0 : 0.5;
    for (int d = first_valid + 1; d < sb.done_index.size(); d++) begin
      if (((sb.done_index[d] - excluded + 2) & 16'hFFFF) >= 16'h8000) continue;
      if (readmitted >= 0 && ((readmitted + 2 - sb.done_index[d]) & 16'hFFFF) >= 16'h8000) continue;
      step = symbol_csi_db(d) - symbol_csi_db(d - 1);
      expected = 0.0;
      if (sb.done_index[d] == excluded) expected = share_db;
      else if (sb.done_index[d] == readmitted) expected = -share_db;
      $display("soak: run %0d symbol %0d mean CSI %.2f dB, step %.2f dB, expected %.2f dB", run,
               sb.done_index[d], symbol_csi_db(d), step, expected);
      if (expected != 0.0 && (step / expected < 0.5 || step / expected > 1.5))
        tb_error($sformatf("run %0d: mean CSI steps by %.2f dB into symbol %0d, expected %.2f dB",
                           run, step, sb.done_index[d], expected));
      if (expected == 0.0 && (step > limit || step < -limit))
        tb_error($sformatf("run %0d: mean CSI steps by %.2f dB into symbol %0d, where the valid branches stay the same",
                           run, step, sb.done_index[d]));
    end
  endtask

  function automatic string snr_text();
    string text = "";
    foreach (tc.snr_db[i]) text = {text, i ? "," : "", $sformatf("%.1f", tc.snr_db[i])};
    return text;
  endfunction

  // Several short runs with settings drawn from the seed
  task automatic test_soak_random();
    int fd;
    int runs = 0;
    int symbols = 10;
    int lock_limit = 30;
    void'($value$plusargs("soak_symbols=%d", symbols));
    void'($value$plusargs("acq_limit=%d", lock_limit));
    fd = $fopen({root, "/build/cases/", case_name, "/runs.txt"}, "r");
    if (fd == 0 || $fscanf(fd, "%d", runs) != 1 || runs <= 0) begin
      tb_error($sformatf("cannot read the run count of case %s", case_name));
      return;
    end
    $fclose(fd);
    for (int run = 0; run < runs; run++) begin
      start_run(run, $sformatf("out_cells_run%0d.txt", run));
      soak_run(run, symbols, lock_limit);
      stop_run();
      $display("soak: run %0d ended at cycle %0d with %0d errors so far", run, cycle, error_count);
    end
  endtask
