// Firmware and memory-error tests

  int tps_index[$];
  int tps_value[$];
  int tps_magnitude[$];

  // Pop every TPS FIFO entry
  task automatic drain_tps();
    logic [31:0] entry;
    for (int n = 0; n < 70; n++) begin
      host.read(RegTps, entry);
      if (!entry[31]) break;
      tps_index.push_back(int'(entry[15:0]));
      tps_value.push_back(int'(entry[16]));
      tps_magnitude.push_back(int'(entry[30:17]));
    end
  endtask

  // Per-branch MER estimate against the truth, within 1 dB from 8 dB up and 1.5 dB below
  // (interface specification, BRANCH0_MER) unless a tolerance is given
  task automatic check_branch_mer(int branch, real tolerance_db = -1.0);
    logic [31:0] value;
    real estimate;
    real truth = tc.figure($sformatf("branch_snr_db_%0d", branch));
    if (tolerance_db < 0.0) tolerance_db = truth >= 8.0 ? 1.0 : 1.5;
    host.read(RegBranchBase + 16 * branch, value);
    estimate = 10.0 * $log10((value[15:0] > 0 ? value[15:0] : 1) / 16.0);
    $display("branch: branch %0d MER register %0d = %.2f dB, truth %.2f dB, difference %.2f dB (limit %.1f)",
             branch, value[15:0], estimate, truth, estimate - truth, tolerance_db);
    if (estimate - truth > tolerance_db || truth - estimate > tolerance_db)
      tb_error($sformatf("branch %0d MER estimate %.2f dB, truth %.2f dB", branch, estimate,
                         truth));
  endtask

  // The requirements' bring-up order, then every status a driver reads
  task automatic test_firmware();
    bit ok;
    int measured;
    int lock_index = -1;
    int first_tx;
    int frame_start = -1;
    int compared = 0;
    int wrong = 0;
    int tx;
    int index_of_tx[int];
    int bit_of_tx[int];
    real mer;
    real spacing = tc.carrier_spacing();
    real cfo_tolerance = 0.02;
    real clock_tolerance_ppm = 5.0;
    real mer_tolerance = -1.0;
    real nominal = tc.fs_adc / (2.0 * tc.fs_el);
    real expected_rate;
    real clock_ppm;
    real measured_hz;
    logic [31:0] value;
    void'($value$plusargs("mer_tolerance=%f", mer_tolerance));
    bring_up((1 << tc.branches) - 1);
    wait_lock(40, ok);
    if (!ok) return;

    // Run a whole TPS frame past the first sent symbol, emptying the FIFO as it fills
    read_history();
    foreach (history_event[i]) if (history_event[i] == EventLock && lock_index < 0)
      lock_index = history_symbol[i];
    while (!adc_model.exhausted && sb.symbols_done < 68 + 8) begin
      wait_symbols(8, ok);
      if (!ok) break;
      drain_tps();
    end
    drain_tps();
    mer = sb.measure(1, 0, 0, measured);
    $display("firmware: MER %.2f dB over %0d symbols, %0d TPS entries", mer, measured,
             tps_index.size());

    // Lock history: LOCK carries the index of the first symbol sent
    read_history();
    expect_events('{EventLock}, "firmware");
    if (count_events(EventLoss) != 0) tb_error("LOSS during the run");
    if (sb.done_index.size() == 0) tb_error("no symbol sent");
    else begin
      $display("firmware: LOCK logged at symbol %0d, first symbol sent %0d", lock_index,
               sb.done_index[0]);
      if (lock_index != sb.done_index[0])
        tb_error($sformatf("LOCK carries symbol %0d, the first symbol sent is %0d", lock_index,
                           sb.done_index[0]));
    end

    // Per-branch MER and carrier offset
    for (int b = 0; b < tc.branches; b++) begin
      check_branch_mer(b, mer_tolerance);
      host.read(RegBranchBase + 16 * b + 4, value);
      measured_hz = $signed(value) * tc.fs_adc / 4294967296.0;
      $display("firmware: branch %0d CFO register %0d = %.1f Hz, truth %.1f Hz, error %.4f carriers (limit %.3f)",
               b, $signed(value), measured_hz, tc.cfo_hz, (measured_hz - tc.cfo_hz) / spacing,
               cfo_tolerance);
      if ((measured_hz - tc.cfo_hz) / spacing > cfo_tolerance ||
          (tc.cfo_hz - measured_hz) / spacing > cfo_tolerance)
        tb_error($sformatf("branch %0d carrier offset %.1f Hz, truth %.1f Hz", b, measured_hz,
                           tc.cfo_hz));
    end

    // Clock offset: the rate word falls by the transmitter's relative clock offset
    host.read(RegClockOffset, value);
    expected_rate = -nominal * (tc.sfo_ppm * 1.0e-6) / (1.0 + tc.sfo_ppm * 1.0e-6) * 1073741824.0;
    clock_ppm = -$signed(value) / 1073741824.0 / nominal * 1.0e6;
    $display("firmware: CLOCK_OFFSET %0d (%.1f ppm), expected %.0f (%.1f ppm), limit %.1f ppm",
             $signed(value), clock_ppm, expected_rate, tc.sfo_ppm, clock_tolerance_ppm);
    if (clock_ppm - tc.sfo_ppm > clock_tolerance_ppm || tc.sfo_ppm - clock_ppm > clock_tolerance_ppm)
      tb_error($sformatf("clock offset %.1f ppm, truth %.1f ppm", clock_ppm, tc.sfo_ppm));

    // TPS bits of a whole frame of sent symbols
    foreach (tps_index[i]) begin
      tx = sb.to_tx(tps_index[i]);
      if (tx < 0 || tx >= tc.n_symbols) continue;
      index_of_tx[tx] = tps_index[i];
      bit_of_tx[tx] = tps_value[i];
    end
    first_tx = sb.done_index.size() ? sb.to_tx(sb.done_index[0]) : tc.n_symbols;
    for (int t = first_tx; t + 67 < tc.n_symbols && frame_start < 0; t++) begin
      ok = 1;
      for (int n = 0; n < 68; n++) if (!bit_of_tx.exists(t + n)) ok = 0;
      if (ok) frame_start = t;
    end
    if (frame_start < 0) begin
      tb_error("no 68 consecutive sent symbols with TPS entries");
      return;
    end
    for (int t = frame_start; t < frame_start + 68; t++) begin
      // The frame's first symbol restarts the differential chain, so it carries no decision
      if ((t + tc.first_symbol) % 68 == 0) continue;
      compared++;
      if (bit_of_tx[t] != tc.tps_bit[t]) begin
        wrong++;
        $display("tps: symbol %0d (tx %0d) bit %0d, sent %0d", index_of_tx[t], t, bit_of_tx[t],
                 tc.tps_bit[t]);
      end
    end
    $display("firmware: TPS of transmitted symbols %0d to %0d: %0d bits compared, %0d wrong",
             frame_start, frame_start + 67, compared, wrong);
    if (wrong != 0) tb_error($sformatf("%0d of %0d TPS bits wrong", wrong, compared));
  endtask

  // Bit errors flipped into delay-line words just after they are written
  task automatic test_secded();
    bit ok;
    int measured;
    int singles = 0;
    int doubles = 0;
    int carrier;
    int first_bit;
    int second_bit;
    int erased_found = 0;
    int match;
    int kinds[5] = '{1, 2, 1, 2, 1};
    int flip_carrier[$];
    int flip_kind[$];
    longint flip_cycle[$];
    bit pilot[];
    real mer;
    real di;
    real dq;
    longint give_up;
    longint period = tc.symbol_clk();
    logic [31:0] status;
    bring_up(1);
    wait_lock(40, ok);
    if (!ok) return;
    wait_symbols(2, ok);
    if (!ok) return;

    // Carriers that are data cells in every pilot phase
    pilot = new[tc.k_active];
    foreach (tc.cp_2k[i]) if (tc.mode == "2k") pilot[tc.cp_2k[i]] = 1;
    foreach (tc.tps_2k[i]) if (tc.mode == "2k") pilot[tc.tps_2k[i]] = 1;
    foreach (tc.cp_8k[i]) if (tc.mode == "8k") pilot[tc.cp_8k[i]] = 1;
    foreach (tc.tps_8k[i]) if (tc.mode == "8k") pilot[tc.tps_8k[i]] = 1;

    // Arm one flip at a time, each in its own symbol
    foreach (kinds[n]) begin
      do carrier = $urandom_range(tc.k_active - 2, 1);
      while (pilot[carrier] || carrier % 3 == 0 || carrier >= 2048);
      first_bit = $urandom_range(38, 0);
      do second_bit = $urandom_range(38, 0);
      while (second_bit == first_bit);
      ram_arm_address = carrier;
      ram_arm_mask = 64'h1 << first_bit;
      if (kinds[n] == 2) ram_arm_mask |= 64'h1 << second_bit;
      ram_arm_pattern = "u_delay_line";
      give_up = cycle + 2 * period;
      while (ram_arm_pattern != "" && cycle < give_up) @(posedge clk);
      if (ram_arm_pattern != "") begin
        ram_arm_pattern = "";
        tb_error($sformatf("no delay-line write at carrier %0d within two symbols", carrier));
        return;
      end
      flip_carrier.push_back(carrier);
      flip_kind.push_back(kinds[n]);
      flip_cycle.push_back(cycle);
      if (kinds[n] == 1) singles++;
      else doubles++;
      $display("secded: %s error at carrier %0d, bits %0d%s, cycle %0d",
               kinds[n] == 1 ? "single" : "double", carrier, first_bit,
               kinds[n] == 2 ? $sformatf(" and %0d", second_bit) : "", cycle);
      wait_cycles(period + period / 2);
    end

    // Let the corrupted symbols leave
    wait_symbols(10, ok);
    service_irq(status);
    mer = sb.measure(1, 0, 0, measured);
    $display("secded: MER %.2f dB over %0d symbols", mer, measured);
    check_counter(CountSecdedCorrected, singles, "SECDED corrected");
    check_counter(CountSecdedUncorrectable, doubles, "SECDED uncorrectable");
    if (!irq_seen[IrqSecded]) tb_error("no SECDED interrupt");

    // Erased cells are exactly the double errors, seven to ten symbols after the flip
    foreach (sb.done_index[d]) begin
      if (sb.done_erased[d] == 0) continue;
      for (int n = sb.done_first[d]; n < sb.done_first[d] + sb.done_count[d]; n++) begin
        if (!(sb.cell_flags[n] & FlagErasure)) continue;
        erased_found++;
        match = -1;
        foreach (flip_carrier[f])
          if (flip_kind[f] == 2 && flip_carrier[f] == sb.cell_carrier[n] &&
              sb.done_start_cycle[d] > flip_cycle[f] + 5 * period &&
              sb.done_start_cycle[d] < flip_cycle[f] + 11 * period)
            match = f;
        $display("secded: erased cell symbol %0d carrier %0d, CSI %0d%s", sb.done_index[d],
                 sb.cell_carrier[n], sb.cell_csi[n], match < 0 ? ", no double error there" : "");
        if (match < 0)
          tb_error($sformatf("symbol %0d carrier %0d erased without a double error",
                             sb.done_index[d], sb.cell_carrier[n]));
      end
    end
    if (erased_found != doubles)
      tb_error($sformatf("%0d erased cells for %0d double errors", erased_found, doubles));

    // Single errors leave their cells intact
    foreach (flip_carrier[f]) begin
      if (flip_kind[f] != 1) continue;
      foreach (sb.done_index[d]) begin
        if (sb.done_start_cycle[d] <= flip_cycle[f] + 5 * period ||
            sb.done_start_cycle[d] >= flip_cycle[f] + 11 * period)
          continue;
        for (int n = sb.done_first[d]; n < sb.done_first[d] + sb.done_count[d]; n++)
          if (sb.cell_carrier[n] == flip_carrier[f]) begin
            di = sb.cell_i[n] / 4096.0 - tc.tx_i[tc.tx_offset[sb.to_tx(sb.done_index[d])] + flip_carrier[f]] / 4096.0;
            dq = sb.cell_q[n] / 4096.0 - tc.tx_q[tc.tx_offset[sb.to_tx(sb.done_index[d])] + flip_carrier[f]] / 4096.0;
            if (sb.cell_flags[n] & FlagErasure)
              tb_error($sformatf("symbol %0d carrier %0d erased by a single error",
                                 sb.done_index[d], flip_carrier[f]));
            else if (di * di + dq * dq > 0.1)
              tb_error($sformatf("symbol %0d carrier %0d is %.3f from the cell sent after a single error",
                                 sb.done_index[d], flip_carrier[f], $sqrt(di * di + dq * dq)));
          end
      end
    end
    if (count_events(EventLoss) != 0) tb_error("LOSS during the SECDED test");
  endtask

  // Arm one flip of the next delay-line word written at a carrier, and wait for it
  task automatic flip_next_write(int carrier, logic [63:0] mask, longint limit, output int ram_id);
    int flips = ram_flip_id.size();
    ram_id = -1;
    ram_arm_address = carrier;
    ram_arm_mask = mask;
    ram_arm_pattern = "u_delay_line";
    while (ram_arm_pattern != "" && cycle < limit) @(posedge clk);
    if (ram_arm_pattern != "") begin
      ram_arm_pattern = "";
      return;
    end
    if (ram_flip_id.size() > flips) ram_id = ram_flip_id[$];
  endtask

  // Uncorrectable delay-line words beside valid branches. An erased contribution leaves the
  // other branches' sum, so the cell keeps its value and a smaller non-zero CSI, and only a
  // cell that every branch lost carries ERASURE.
  task automatic test_secded_multi();
    bit ok;
    int measured;
    int ram_id;
    int carrier;
    int first_bit;
    int second_bit;
    int doubles = 0;
    int singles = 0;
    int hits;
    int reduced;
    int erased;
    int kinds[5] = '{2, 1, 2, 2, 4};
    int flip_carrier[$];
    int flip_kind[$];
    int group_rams[$];
    longint flip_cycle[$];
    longint group_first;
    longint period = tc.symbol_clk();
    bit pilot[];
    real mer;
    real di;
    real dq;
    real others;
    real ratio;
    int other_count;
    int tx;
    logic [31:0] status;
    logic [63:0] mask;
    bring_up((1 << tc.branches) - 1);
    wait_lock(40, ok);
    if (!ok) return;
    wait_symbols(2, ok);
    if (!ok) return;

    // Carriers that are data cells in every pilot phase
    pilot = new[tc.k_active];
    foreach (tc.cp_2k[i]) pilot[tc.cp_2k[i]] = 1;
    foreach (tc.tps_2k[i]) pilot[tc.tps_2k[i]] = 1;

    // Kinds: 1 single-bit error in one branch, 2 double error in one branch, 4 double errors
    // in every branch's word of one carrier and symbol
    foreach (kinds[n]) begin
      do carrier = $urandom_range(tc.k_active - 2, 1);
      while (pilot[carrier] || carrier % 3 == 0);

      // Find the gap between two symbols' bursts of writes with a flip of no bits
      flip_next_write(carrier, 64'h0, cycle + 2 * period, ram_id);
      if (ram_id < 0) begin
        tb_error($sformatf("no delay-line write at carrier %0d within two symbols", carrier));
        return;
      end
      wait_cycles(period / 2);

      // Flip the next writes of that carrier, one branch or all of them
      group_first = cycle;
      group_rams.delete();
      for (int b = 0; b < (kinds[n] == 4 ? tc.branches : 1); b++) begin
        first_bit = $urandom_range(38, 0);
        do second_bit = $urandom_range(38, 0);
        while (second_bit == first_bit);
        mask = 64'h1 << first_bit;
        if (kinds[n] != 1) mask |= 64'h1 << second_bit;
        flip_next_write(carrier, mask, cycle + 2 * period, ram_id);
        if (ram_id < 0) begin
          tb_error($sformatf("no delay-line write at carrier %0d within two symbols", carrier));
          return;
        end
        group_rams.push_back(ram_id);
        if (kinds[n] == 1) singles++;
        else doubles++;
      end
      if (kinds[n] == 4) begin
        // Every branch's word of one symbol, so four RAMs within a quarter period
        foreach (group_rams[i])
          for (int j = 0; j < i; j++)
            if (group_rams[i] == group_rams[j])
              tb_error($sformatf("flips %0d and %0d hit the same RAM", j, i));
        if (ram_flip_time[ram_flip_time.size()-1] - ram_flip_time[ram_flip_time.size()-tc.branches]
            > 0.25 * period * 2.0 * 1.389)
          tb_error("the flips of every branch did not land in one symbol");
      end
      flip_carrier.push_back(carrier);
      flip_kind.push_back(kinds[n]);
      flip_cycle.push_back(group_first);
      $display("secded_multi: %s at carrier %0d from cycle %0d (RAM %s)",
               kinds[n] == 1 ? "single-bit error in one branch" :
               kinds[n] == 2 ? "double error in one branch" : "double errors in every branch",
               carrier, group_first, ram_names[ram_id]);
      wait_cycles(period);
    end

    // Let the corrupted symbols leave
    wait_symbols(10, ok);
    service_irq(status);
    mer = sb.measure(1, 0, 0, measured);
    $display("secded_multi: MER %.2f dB over %0d symbols", mer, measured);
    check_counter(CountSecdedCorrected, singles, "SECDED corrected");
    check_counter(CountSecdedUncorrectable, doubles, "SECDED uncorrectable");
    if (!irq_seen[IrqSecded]) tb_error("no SECDED interrupt");

    // Only the carrier that every branch lost is erased
    foreach (sb.done_index[d])
      for (int n = sb.done_first[d]; n < sb.done_first[d] + sb.done_count[d]; n++) begin
        if (!(sb.cell_flags[n] & FlagErasure)) continue;
        hits = 0;
        foreach (flip_carrier[f])
          if (flip_kind[f] == 4 && flip_carrier[f] == sb.cell_carrier[n] &&
              sb.done_start_cycle[d] > flip_cycle[f] + 5 * period &&
              sb.done_start_cycle[d] < flip_cycle[f] + 11 * period)
            hits++;
        $display("secded_multi: erased cell symbol %0d carrier %0d", sb.done_index[d],
                 sb.cell_carrier[n]);
        if (hits == 0)
          tb_error($sformatf("symbol %0d carrier %0d erased, but a branch still had its word",
                             sb.done_index[d], sb.cell_carrier[n]));
      end

    // Each flipped carrier in the symbols that can read the flipped words. Exactly one of
    // them reads them, and a lost branch of four equal ones leaves three quarters of the CSI.
    foreach (flip_carrier[f]) begin
      reduced = 0;
      erased = 0;
      foreach (sb.done_index[d]) begin
        if (sb.done_start_cycle[d] <= flip_cycle[f] + 5 * period ||
            sb.done_start_cycle[d] >= flip_cycle[f] + 11 * period)
          continue;
        others = 0.0;
        other_count = 0;
        for (int n = sb.done_first[d]; n < sb.done_first[d] + sb.done_count[d]; n++)
          if (sb.cell_carrier[n] != flip_carrier[f]) begin
            others += sb.cell_csi[n];
            other_count++;
          end
        for (int n = sb.done_first[d]; n < sb.done_first[d] + sb.done_count[d]; n++) begin
          if (sb.cell_carrier[n] != flip_carrier[f]) continue;
          tx = sb.to_tx(sb.done_index[d]);
          di = sb.cell_i[n] / 4096.0 - tc.tx_i[tc.tx_offset[tx] + flip_carrier[f]] / 4096.0;
          dq = sb.cell_q[n] / 4096.0 - tc.tx_q[tc.tx_offset[tx] + flip_carrier[f]] / 4096.0;
          ratio = other_count > 0 && others > 0.0 ? sb.cell_csi[n] / (others / other_count) : 0.0;
          $display("secded_multi: symbol %0d carrier %0d (kind %0d): CSI %0d, %.2f of the symbol's mean, error %.3f, flags %0d",
                   sb.done_index[d], flip_carrier[f], flip_kind[f], sb.cell_csi[n], ratio,
                   $sqrt(di * di + dq * dq), sb.cell_flags[n]);
          if (sb.cell_csi[n] == 0) begin
            erased++;
            continue;
          end
          if (di * di + dq * dq > 0.1)
            tb_error($sformatf("symbol %0d carrier %0d is %.3f from the cell sent",
                               sb.done_index[d], flip_carrier[f], $sqrt(di * di + dq * dq)));
          if (ratio < 0.60)
            tb_error($sformatf("symbol %0d carrier %0d: CSI %.2f of the mean, below three branches' share",
                               sb.done_index[d], flip_carrier[f], ratio));
          else if (ratio < 0.90) reduced++;
        end
      end
      $display("secded_multi: carrier %0d (kind %0d): %0d cells with reduced CSI, %0d erased",
               flip_carrier[f], flip_kind[f], reduced, erased);
      case (flip_kind[f])
        1:
        if (reduced != 0 || erased != 0)
          tb_error($sformatf("carrier %0d: a corrected error reduced %0d and erased %0d cells",
                             flip_carrier[f], reduced, erased));
        2: begin
          if (erased != 0)
            tb_error($sformatf("carrier %0d erased, though three branches contributed",
                               flip_carrier[f]));
          if (reduced != 1)
            tb_error($sformatf("carrier %0d: %0d cells lost one branch's share of CSI, expected 1",
                               flip_carrier[f], reduced));
        end
        default:
        if (erased != 1 || reduced != 0)
          tb_error($sformatf("carrier %0d: %0d cells erased and %0d reduced, expected one erased",
                             flip_carrier[f], erased, reduced));
      endcase
    end
    read_history();
    if (count_events(EventLoss) != 0) tb_error("LOSS during the SECDED test");
  endtask

  // TPS FIFO left unread while LOCKED: once 64 entries are held, every new entry is
  // discarded and counted, and the held ones are the oldest
  task automatic test_tps_overflow();
    bit ok;
    int measured;
    int held[$];
    int held_bit[$];
    int next_index = -1;
    int discarded;
    int tx;
    int wrong = 0;
    int compared = 0;
    real mer;
    longint limit;
    logic [31:0] status;
    logic [31:0] entry;
    logic [31:0] value;
    bring_up(1);
    wait_lock(40, ok);
    if (!ok) return;

    // Empty the FIFO and clear the count, so that every entry from here on is from LOCKED
    for (int n = 0; n < 70; n++) begin
      host.read(RegTps, entry);
      if (!entry[31]) break;
    end
    host.write(counter_address(CountTpsOverflow), 0);
    host.write(RegIrqStatus, 1 << IrqTpsOverflow);
    irq_seen = 0;
    $display("tps_overflow: FIFO emptied at cycle %0d, now left unread", cycle);

    // Wait for the overflow interrupt, then a few symbols more
    limit = cycle + 72 * tc.symbol_clk();
    status = 0;
    while (!status[IrqTpsOverflow] && cycle < limit) begin
      wait_symbols(1, ok);
      if (!ok) return;
      if (irq === 1'b1) service_irq(status);
    end
    if (!status[IrqTpsOverflow]) begin
      tb_error("no TPS_OVERFLOW interrupt within 72 symbols of the FIFO left unread");
      return;
    end
    $display("tps_overflow: TPS_OVERFLOW at cycle %0d", cycle);
    wait_symbols(3, ok);
    if (!ok) return;
    host.check(RegTpsLevel, 64, 32'h7F, "TPS_LEVEL with the FIFO full");

    // Pop the held entries: 64 consecutive symbols, then empty
    for (int n = 0; n < 66; n++) begin
      host.read(RegTps, entry);
      if (!entry[31]) break;
      held.push_back(int'(entry[15:0]));
      held_bit.push_back(int'(entry[16]));
    end
    host.read(counter_address(CountTpsOverflow), value);
    discarded = int'(value[15:0]);
    $display("tps_overflow: %0d entries held, symbols %0d to %0d, COUNT13 %0d", held.size(),
             held.size() ? held[0] : -1, held.size() ? held[$] : -1, discarded);
    if (held.size() != 64) tb_error($sformatf("%0d entries popped from a full FIFO", held.size()));
    foreach (held[i])
      if (i > 0 && held[i] != ((held[i-1] + 1) & 16'hFFFF))
        tb_error($sformatf("held entry %0d is symbol %0d after symbol %0d", i, held[i],
                           held[i-1]));
    host.check(RegTpsLevel, 0, 32'h7F, "TPS_LEVEL after the FIFO was emptied");
    if (discarded < 3) tb_error($sformatf("COUNT13 is %0d after at least three full symbols", discarded));

    // The next entry kept follows the discarded ones
    limit = cycle + 3 * tc.symbol_clk();
    entry = 0;
    while (!entry[31] && cycle < limit) begin
      wait_cycles(tc.symbol_clk() / 8);
      host.read(RegTps, entry);
    end
    if (!entry[31]) tb_error("no TPS entry within three symbols of emptying the FIFO");
    else if (held.size() != 0) begin
      next_index = int'(entry[15:0]);
      $display("tps_overflow: next entry symbol %0d, so %0d discarded", next_index,
               ((next_index - held[$] - 1) & 16'hFFFF));
      if (((next_index - held[$] - 1) & 16'hFFFF) != discarded)
        tb_error($sformatf("entries from symbol %0d to %0d are missing, but COUNT13 is %0d",
                           held[$] + 1, next_index - 1, discarded));
    end
    if (!irq_seen[IrqTpsOverflow]) tb_error("TPS_OVERFLOW interrupt not seen");

    // The held decisions are the bits sent
    mer = sb.measure(0, 0, 0, measured);
    foreach (held[i]) begin
      tx = sb.to_tx(held[i]);
      if (tx <= 0 || tx >= tc.n_symbols || (tx + tc.first_symbol) % 68 == 0) continue;
      compared++;
      if (held_bit[i] != tc.tps_bit[tx]) wrong++;
    end
    $display("tps_overflow: %0d held decisions compared, %0d wrong, MER %.2f dB", compared,
             wrong, mer);
    if (compared < 32) tb_error($sformatf("only %0d held TPS decisions to compare", compared));
    if (wrong != 0) tb_error($sformatf("%0d of %0d held TPS decisions wrong", wrong, compared));
    read_history();
    if (count_events(EventLoss) != 0) tb_error("LOSS while the TPS FIFO was full");
  endtask
