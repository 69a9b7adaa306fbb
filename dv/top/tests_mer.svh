// MER and combining tests

  // MER against the floating-point model
  task automatic test_mer();
    bit ok;
    int skip = 2;
    int count = 10;
    int measured;
    real max_delta = 0.3;
    real mer;
    void'($value$plusargs("mer_skip=%d", skip));
    void'($value$plusargs("mer_symbols=%d", count));
    bring_up((1 << tc.branches) - 1);
    wait_lock(40, ok);
    if (!ok) return;
    wait_symbols(skip + count, ok);
    if (!ok) return;
    mer = sb.measure(skip, count, 1, measured);
    if (sb.segment_first_symbol.size() != 0) check_tps(sb.segment_first_symbol[0]);
    read_history();
    expect_events('{EventLock}, "mer");
    if (count_events(EventLoss) != 0) tb_error("LOSS during the MER run");
    if (!tc.have_model) begin
      tb_error("no model MER in the case folder");
      return;
    end
    $display("mer: design %.2f dB over %0d symbols, model %.2f dB, difference %.2f dB (limit %.2f)",
             mer, measured, tc.model_mer, tc.model_mer - mer, max_delta);
    if (tc.branches == 1)
      $display("mer: the 0.3 dB target is stated for four branches, one branch is informational");
    if (tc.model_mer - mer > max_delta)
      tb_error($sformatf("MER %.2f dB is %.2f dB below the model", mer, tc.model_mer - mer));
  endtask

  // Single-branch MER, ABORT, then the same case again with every branch
  task automatic test_mrc_gain();
    bit ok;
    int skip = 2;
    int count = 10;
    int measured[2];
    real mer[2];
    real gain;
    real expected = 10.0 * $log10(real'(tc.branches));
    real max_delta = 0.5;
    int masks[2];
    string names[2] = '{"single", "combined"};
    void'($value$plusargs("mer_skip=%d", skip));
    void'($value$plusargs("mer_symbols=%d", count));
    masks[0] = 1;
    masks[1] = (1 << tc.branches) - 1;
    for (int run = 0; run < 2; run++) begin
      $display("mrc_gain: %s run, BRANCH_EN %b", names[run], masks[run][NumBranches-1:0]);
      bring_up(masks[run]);
      wait_lock(40, ok);
      if (!ok) return;
      wait_symbols(skip + count, ok);
      if (!ok) return;
      mer[run] = sb.measure(skip, count, 1, measured[run]);
      $display("mrc_gain: %s MER %.2f dB over %0d symbols", names[run], mer[run], measured[run]);
      if (measured[run] == 0) tb_error($sformatf("no %s symbol to measure MER on", names[run]));
      read_history();
      expect_events('{EventLock}, names[run]);
      if (count_events(EventLoss) != 0) tb_error($sformatf("LOSS during the %s run", names[run]));
      if (run == 1) break;

      // Abort, drain the output FIFO, and replay the case from its start
      replay_case("out_cells_combined.txt");
    end
    gain = mer[1] - mer[0];
    $display("mrc_gain: single %.2f dB, combined %.2f dB, gain %.2f dB", mer[0], mer[1], gain);
    $display("mrc_gain: expected gain %.2f dB, difference %.2f dB (limit %.2f)", expected,
             gain - expected, max_delta);
    if (gain - expected > max_delta || expected - gain > max_delta)
      tb_error($sformatf("combining gain %.2f dB is %.2f dB from %.2f dB", gain, gain - expected,
                         expected));
  endtask

  // Doppler estimate (DOPPLER_EST) and interpolation choice over some symbols after lock
  int doppler_index[$];
  int doppler_read[$];

  task automatic observe_doppler(int symbols, output int cubic_count, output int samples);
    bit ok;
    int state;
    bit is_8k;
    int guard;
    bit cubic;
    logic [31:0] value;
    cubic_count = 0;
    samples = 0;
    doppler_index.delete();
    doppler_read.delete();
    for (int n = 0; n < symbols; n++) begin
      wait_symbols(1, ok);
      if (!ok) return;
      read_status(state, is_8k, guard, cubic);
      host.read(RegDopplerEst, value);
      cubic_count += cubic;
      samples++;
      doppler_index.push_back(sb.last_index);
      doppler_read.push_back(int'(value[15:0]));
      $display("doppler: symbol %0d, INTERP %s, D %0d", sb.last_index,
               cubic ? "four-pilot" : "linear", value[15:0]);
    end
  endtask

  // Each reading against the truth of the symbol whose pass it follows, within 16 plus a
  // quarter of the truth's median over these symbols (interface specification,
  // DOPPLER_EST), once the scoreboard has aligned the output to the transmitted symbols
  task automatic check_doppler_estimate();
    int tx;
    int compared = 0;
    int wrong = 0;
    real truth;
    real tolerance;
    real truths[$];
    foreach (doppler_index[i]) begin
      tx = sb.to_tx(doppler_index[i]);
      if (tc.has_figure($sformatf("doppler_%0d", tx)))
        truths.push_back(tc.figure($sformatf("doppler_%0d", tx)));
    end
    truths.sort();
    tolerance = 16.0 + 0.25 * (truths.size() ? truths[truths.size() / 2] : 0.0);
    foreach (doppler_index[i]) begin
      tx = sb.to_tx(doppler_index[i]);
      if (!tc.has_figure($sformatf("doppler_%0d", tx))) continue;
      truth = tc.figure($sformatf("doppler_%0d", tx));
      compared++;
      if (doppler_read[i] > truth + tolerance || doppler_read[i] < truth - tolerance) wrong++;
      $display("doppler: symbol %0d (tx %0d) D %0d, truth %.1f, limit +/- %.1f%s", doppler_index[i],
               tx, doppler_read[i], truth, tolerance,
               (doppler_read[i] > truth + tolerance || doppler_read[i] < truth - tolerance) ?
               ", outside" : "");
    end
    if (compared == 0) tb_error("no Doppler reading to compare with the truth");
    if (wrong != 0)
      tb_error($sformatf("%0d of %0d Doppler readings outside their limits", wrong, compared));
  endtask

  // Every symbol sent, erased ones included, against the fixed-point model's MER of the same
  // transmitted symbol (case figure model_symbol_<tx>). A symbol more than tolerance dB below
  // it fails, and so does one that the model never sent.
  function automatic void check_symbol_mer(string what, real tolerance);
    int measured;
    int compared = 0;
    int below = 0;
    real model;
    string key;
    void'(sb.measure(0, 0, 0, measured, 1));
    foreach (sb.mer_value[i]) begin
      key = $sformatf("model_symbol_%0d", sb.mer_tx[i]);
      if (!tc.has_figure(key)) begin
        tb_error($sformatf("%s: symbol %0d (tx %0d) has no model MER to compare with", what,
                           sb.done_index[sb.mer_done[i]], sb.mer_tx[i]));
        continue;
      end
      model = tc.figure(key);
      compared++;
      if (model - sb.mer_value[i] > tolerance) below++;
      $display("%s: symbol %0d (tx %0d) %6.2f dB, model %6.2f dB%s", what,
               sb.done_index[sb.mer_done[i]], sb.mer_tx[i], sb.mer_value[i], model,
               model - sb.mer_value[i] > tolerance ? $sformatf(", %.2f dB below", model - sb.mer_value[i]) : "");
    end
    $display("%s: %0d symbols compared with the model, %0d more than %.1f dB below", what,
             compared, below, tolerance);
    if (compared == 0) tb_error($sformatf("%s: no symbol to compare with the model", what));
    if (below != 0)
      tb_error($sformatf("%s: %0d of %0d symbols more than %.1f dB below the model", what, below,
                         compared, tolerance));
  endfunction

  // A static channel keeps linear interpolation
  task automatic test_doppler_static();
    bit ok;
    int cubic_count;
    int samples;
    int measured;
    bring_up((1 << tc.branches) - 1);
    wait_lock(40, ok);
    if (!ok) return;
    wait_symbols(2, ok);
    if (!ok) return;
    observe_doppler(8, cubic_count, samples);
    $display("doppler_static: four-pilot on %0d of %0d symbols", cubic_count, samples);
    if (cubic_count != 0) tb_error("four-pilot interpolation chosen on a static channel");
    if (samples == 0) tb_error("no symbol observed");
    void'(sb.measure(0, 0, 0, measured));
    check_doppler_estimate();
  endtask

  // An 80 Hz fading channel turns to four-pilot interpolation, which beats linear
  task automatic test_doppler_fading();
    bit ok;
    int cubic_count;
    int samples;
    int skip = 2;
    int count = 8;
    int measured[2];
    real mer[2];
    real gain;
    real model_gain;
    real tolerance = 1.0;
    real symbol_tolerance = 1.5;
    void'($value$plusargs("mer_skip=%d", skip));
    void'($value$plusargs("mer_symbols=%d", count));
    void'($value$plusargs("symbol_tolerance=%f", symbol_tolerance));

    // Run 1: the block's own choice
    bring_up((1 << tc.branches) - 1);
    wait_lock(45, ok);
    if (!ok) return;
    wait_symbols(skip, ok);
    if (!ok) return;
    observe_doppler(count, cubic_count, samples);
    $display("doppler_fading: four-pilot on %0d of %0d symbols", cubic_count, samples);
    if (samples == 0 || cubic_count != samples)
      tb_error($sformatf("four-pilot interpolation on %0d of %0d symbols of an 80 Hz channel",
                         cubic_count, samples));
    check_symbol_mer("doppler_fading", symbol_tolerance);
    mer[0] = sb.measure(skip, count, 1, measured[0]);
    check_doppler_estimate();
    check_impulse_truth("doppler_fading");
    $display("doppler_fading: own choice MER %.2f dB over %0d symbols", mer[0], measured[0]);

    // Run 2: the same case with linear interpolation forced
    replay_case("out_cells_linear.txt");
    host.write(RegForce, ForceInterpEn);
    bring_up((1 << tc.branches) - 1);
    wait_lock(45, ok);
    if (!ok) return;
    wait_symbols(skip, ok);
    if (!ok) return;
    observe_doppler(count, cubic_count, samples);
    if (cubic_count != 0) tb_error("four-pilot interpolation while linear is forced");
    mer[1] = sb.measure(skip, count, 1, measured[1]);
    check_impulse_truth("doppler_fading, linear");
    $display("doppler_fading: forced linear MER %.2f dB over %0d symbols", mer[1], measured[1]);

    // Gain of four-pilot interpolation against the model's
    gain = mer[0] - mer[1];
    model_gain = tc.figure("model_cubic") - tc.figure("model_linear");
    $display("doppler_fading: four-pilot gains %.2f dB, the model %.2f dB (%.2f against %.2f), limit %.1f dB below",
             gain, model_gain, tc.figure("model_cubic"), tc.figure("model_linear"), tolerance);
    if (gain < model_gain - tolerance)
      tb_error($sformatf("four-pilot interpolation gains %.2f dB, the model %.2f dB", gain,
                         model_gain));
    read_history();
    if (count_events(EventLoss) != 0) tb_error("LOSS on the fading channel");
  endtask

  // Four branches at unequal SNR
  task automatic test_mrc_unequal();
    bit ok;
    int skip = 2;
    int count = 10;
    int measured;
    real mer;
    real ideal;
    real tolerance = 0.5;
    real mer_tolerance = -1.0;
    string ideal_name = "model_ideal_mrc";
    void'($value$plusargs("mer_skip=%d", skip));
    void'($value$plusargs("mer_symbols=%d", count));
    void'($value$plusargs("mer_tolerance=%f", mer_tolerance));
    void'($value$plusargs("ideal=%s", ideal_name));
    bring_up((1 << tc.branches) - 1);
    wait_lock(40, ok);
    if (!ok) return;
    wait_symbols(skip + count, ok);
    if (!ok) return;
    mer = sb.measure(skip, count, 1, measured);
    ideal = tc.figure(ideal_name);
    $display("mrc_unequal: combined MER %.2f dB over %0d symbols, %s %.2f dB, difference %.2f dB (limit %.1f)",
             mer, measured, ideal_name, ideal, ideal - mer, tolerance);
    if (tc.has_figure("ideal_mrc_db"))
      $display("mrc_unequal: sum of the true per-branch SNRs %.2f dB", tc.figure("ideal_mrc_db"));
    if (mer < ideal - tolerance || mer > ideal + tolerance)
      tb_error($sformatf("combined MER %.2f dB is %.2f dB from the ideal MRC %.2f dB", mer,
                         mer - ideal, ideal));
    for (int b = 0; b < tc.branches; b++) check_branch_mer(b, mer_tolerance);
    read_history();
    if (count_events(EventLoss) != 0) tb_error("LOSS during the run");
  endtask
