// Output flow control under window moves

  // Cells lost by the flow-control rules alone: a symbol that lost cells holds a prefix of
  // its data cells and its closing beat, and a symbol missing from the index sequence lost
  // all its cells. Returns the cells and symbols that COUNT8 and COUNT14 must hold.
  function automatic void check_flow_rules(string what, output int lost_cells,
                                           output int lost_symbols);
    int phase;
    int size;
    int base;
    int count;
    int gap;
    lost_cells = 0;
    lost_symbols = 0;
    foreach (sb.done_index[d]) begin
      phase = sb.done_index[d] % 4;
      size = tc.data_count(0, phase);

      // Symbols that sent no beat at all
      if (d > 0) begin
        gap = ((sb.done_index[d] - sb.done_index[d-1]) & 16'hFFFF) - 1;
        for (int k = 1; k <= gap; k++) begin
          lost_cells += tc.data_count(0, (sb.done_index[d-1] + k) % 4);
          lost_symbols++;
        end
        if (gap > 0)
          $display("%s: symbols %0d to %0d sent no beat", what, sb.done_index[d-1] + 1,
                   sb.done_index[d] - 1);
      end
      if (sb.done_missing[d] == 0 && !sb.done_overflow[d]) continue;

      // A prefix, then the closing beat
      lost_cells += sb.done_missing[d];
      lost_symbols++;
      base = sb.done_first[d];
      count = sb.done_count[d];
      for (int j = 0; j + 1 < count; j++)
        if (sb.cell_carrier[base+j] != tc.data_carrier(0, phase, j)) begin
          tb_error($sformatf("%s: symbol %0d lost a cell before carrier %0d and sent it later",
                             what, sb.done_index[d], sb.cell_carrier[base+j]));
          break;
        end
      if (sb.cell_carrier[base+count-1] != tc.data_carrier(0, phase, size - 1))
        tb_error($sformatf("%s: symbol %0d ends on carrier %0d, not its last", what,
                           sb.done_index[d], sb.cell_carrier[base+count-1]));
      $display("%s: symbol %0d sent %0d of %0d cells, closing beat kept", what, sb.done_index[d],
               count, size);
    end
  endfunction

  // Error of the closing beat of every symbol that lost cells, in units of its own noise
  // (error power times CSI). A cell read from a slot that a later symbol took reads far off.
  function automatic void check_closing_beats(string what);
    int last;
    int tx;
    real ri;
    real rq;
    real error;
    foreach (sb.done_index[d]) begin
      if (sb.done_missing[d] == 0) continue;
      last = sb.done_first[d] + sb.done_count[d] - 1;
      tx = sb.to_tx(sb.done_index[d]);
      if (tx < 0 || tx >= tc.n_symbols) continue;
      ri = tc.tx_i[tc.tx_offset[tx] + sb.cell_carrier[last]] / 4096.0;
      rq = tc.tx_q[tc.tx_offset[tx] + sb.cell_carrier[last]] / 4096.0;
      error = ((sb.cell_i[last] / 4096.0 - ri) ** 2 + (sb.cell_q[last] / 4096.0 - rq) ** 2) *
          sb.cell_csi[last] / 16.0;
      $display("%s: closing beat of symbol %0d (tx %0d): error %.2f noise powers", what,
               sb.done_index[d], tx, error);
      if (error > 30.0)
        tb_error($sformatf("%s: closing beat of symbol %0d is %.1f noise powers off its cell",
                           what, sb.done_index[d], error));
    end
  endfunction

  // Sink stopped while a path grows in ahead of the first, so that the window loop moves the
  // window earlier by the path's advance while every combine pass waits on the full FIFO
  task automatic test_window_move_stall();
    bit ok;
    int measured;
    int first = -1;
    int last;
    int stop_tx;
    int stop_index;
    int resume_tx;
    int lost_cells;
    int lost_symbols;
    real advance;
    real amplitude;
    real mer;
    real error;
    real power;
    real error_sum;
    real power_sum;
    logic [31:0] status;
    foreach (tc.events[i])
      if ($sscanf(tc.events[i], "event early_path advance %f first %d last %d amplitude %f",
                  advance, first, last, amplitude) == 4)
        break;
    if (first < 0) begin
      tb_error("the case has no early path");
      return;
    end
    stop_tx = first - 1;
    resume_tx = last + 14;
    $display("%s: path %.0f samples ahead grows in over symbols %0d to %0d, sink stopped from symbol %0d to the capture of %0d",
             test_name, advance, first, last, stop_tx, resume_tx);
    bring_up((1 << tc.branches) - 1);
    wait_lock(40, ok);
    if (!ok) return;
    wait_symbols(3, ok);
    if (!ok) return;
    mer = sb.measure(0, 0, 0, measured);
    if (sb.to_tx(sb.done_index[$]) >= stop_tx) begin
      tb_error($sformatf("symbol %0d already sent at lock, the case starts its path too early",
                         stop_tx));
      return;
    end

    // Stop the sink at the first beat of the chosen symbol
    while (!(sb.in_symbol && sb.to_tx(sb.symbol_index) >= stop_tx)) begin
      @(posedge clk);
      if (cycle - sb.last_beat_cycle > 4 * tc.symbol_clk()) begin
        tb_error("output stalled before the sink was stopped");
        return;
      end
    end
    sink.starve = 1;
    stop_index = sb.symbol_index;
    sb.allow_gap = 1;
    $display("%s: sink stopped at cycle %0d in symbol %0d (tx %0d)", test_name, cycle,
             sb.symbol_index, sb.to_tx(sb.symbol_index));
    wait_adc(tc.start_adc[resume_tx]);
    sink.starve = 0;
    sb.last_beat_cycle = cycle;
    $display("%s: sink ready again at cycle %0d, ADC sample %0d", test_name, cycle,
             adc_model.sample_count);

    // Drain the FIFO and see six whole symbols
    wait_symbols(8, ok);
    if (!ok) return;
    service_irq(status);
    read_history();
    if (count_events(EventLoss) != 0) tb_error("LOSS while the sink was stopped");
    if (count_events(EventExcluded) != 0)
      $display("%s: %0d EXCLUDED events", test_name, count_events(EventExcluded));
    for (int d = sb.done_index.size() - 6; d < sb.done_index.size(); d++)
      if (sb.done_missing[d] != 0)
        tb_error($sformatf("symbol %0d lost cells after the sink was ready again",
                           sb.done_index[d]));

    // Losses by the rules only, and counted
    check_flow_rules(test_name, lost_cells, lost_symbols);
    $display("%s: %0d cells in %0d symbols lost by the flow-control rules", test_name,
             lost_cells, lost_symbols);
    if (lost_symbols == 0) tb_error("no cell lost, the sink stop had no effect");

    // The sink stopped with the FIFO nearly empty, so the next two symbols to end send their
    // closing beats
    for (int k = 0; k < 2; k++)
      if (sb.find_done((stop_index + k) & 16'hFFFF) < 0)
        tb_error($sformatf("symbol %0d, the %s to end after the sink stopped, sent no closing beat",
                           stop_index + k, k == 0 ? "first" : "second"));
    check_counter(CountOutDropped, lost_cells, "output cells dropped");
    check_counter(CountOutOverflow, lost_symbols, "symbols that lost cells");
    if (!irq_seen[IrqOutOverflow]) tb_error("no OUT_OVERFLOW interrupt");
    mer = sb.measure(0, 0, 0, measured);
    check_closing_beats(test_name);

    // MER of the last six symbols
    error_sum = 0.0;
    power_sum = 0.0;
    foreach (sb.mer_done[i])
      if (sb.mer_done[i] >= sb.done_index.size() - 6) begin
        sb.symbol_error(sb.mer_done[i], sb.mer_tx[i], error, power);
        error_sum += error;
        power_sum += power;
      end
    mer = power_sum > 0.0 ? 10.0 * $log10(power_sum / (error_sum > 0.0 ? error_sum : 1e-30)) : -99.0;
    $display("%s: MER %.2f dB over the last six symbols", test_name, mer);
    if (mer < 12.0) tb_error($sformatf("MER %.2f dB after the sink was ready again", mer));
  endtask
