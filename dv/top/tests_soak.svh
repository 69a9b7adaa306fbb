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
    wait_symbols(symbols, ok);
    if (!ok) return;

    // Combined CSI is the sum of |H|^2 / sigma^2 over the enabled branches alone, so the mean
    // CSI of the last symbol sent equals the sum of their MER estimates
    check_csi_sum(run, mask, truth_db);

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
    if (count_events(EventExcluded) != 0) tb_error($sformatf("run %0d: a branch excluded", run));

    // Cells against the cells sent, and the model's ideal MRC of the enabled branches. The
    // model runs its own loops, so the design may fall short of it by up to 1 dB, as dropout
    // allows.
    mer = sb.measure(2, 0, 0, measured);
    $display("soak: run %0d MER %.2f dB over %0d symbols, model's ideal MRC %.2f dB, truth %.2f dB",
             run, mer, measured, model_db, truth_db);
    if (measured == 0) tb_error($sformatf("run %0d: no symbol to measure MER on", run));
    else if (mer < model_db - mer_margin)
      tb_error($sformatf("run %0d: MER %.2f dB, %.2f dB below the model's ideal MRC of the enabled branches",
                         run, mer, model_db - mer));
  endtask

  // Mean CSI of the last symbol sent against the sum of the enabled branches' MER estimates,
  // read as soon as it has left
  task automatic check_csi_sum(int run, int mask, real truth_db);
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
      if (mask[b]) estimate_sum += value[15:0] / 16.0;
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
