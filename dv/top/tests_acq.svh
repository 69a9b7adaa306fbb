// Acquisition tests

  // Cold acquisition
  task automatic test_acquire_cold();
    bit ok;
    int limit_symbols = 30;
    real symbols;
    longint first_adc;
    void'($value$plusargs("acq_limit=%d", limit_symbols));
    bring_up(1);
    wait_first_cell(cycle + (limit_symbols + 8) * tc.symbol_clk(), ok);
    first_adc = adc_model.sample_count;
    symbols = (first_adc - tc.start_adc[0]) / tc.symbol_adc();
    if (!ok) begin
      tb_error($sformatf("no output cells within %0d symbols of the signal", limit_symbols + 8));
      read_history();
      return;
    end
    $display("acquire: first valid cells out %.1f symbols after the signal starts (limit %0d)",
             symbols, limit_symbols);
    if (symbols > limit_symbols)
      tb_error($sformatf("first cells after %.1f symbols, limit %0d", symbols, limit_symbols));
    wait_symbols(4, ok);
    read_history();
    expect_events('{EventLock}, "acquisition");
    if (count_events(EventLoss) != 0) tb_error("LOSS during acquisition");
    check_mer(1, 0, 10.0, 1);
  endtask

  // Mode, guard and linear interpolation forced, for the shortest way to the first cells
  task automatic test_cells_forced();
    bit ok;
    int limit_symbols = 12;
    real symbols;
    void'($value$plusargs("acq_limit=%d", limit_symbols));
    host.write(RegForce, ForceModeEn | ForceGuardEn | (guard_code(tc.guard_den) << ForceGuardShift) |
               ForceInterpEn);
    bring_up((1 << tc.branches) - 1);
    wait_first_cell(cycle + limit_symbols * tc.symbol_clk(), ok);
    symbols = (adc_model.sample_count - tc.start_adc[0]) / tc.symbol_adc();
    if (!ok) begin
      tb_error($sformatf("no output cells within %0d symbols of GO", limit_symbols));
      read_history();
      return;
    end
    $display("cells_forced: first valid cells out %.1f symbols after the signal starts, cycle %0d",
             symbols, cycle);

    // Two whole symbols after the first cells
    wait_symbols(3, ok);
    if (!ok) return;
    $display("cells_forced: %0d symbols out at cycle %0d", sb.symbols_done, cycle);
    read_history();
    expect_events('{EventLock}, "cells_forced");
    check_mer(1, 0, 10.0, 1);
  endtask

  // Cold acquisition in 8K with the carrier offset at the integer search limit
  task automatic test_acquire_8k();
    bit ok;
    int state;
    bit is_8k;
    int guard;
    bit cubic;
    int detected;
    int expected_offset;
    real symbols;
    real min_mer = 4.0;
    logic [31:0] detect;
    expected_offset = $rtoi(tc.cfo_hz / tc.carrier_spacing() + (tc.cfo_hz >= 0 ? 0.5 : -0.5));
    $display("acquire_8k: %0d branches, carrier offset %.0f Hz = %.2f carriers, clock offset %.0f ppm",
             tc.branches, tc.cfo_hz, tc.cfo_hz / tc.carrier_spacing(), tc.sfo_ppm);
    bring_up((1 << tc.branches) - 1);
    wait_first_cell(cycle + 60 * tc.symbol_clk(), ok);
    symbols = adc_to_symbol(adc_model.sample_count);
    if (!ok) begin
      tb_error($sformatf("no output cells by symbol %.1f of the signal", symbols));
      read_history();
      return;
    end

    // Mode, guard and integer offset as the first cells leave
    read_status(state, is_8k, guard, cubic);
    host.read(RegDetect, detect);
    detected = int'($signed(detect[10:0]));
    $display("acquire_8k: first valid cells at symbol %.1f, STATE %0d, MODE %s, GUARD code %0d, integer offset %0d",
             symbols, state, is_8k ? "8K" : "2K", guard, detected);
    if (state != StateLocked) tb_error($sformatf("STATE %0d with cells leaving, expected LOCKED", state));
    if (is_8k != (tc.mode == "8k"))
      tb_error($sformatf("STATUS.MODE %s, the case is %s", is_8k ? "8K" : "2K", tc.mode));
    if (guard != guard_code(tc.guard_den))
      tb_error($sformatf("STATUS.GUARD %0d, expected %0d for guard 1/%0d", guard,
                         guard_code(tc.guard_den), tc.guard_den));
    if (detected != expected_offset)
      tb_error($sformatf("DETECT integer offset %0d, expected %0d", detected, expected_offset));

    // The cells that follow
    wait_symbols(5, ok);
    read_history();
    expect_events('{EventLock}, "acquisition");
    if (count_events(EventLoss) != 0) tb_error("LOSS during acquisition");
    check_mer(1, 0, min_mer, 1);
  endtask

  // Switch from 8K to 2K while locked
  task automatic test_mode_switch();
    bit ok;
    int state;
    bit is_8k;
    int guard;
    bit cubic;
    int measured;
    int limit_symbols = 30;
    real mer;
    real from_switch;
    real from_restart;
    real first_2k_adc;
    real restart_adc = -1.0;
    real symbol_2k = tc.symbol_adc_of(0);
    real adc_per_cycle = tc.fs_adc / ClkHz;
    longint drain_done_cycle = -1;
    logic [31:0] status;
    if (tc.switch_at < 0) begin
      tb_error("the case has no mode switch");
      return;
    end
    sb.allow_gap = 1;
    bring_up(1);
    wait_lock(45, ok);
    if (!ok) return;
    read_status(state, is_8k, guard, cubic);
    if (!is_8k) tb_error("STATUS.MODE 2K at the first lock of an 8K signal");
    $display("mode_switch: locked in %s, the signal turns to 2K at transmitted symbol %0d",
             is_8k ? "8K" : "2K", tc.switch_at);

    // Run until 2K cells leave, time-stamping the history as it is read
    while (sb.first_2k_cycle < 0 && !adc_model.exhausted &&
           (restart_adc < 0 || adc_model.sample_count < restart_adc + (limit_symbols + 4) * symbol_2k))
    begin
      wait_cycles(tc.symbol_clk_of(0) / 2);
      if (irq === 1'b1) service_irq(status);
      read_history();
      foreach (history_event[i])
        if (history_event[i] == EventDrainDone && drain_done_cycle < 0) begin
          drain_done_cycle = history_cycle[i];
          restart_adc = history_adc[i];
          $display("mode_switch: DRAIN_DONE read at cycle %0d, ADC sample %.0f, %.1f 2K symbols after the switch",
                   drain_done_cycle, restart_adc,
                   (restart_adc - tc.start_adc[tc.switch_at]) / symbol_2k);
        end
      if (cycle % (4 * tc.symbol_clk_of(0)) < tc.symbol_clk_of(0) / 2) report_status();
    end
    if (restart_adc < 0) tb_error("no DRAIN_DONE in the history after the switch");
    if (sb.first_2k_cycle < 0) begin
      tb_error("no 2K cells before the case signal ended");
      report_status();
      return;
    end
    first_2k_adc = adc_model.sample_count - (cycle - sb.first_2k_cycle) * adc_per_cycle;
    from_switch = (first_2k_adc - tc.start_adc[tc.switch_at]) / symbol_2k;
    from_restart = (first_2k_adc - restart_adc) / symbol_2k;
    $display("mode_switch: first 2K cells %.1f 2K symbols after the switch, %.1f after the restart (limit %0d)",
             from_switch, from_restart, limit_symbols);
    if (from_restart > limit_symbols)
      tb_error($sformatf("first 2K cells %.1f symbols after the restart, limit %0d", from_restart,
                         limit_symbols));

    // The 2K cells that follow, and the history
    wait_symbols(6, ok);
    read_history();
    read_status(state, is_8k, guard, cubic);
    if (is_8k || guard != guard_code(tc.guard_den))
      tb_error($sformatf("STATUS.MODE %s GUARD %0d after the relock, expected 2K and %0d",
                         is_8k ? "8K" : "2K", guard, guard_code(tc.guard_den)));
    if (count_events(EventModeChange) == 0) tb_error("no MODE_CHANGE in the history");
    if (count_events(EventLoss) != 1)
      tb_error($sformatf("%0d LOSS events, expected 1", count_events(EventLoss)));
    expect_events('{EventLock, EventDrainDone, EventLock}, "mode_switch");

    // No 8K cell leaves after the restart
    $display("mode_switch: last 8K beat at cycle %0d, DRAIN_DONE read at cycle %0d, first 2K beat at cycle %0d",
             sb.last_8k_cycle, drain_done_cycle, sb.first_2k_cycle);
    if (sb.last_8k_cycle > sb.first_2k_cycle) tb_error("8K cells after the first 2K cells");
    if (drain_done_cycle >= 0 && sb.last_8k_cycle > drain_done_cycle + tc.symbol_clk_of(1))
      tb_error($sformatf("8K cells %0d cycles after DRAIN_DONE was read",
                         sb.last_8k_cycle - drain_done_cycle));
    mer = sb.measure(1, 0, 1, measured, 0, 0);
    $display("mode_switch: 2K MER %.2f dB over %0d symbols", mer, measured);
    if (measured == 0 || mer < 10.0) tb_error($sformatf("2K MER %.2f dB below 10 dB", mer));
  endtask
