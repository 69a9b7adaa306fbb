// Sample break and impulse train tests

  // Poll STATUS until the receiver reaches a state, failing after a limit
  task automatic wait_state(int state, longint limit, output bit ok);
    logic [31:0] status;
    longint deadline = cycle + limit;
    ok = 0;
    while (!ok && cycle < deadline) begin
      host.read(RegStatus, status);
      ok = (status[2:0] == state);
    end
    if (!ok) tb_error($sformatf("STATE %0d not reached within %0d clk cycles", state, limit));
  endtask

  // One break in ACQUIRE: COUNT12 reads 1 and HISTORY holds one ACQUISITION_FAIL and
  // SAMPLE_BREAK pair with the same symbol field
  task automatic check_one_break(string what);
    int pairs = 0;
    logic [31:0] status;
    read_history();
    check_counter(CountSampleBreak, 1, what);
    for (int i = 0; i + 1 < history_event.size(); i++)
      if (history_event[i] == EventAcqFail && history_event[i+1] == EventSampleBreak) begin
        pairs++;
        if (history_symbol[i+1] != history_symbol[i])
          tb_error($sformatf("%s: SAMPLE_BREAK carries symbol %0d, ACQUISITION_FAIL %0d", what,
                             history_symbol[i+1], history_symbol[i]));
      end
    $display("%s: %0d ACQUISITION_FAIL and SAMPLE_BREAK pairs, %0d events", what, pairs,
             history_event.size());
    if (count_events(EventSampleBreak) != 1)
      tb_error($sformatf("%s: %0d SAMPLE_BREAK events, expected 1", what,
                         count_events(EventSampleBreak)));
    if (count_events(EventAcqFail) != 1)
      tb_error($sformatf("%s: %0d ACQUISITION_FAIL events, expected 1", what,
                         count_events(EventAcqFail)));
    if (pairs != 1) tb_error($sformatf("%s: %0d event pairs, expected 1", what, pairs));
    if (count_events(EventLoss) != 0) tb_error($sformatf("%s: LOSS in ACQUIRE", what));
    host.read(RegStatus, status);
    if (status[2:0] != StateAcquire)
      tb_error($sformatf("%s: STATE %0d after the break, expected ACQUIRE", what, status[2:0]));
  endtask

  // ADC reset or stopped ADC clock 60,000 clk cycles into ACQUIRE, with no signal
  task automatic test_adc_break();
    bit ok;
    longint hold;
    bring_up({NumBranches{1'b1}});
    wait_state(StateAcquire, 2000, ok);
    if (!ok) return;
    $display("%s: ACQUIRE at cycle %0d", test_name, cycle);
    wait_cycles(60000);
    if (test_name == "adc_reset_break") begin
      $display("adc_reset_break: adc_rst_n low for 40 clk cycles from cycle %0d", cycle);
      adc_rst_n = 0;
      wait_cycles(40);
      @(posedge adc_clk) adc_rst_n <= 1;
    end else begin
      hold = 5000;
      $display("adc_clock_break: adc_clk stopped for %0d clk cycles from cycle %0d", hold, cycle);
      @(negedge adc_clk) adc_clk_hold = 1;
      wait_cycles(hold);
      adc_clk_hold = 0;
    end
    $display("%s: ADC running again at cycle %0d", test_name, cycle);
    wait_cycles(30000);
    check_one_break(test_name);
  endtask
