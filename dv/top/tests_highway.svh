// Highway test

  // AGC code of branch b from its BRANCHn_AGC register
  task automatic read_agc_code(int b, output int code);
    logic [31:0] value;
    host.read(RegBranchBase + 16 * b + 8, value);
    code = int'(value[7:0]);
  endtask

  // The requirements' command case with a car's impulse train and a branch zeroed for ten
  // symbols, run for count symbols after lock
  task automatic test_highway();
    bit ok;
    int branch;
    int first;
    int back;
    int measured;
    int code;
    int last;
    int skip = 2;
    int count = 60;
    int agc_below = 14;
    int agc_above = 16;
    int outside[NumBranches];
    int lowest[NumBranches];
    int highest[NumBranches];
    real mer;
    real limit_db = 1.0;
    real ideal_code;
    void'($value$plusargs("mer_skip=%d", skip));
    void'($value$plusargs("mer_symbols=%d", count));
    void'($value$plusargs("model_margin=%f", limit_db));
    void'($value$plusargs("agc_below=%d", agc_below));
    void'($value$plusargs("agc_above=%d", agc_above));
    if (tc.dropout_branch.size() == 0 || tc.burst_adc.size() == 0) begin
      tb_error("the highway case needs a dropout and an impulse train");
      return;
    end
    branch = tc.dropout_branch[0];
    first = tc.dropout_first[0];
    back = first + tc.dropout_count[0];
    if (back + 10 >= tc.n_symbols) begin
      tb_error($sformatf("the case ends at symbol %0d, before the readmission limit %0d",
                         tc.n_symbols, back + 8));
      return;
    end

    // Settled code: the one that brings the generator's RMS of 4096 to the AGC target of 360
    // through the tuner model
    ideal_code = 160.0 + 4.0 * 20.0 * $log10(360.0 / 4096.0);
    $display("highway: branch %0d zero for symbols %0d to %0d, %0d bursts of %.1f us every %.0f us",
             branch, first, back - 1, tc.burst_adc.size(), tc.impulse_width_us,
             tc.impulse_period_us);
    foreach (tc.burst_symbol[i])
      $display("highway: burst %0d at ADC sample %0d in symbol %0d%s", i, tc.burst_adc[i],
               tc.burst_symbol[i], tc.burst_straddle[i] ? ", straddling" : "");
    bring_up({NumBranches{1'b1}});
    wait_lock(40, ok);
    if (!ok) return;
    if (lock_adc > tc.start_adc[first])
      tb_error($sformatf("locked at ADC sample %0d, after the dropout starts at %.0f", lock_adc,
                         tc.start_adc[first]));
    read_history();

    // AGC codes at lock
    $display("highway: settled AGC code %.1f, band %.1f to %.1f", ideal_code,
             ideal_code - agc_below, ideal_code + agc_above);
    for (int b = 0; b < NumBranches; b++) begin
      read_agc_code(b, code);
      lowest[b] = code;
      highest[b] = code;
      outside[b] = 0;
      $display("highway: branch %0d AGC code %0d at lock", b, code);
    end

    // Run past the measured symbols, the readmission limit and the last burst that the case
    // leaves room for, checking the codes each symbol
    last = back + 10;
    foreach (tc.burst_symbol[i])
      if (tc.burst_symbol[i] + 2 > last && tc.burst_symbol[i] + 12 < tc.n_symbols)
        last = tc.burst_symbol[i] + 2;
    $display("highway: running until the output passes symbol %0d", last);
    ok = 1;
    while (ok && (sb.symbols_done < skip + count ||
                  adc_model.sample_count < tc.start_adc[last] + 9 * tc.symbol_adc())) begin
      wait_symbols(1, ok);
      read_history();
      for (int b = 0; b < NumBranches; b++) begin
        read_agc_code(b, code);
        if (code < lowest[b]) lowest[b] = code;
        if (code > highest[b]) highest[b] = code;
        if (code > ideal_code + agc_above || code < ideal_code - agc_below) begin
          if (outside[b] == 0)
            $display("highway: branch %0d AGC code %0d at output symbol %0d, outside its band",
                     b, code, sb.last_index);
          outside[b]++;
        end
      end
    end
    for (int b = 0; b < NumBranches; b++) begin
      $display("highway: branch %0d AGC code from %0d to %0d, %0d readings outside", b,
               lowest[b], highest[b], outside[b]);
      if (outside[b] != 0)
        tb_error($sformatf("branch %0d AGC code from %0d to %0d, outside %.1f to %.1f in %0d readings",
                           b, lowest[b], highest[b], ideal_code - agc_below,
                           ideal_code + agc_above, outside[b]));
    end
    if (!ok) return;

    // Cells, branch events, flags and losses
    mer = sb.measure(skip, count, 1, measured);
    $display("highway: combined MER %.2f dB over %0d symbols", mer, measured);
    if (measured < count) tb_error($sformatf("only %0d of %0d symbols measured", measured, count));
    check_branch_events(branch, first, back);
    check_complete("highway");
    check_impulse_truth("highway");
    expect_events('{EventLock, EventExcluded, EventRecovering, EventReadmitted}, "highway");
    if (count_events(EventLoss) != 0) tb_error("LOSS on the highway");
    check_counter(CountLoss, 0, "loss");

    // Combined MER against the fixed-point model of the same case
    if (!tc.have_fixed) begin
      tb_error("no fixed-point model MER in the case folder");
      return;
    end
    $display("highway: design %.2f dB, fixed-point model %.2f dB, difference %.2f dB (limit %.2f)",
             mer, tc.model_fixed_mer, tc.model_fixed_mer - mer, limit_db);
    if (tc.model_fixed_mer - mer > limit_db)
      tb_error($sformatf("combined MER %.2f dB is %.2f dB below the fixed-point model", mer,
                         tc.model_fixed_mer - mer));
  endtask
