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

  // Full-scale bursts on noise at the AGC target in ACQUIRE, LEARN 3. impulse_train_even
  // must learn its train at the fourth burst (three evenly spaced starts and one further);
  // the other two cases must never raise IMPULSE.
  task automatic test_impulse_train();
    bit expect_learned = (test_name == "impulse_train_even");
    int count = tc.burst_adc.size();
    int seen = 0;
    real learned_adc = -1.0;
    real end_adc;
    logic [31:0] status;
    logic [31:0] clips;
    if (count < 5) begin
      tb_error($sformatf("%0d bursts in the case, expected at least 5", count));
      return;
    end
    end_adc = tc.burst_adc[count-1] + (tc.burst_adc[count-1] - tc.burst_adc[count-2]);
    host.write(RegImpulse, 32'h0000_0316);
    bring_up({NumBranches{1'b1}});
    $display("%s: %0d bursts from ADC sample %0d to %0d, run to %.0f", test_name, count,
             tc.burst_adc[0], tc.burst_adc[count-1], end_adc);

    // Watch the interrupt while the bursts pass
    while (adc_model.sample_count < end_adc && !adc_model.exhausted) begin
      @(posedge clk);
      while (seen < count && adc_model.sample_count > tc.burst_adc[seen]) begin
        seen++;
        $display("%s: burst %0d starts at ADC sample %0d (cycle %0d)", test_name, seen,
                 tc.burst_adc[seen-1], cycle);
      end
      if (irq === 1'b1) begin
        service_irq(status);
        if (status[IrqImpulse] && learned_adc < 0.0) begin
          learned_adc = adc_model.sample_count;
          $display("%s: IMPULSE at ADC sample %0d, after burst %0d", test_name,
                   adc_model.sample_count, seen);
          if (!expect_learned)
            tb_error($sformatf("IMPULSE raised after burst %0d, a train that must not be learned",
                               seen));
        end
      end
    end

    // Learned after the fourth start and before the fifth
    if (expect_learned) begin
      if (learned_adc < 0.0) tb_error("no IMPULSE for an evenly spaced train");
      else if (learned_adc < tc.burst_adc[3] || learned_adc >= tc.burst_adc[4])
        tb_error($sformatf("IMPULSE at ADC sample %.0f, expected between bursts 4 (%0d) and 5 (%0d)",
                           learned_adc, tc.burst_adc[3], tc.burst_adc[4]));
    end else if (learned_adc < 0.0)
      $display("%s: no IMPULSE over %0d bursts", test_name, seen);

    // Every burst counted as an impulse on every branch, and the receiver still acquiring
    for (int b = 0; b < NumBranches; b++) begin
      host.read(RegBranchBase + 16 * b + 12, clips);
      $display("%s: branch %0d clips %0d, impulses %0d", test_name, b, clips[15:0], clips[31:16]);
      if (clips[31:16] != count)
        tb_error($sformatf("branch %0d counts %0d impulses for %0d bursts", b, clips[31:16],
                           count));
    end
    host.read(RegStatus, status);
    if (status[2:0] != StateAcquire)
      tb_error($sformatf("STATE %0d at the end, expected ACQUIRE", status[2:0]));
  endtask
