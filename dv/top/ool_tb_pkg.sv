// Top-level testbench package

package ool_tb_pkg;

  // Register offsets
  localparam int RegId = 'h000;
  localparam int RegCtrl = 'h004;
  localparam int RegStatus = 'h008;
  localparam int RegBranchEn = 'h00C;
  localparam int RegForce = 'h010;
  localparam int RegSpCfg = 'h014;
  localparam int RegLfsr = 'h018;
  localparam int RegTableCount = 'h01C;
  localparam int RegAdcRate = 'h020;
  localparam int RegElRate = 'h024;
  localparam int RegIfFreq = 'h028;
  localparam int RegAgc = 'h02C;
  localparam int RegImpulse = 'h030;
  localparam int RegLockCfg = 'h034;
  localparam int RegQuality = 'h038;
  localparam int RegAcqCfg = 'h03C;
  localparam int RegWindow = 'h040;
  localparam int RegCascDeadline = 'h044;
  localparam int RegLoopCarrier = 'h048;
  localparam int RegLoopClock = 'h04C;
  localparam int RegDoppler = 'h050;
  localparam int RegOutHwm = 'h054;
  localparam int RegBreakTimeout = 'h058;
  localparam int RegIrqStatus = 'h060;
  localparam int RegIrqEnable = 'h064;
  localparam int RegSymbol = 'h068;
  localparam int RegDetect = 'h06C;
  localparam int RegClockOffset = 'h070;
  localparam int RegDopplerEst = 'h078;
  localparam int RegBranchBase = 'h080;
  localparam int RegCountBase = 'h0C0;
  localparam int RegHistory = 'h100;
  localparam int RegHistoryLevel = 'h104;
  localparam int RegTps = 'h108;
  localparam int RegTpsLevel = 'h10C;
  localparam int RegCp2k = 'h400;
  localparam int RegCp8k = 'h500;
  localparam int RegTps2k = 'h800;
  localparam int RegTps8k = 'h880;
  localparam int RegFir = 'hA00;

  localparam logic [31:0] IdValue = 32'h4F4F_0100;

  // CTRL and STATUS fields
  localparam logic [31:0] CtrlGo = 32'h1;
  localparam logic [31:0] CtrlAbort = 32'h2;
  localparam logic [31:0] CtrlCommit = 32'h4;
  localparam logic [31:0] StatusCfgErr = 32'h8;
  localparam logic [31:0] StatusCommitPending = 32'h10;
  localparam logic [31:0] StatusStepsReady = 32'h200;
  localparam int StatusModeBit = 5;
  localparam int StatusInterpBit = 8;

  // FORCE fields
  localparam logic [31:0] ForceModeEn = 32'h1;
  localparam logic [31:0] ForceGuardEn = 32'h4;
  localparam int ForceGuardShift = 3;
  localparam logic [31:0] ForceInterpEn = 32'h20;
  localparam logic [31:0] ForceInterp = 32'h40;

  // Output flags in TDATA[63:61]
  localparam int FlagImpulse = 1;
  localparam int FlagErasure = 2;
  localparam int FlagCascade = 4;

  localparam int StateIdle = 0;
  localparam int StateAcquire = 1;
  localparam int StateTrack = 2;
  localparam int StateLocked = 3;
  localparam int StateDrain = 4;

  // Interrupt bits
  localparam int IrqLock = 0;
  localparam int IrqLoss = 1;
  localparam int IrqExcluded = 2;
  localparam int IrqReadmitted = 3;
  localparam int IrqCascDrop = 4;
  localparam int IrqOutOverflow = 5;
  localparam int IrqSecded = 6;
  localparam int IrqImpulse = 7;
  localparam int IrqTpsOverflow = 8;

  // Lock history events
  localparam int EventLock = 1;
  localparam int EventLoss = 2;
  localparam int EventExcluded = 3;
  localparam int EventRecovering = 4;
  localparam int EventReadmitted = 5;
  localparam int EventModeChange = 6;
  localparam int EventSampleBreak = 7;
  localparam int EventDrainDone = 8;
  localparam int EventAcqFail = 9;

  // Counters
  localparam int CountLock = 0;
  localparam int CountLoss = 1;
  localparam int CountExcluded = 2;
  localparam int CountReadmitted = 3;
  localparam int CountCascCrc = 4;
  localparam int CountCascLate = 5;
  localparam int CountCascIndex = 6;
  localparam int CountCascIncomplete = 7;
  localparam int CountOutDropped = 8;
  localparam int CountSecdedCorrected = 9;
  localparam int CountSecdedUncorrectable = 10;
  localparam int CountSampleBreak = 12;
  localparam int CountTpsOverflow = 13;
  localparam int CountOutOverflow = 14;
  localparam int CountCascDuplicate = 15;
  localparam int CountCascTxOverflow = 16;
  localparam int CountNumber = 17;
  localparam int RegCounter16 = 'h110;

  // Counters 0 to 15 sit in one block, counter 16 after the TPS registers
  function automatic int counter_address(int index);
    return index < 16 ? 'h0C0 + 4 * index : RegCounter16 + 4 * (index - 16);
  endfunction

  // Signal constants
  localparam int SpSpacing = 12;
  localparam int SpStep = 3;
  localparam real ClkHz = 360.0e6;

  // Error reporting
  int error_count = 0;
  int error_limit = 30;
  string first_error = "";

  function automatic void tb_error(string message);
    error_count++;
    if (first_error == "") first_error = message;
    if (error_count <= error_limit) $error("%0t: %s", $time, message);
  endfunction

  // Delay-line RAM hooks: each bound hook registers its hierarchical name, and a test arms
  // one of them to flip bits of the next word written at an address
  string ram_names[$];
  string ram_arm_pattern = "";
  int ram_arm_address;
  logic [63:0] ram_arm_mask;
  longint ram_flip_time[$];
  int ram_flip_id[$];
  int ram_flip_address[$];
  logic [63:0] ram_flip_mask[$];

  function automatic bit text_has(string text, string part);
    for (int i = 0; i + part.len() <= text.len(); i++)
      if (text.substr(i, i + part.len() - 1) == part) return 1;
    return 0;
  endfunction

  function automatic int register_ram(string name);
    ram_names.push_back(name);
    return ram_names.size() - 1;
  endfunction

  function automatic int guard_code(int guard_den);
    case (guard_den)
      32: return 0;
      16: return 1;
      8: return 2;
      default: return 3;
    endcase
  endfunction

  function automatic string event_name(int code);
    case (code)
      EventLock: return "LOCK";
      EventLoss: return "LOSS";
      EventExcluded: return "EXCLUDED";
      EventRecovering: return "RECOVERING";
      EventReadmitted: return "READMITTED";
      EventModeChange: return "MODE_CHANGE";
      EventSampleBreak: return "SAMPLE_BREAK";
      EventDrainDone: return "DRAIN_DONE";
      EventAcqFail: return "ACQUISITION_FAIL";
      default: return $sformatf("EVENT%0d", code);
    endcase
  endfunction

  // One register of the map, for the access tests
  class ool_reg_desc;
    int addr;
    string name;
    bit writable;
    logic [31:0] reset_value;
    logic [31:0] mask;
    function new(int addr, string name, bit writable, logic [31:0] reset_value,
                 logic [31:0] mask);
      this.addr = addr;
      this.name = name;
      this.writable = writable;
      this.reset_value = reset_value;
      this.mask = mask;
    endfunction
  endclass

  function automatic void add_register(ref ool_reg_desc regs[$], input int addr, input string name,
                                       input bit writable, input logic [31:0] reset_value,
                                       input logic [31:0] mask);
    ool_reg_desc desc = new(addr, name, writable, reset_value, mask);
    regs.push_back(desc);
  endfunction

  // Build the plain registers with their reset values and writable bits
  function automatic void register_map(int branches, ref ool_reg_desc regs[$]);
    logic [31:0] branch_mask = (32'h1 << branches) - 1;
    regs.delete();
    add_register(regs, RegId, "ID", 0, IdValue, 32'hFFFF_FFFF);
    add_register(regs, RegCtrl, "CTRL", 1, 32'h0, 32'h0000_0300);
    add_register(regs, RegBranchEn, "BRANCH_EN", 1, branch_mask, branch_mask);
    add_register(regs, RegForce, "FORCE", 1, 32'h0, 32'h0000_03FF);
    add_register(regs, RegSpCfg, "SP_CFG", 1, 32'h0000_030C, 32'h0000_FFFF);
    add_register(regs, RegLfsr, "LFSR", 1, 32'h0, 32'h07FF_07FF);
    add_register(regs, RegTableCount, "TABLE_COUNT", 1, 32'h0, 32'hFFFF_FFFF);
    add_register(regs, RegAdcRate, "ADC_RATE", 1, 32'd20368500, 32'hFFFF_FFFF);
    add_register(regs, RegElRate, "EL_RATE", 1, 32'd9142857, 32'hFFFF_FFFF);
    add_register(regs, RegIfFreq, "IF_FREQ", 1, 32'd4570000, 32'hFFFF_FFFF);
    add_register(regs, RegAgc, "AGC", 1, 32'h0401_0168, 32'h0FFF_FFFF);
    add_register(regs, RegImpulse, "IMPULSE", 1, 32'h0000_0316, 32'h0000_0F1F);
    add_register(regs, RegLockCfg, "LOCK_CFG", 1, 32'h0001_0042, 32'h003F_FFFF);
    add_register(regs, RegQuality, "QUALITY", 1, 32'h0040_0060, 32'hFFFF_00FF);
    add_register(regs, RegAcqCfg, "ACQ_CFG", 1, 32'h0000_0008, 32'h0000_00FF);
    add_register(regs, RegWindow, "WINDOW", 1, 32'h0000_2010, 32'h0000_FFFF);
    add_register(regs, RegCascDeadline, "CASC_DEADLINE", 1, 32'd40000, 32'h00FF_FFFF);
    add_register(regs, RegLoopCarrier, "LOOP_CARRIER", 1, 32'h0000_0804, 32'h0000_FFFF);
    add_register(regs, RegLoopClock, "LOOP_CLOCK", 1, 32'h0000_0703, 32'h0000_FFFF);
    add_register(regs, RegDoppler, "DOPPLER", 1, 32'h0000_3040, 32'h0000_FFFF);
    add_register(regs, RegOutHwm, "OUT_HWM", 1, 32'd384, 32'h0000_03FF);
    add_register(regs, RegBreakTimeout, "BREAK_TIMEOUT", 1, 32'd2048, 32'h00FF_FFFF);
    add_register(regs, RegIrqStatus, "IRQ_STATUS", 0, 32'h0, 32'h0000_01FF);
    add_register(regs, RegIrqEnable, "IRQ_ENABLE", 1, 32'h0, 32'h0000_01FF);
    add_register(regs, RegSymbol, "SYMBOL", 0, 32'h0, 32'h0000_FFFF);
    add_register(regs, RegDopplerEst, "DOPPLER_EST", 0, 32'h0, 32'h0000_FFFF);
    add_register(regs, RegHistory, "HISTORY", 0, 32'h0, 32'hFFFF_FFFF);
    add_register(regs, RegHistoryLevel, "HISTORY_LEVEL", 0, 32'h0, 32'h0000_003F);
    add_register(regs, RegTps, "TPS", 0, 32'h0, 32'hFFFF_FFFF);
    add_register(regs, RegTpsLevel, "TPS_LEVEL", 0, 32'h0, 32'h0000_007F);
  endfunction

  // Read-only registers that a write must refuse
  function automatic void read_only_addresses(int branches, ref int addrs[$]);
    addrs = '{RegId, RegStatus, RegSymbol, RegDetect, RegClockOffset, RegDopplerEst, RegHistory,
              RegHistoryLevel, RegTps, RegTpsLevel};
    for (int b = 0; b < branches; b++)
      for (int r = 0; r < 4; r++) addrs.push_back(RegBranchBase + 16 * b + 4 * r);
  endfunction

  // Generator case: metadata, truth, tables and transmitted cells
  class ool_case;
    string name;
    string folder;
    string table_folder;
    bit loaded;
    string mode = "2k";
    int n_fft = 2048;
    int k_active = 1705;
    int guard_den = 4;
    int branches = 1;
    int n_symbols;
    int n_adc;
    int lead_in;
    int first_symbol;
    real fs_adc = 20.3685e6;
    real fs_el = 64.0e6 / 7.0;
    real if_hz = 4.57e6;
    real cfo_hz;
    real sfo_ppm;
    real snr_db[$];
    string channel = "awgn";
    real doppler_hz;
    real path_delay;
    real path_gain_db;
    real start_adc[$];
    int alive_mask[$];
    int tps_bit[$];
    int cp_2k[$];
    int cp_8k[$];
    int tps_2k[$];
    int tps_8k[$];
    int poly;
    int seed;
    int dropout_branch[$];
    int dropout_first[$];
    int dropout_count[$];
    string events[$];
    real model_mer;
    bit have_model;
    real model_fixed_mer;
    bit have_fixed;
    shortint tx_i[];
    shortint tx_q[];

    // Symbol modes: every symbol is 8K before switch_at and 2K from it, when it is set
    int switch_at = -1;
    bit mixed;
    int tx_offset[];
    bit tx_8k[];

    // Data carriers per pilot phase of the case's first mode, and of each mode
    int data_list[4][$];
    int data_list_2k[4][$];
    int data_list_8k[4][$];

    // Data carriers of other 2K lists that a test commits while locked (list 2 below)
    int data_list_alt[4][$];
    bit have_alt;

    // Impulse train and its bursts, each with its first ADC sample, width and branch mask
    int impulse_first = -1;
    real impulse_period_us;
    real impulse_width_us;
    int impulse_count;
    int burst_adc[$];
    int burst_width[$];
    int burst_mask[$];
    int burst_symbol[$];
    bit burst_straddle[$];

    // Branches that die in mid-symbol: branch, symbol and fraction, symbol lengths (-1 to the end)
    int die_branch[$];
    real die_at[$];
    int die_count[$];

    // Extra figures from the case's own truth script, as name value lines
    string figure_names[$];
    real figure_values[$];

    virtual function bit read_ints(string path, ref int values[$]);
      int fd;
      int value;
      values.delete();
      fd = $fopen(path, "r");
      if (fd == 0) begin
        tb_error($sformatf("cannot open %s", path));
        return 0;
      end
      while ($fscanf(fd, "%d", value) == 1) values.push_back(value);
      $fclose(fd);
      return 1;
    endfunction

    // Read the committed tables
    virtual function void load_tables(string table_folder);
      int fd;
      this.table_folder = table_folder;
      void'(read_ints({table_folder, "/cp_2k.txt"}, cp_2k));
      void'(read_ints({table_folder, "/cp_8k.txt"}, cp_8k));
      void'(read_ints({table_folder, "/tps_2k.txt"}, tps_2k));
      void'(read_ints({table_folder, "/tps_8k.txt"}, tps_8k));
      fd = $fopen({table_folder, "/lfsr.txt"}, "r");
      if (fd == 0 || $fscanf(fd, "%h %h", poly, seed) != 2) tb_error("cannot read lfsr.txt");
      if (fd != 0) $fclose(fd);
      $display("case: tables CP %0d/%0d TPS %0d/%0d, LFSR poly %03h seed %03h", cp_2k.size(),
               cp_8k.size(), tps_2k.size(), tps_8k.size(), poly, seed);
    endfunction

    // Classify the carriers of one mode for each pilot phase
    virtual function void build_mode_lists(bit is_8k);
      bit pilot[];
      int cp[$];
      int tps[$];
      int k_mode = is_8k ? 6817 : 1705;
      cp = is_8k ? cp_8k : cp_2k;
      tps = is_8k ? tps_8k : tps_2k;
      pilot = new[k_mode];
      foreach (cp[i]) if (cp[i] < k_mode) pilot[cp[i]] = 1;
      foreach (tps[i]) if (tps[i] < k_mode) pilot[tps[i]] = 1;
      for (int phase = 0; phase < 4; phase++) begin
        if (is_8k) data_list_8k[phase].delete();
        else data_list_2k[phase].delete();
        for (int k = 0; k < k_mode; k++)
          if (!pilot[k] && (k % SpSpacing) != SpStep * phase) begin
            if (is_8k) data_list_8k[phase].push_back(k);
            else data_list_2k[phase].push_back(k);
          end
      end
    endfunction

    virtual function void build_data_lists();
      build_mode_lists(0);
      build_mode_lists(1);
      for (int phase = 0; phase < 4; phase++)
        data_list[phase] = (mode == "8k") ? data_list_8k[phase] : data_list_2k[phase];
    endfunction

    // Build the other 2K data lists from a CP and a TPS list
    virtual function void set_alt_lists(int cp[$], int tps[$]);
      int cp_own[$] = cp_2k;
      int tps_own[$] = tps_2k;
      int saved[4][$] = data_list_2k;
      cp_2k = cp;
      tps_2k = tps;
      build_mode_lists(0);
      data_list_alt = data_list_2k;
      data_list_2k = saved;
      cp_2k = cp_own;
      tps_2k = tps_own;
      have_alt = 1;
      $display("case: other 2K lists CP %0d TPS %0d, %0d data cells at phase 0", cp.size(),
               tps.size(), data_list_alt[0].size());
    endfunction

    // Data carrier j of a list (0 2K, 1 8K, 2 the other 2K lists), and the list's size
    virtual function int data_carrier(int list, int phase, int j);
      if (list == 2) return data_list_alt[phase][j];
      return list == 1 ? data_list_8k[phase][j] : data_list_2k[phase][j];
    endfunction

    virtual function int data_count(int list, int phase);
      if (list == 2) return data_list_alt[phase].size();
      return list == 1 ? data_list_8k[phase].size() : data_list_2k[phase].size();
    endfunction

    // Compare with the carrier list that the model wrote, if any
    virtual function void check_model_lists();
      int fd;
      int phase;
      int carrier;
      int count[4];
      fd = $fopen({folder, "/data_carriers.txt"}, "r");
      if (fd == 0) return;
      while ($fscanf(fd, "%d %d", phase, carrier) == 2) begin
        if (phase < 0 || phase > 3 || count[phase] >= data_list[phase].size() ||
            data_list[phase][count[phase]] != carrier)
          tb_error($sformatf("data carrier list differs from the model at phase %0d carrier %0d",
                             phase, carrier));
        else count[phase]++;
      end
      $fclose(fd);
      for (int p = 0; p < 4; p++)
        if (count[p] != data_list[p].size())
          tb_error($sformatf("model lists %0d data carriers at phase %0d, testbench %0d",
                             count[p], p, data_list[p].size()));
    endfunction

    virtual function void read_event(string line);
      string kind;
      string word;
      int b;
      int f;
      int c;
      int mask;
      real period;
      real width;
      real level;
      real jitter;
      real at;
      int first;
      int count;
      events.push_back(line);
      if ($sscanf(line, "event %s", kind) != 1) return;
      if (kind == "dropout" && $sscanf(line, "event dropout %d %d %d", b, f, c) == 3) begin
        dropout_branch.push_back(b);
        dropout_first.push_back(f);
        dropout_count.push_back(c);
      end else if (kind == "die" && $sscanf(line, "event die %d %f %s", b, at, word) == 3) begin
        die_branch.push_back(b);
        die_at.push_back(at);
        die_count.push_back(word == "end" ? -1 : word.atoi());
      end else if (kind == "impulse" &&
                   $sscanf(line, "event impulse period_us %f width_us %f level %f jitter_us %f mask %h count %d",
                           period, width, level, jitter, mask, count) == 6) begin
        impulse_period_us = period;
        impulse_width_us = width;
        impulse_count = count;
      end else if (kind == "impulse_burst" &&
                   $sscanf(line, "event impulse_burst adc %d width %d mask %h symbol %d straddle %d",
                           first, c, mask, f, b) == 5) begin
        if (impulse_first < 0) impulse_first = first;
        burst_adc.push_back(first);
        burst_width.push_back(c);
        burst_mask.push_back(mask);
        burst_symbol.push_back(f);
        burst_straddle.push_back(b != 0);
      end else if (kind == "impulse_burst") begin
        tb_error($sformatf("cannot parse the burst event '%s'", line));
      end else if (kind == "switch_mode" && $sscanf(line, "event switch_mode %d", f) == 1) begin
        switch_at = f;
      end
    endfunction

    // Values after the key of a meta line, such as one SNR per branch
    virtual function void read_values(string line, ref real values[$]);
      int start = -1;
      values.delete();
      for (int i = 0; i <= line.len(); i++) begin
        if (i == line.len() || line[i] == " " || line[i] == "\n" || line[i] == ",") begin
          if (start >= 0) values.push_back(line.substr(start, i - 1).atoreal());
          start = -1;
        end else if (start < 0) start = i;
      end
      values.pop_front();
    endfunction

    virtual function void read_meta();
      int fd;
      string key;
      string line;
      string value;
      fd = $fopen({folder, "/meta.txt"}, "r");
      if (fd == 0) begin
        tb_error($sformatf("cannot open %s/meta.txt", folder));
        return;
      end
      while ($fgets(line, fd)) begin
        if ($sscanf(line, "%s %s", key, value) != 2) continue;
        case (key)
          "mode": mode = value;
          "guard_den": guard_den = value.atoi();
          "branches": branches = value.atoi();
          "n_symbols": n_symbols = value.atoi();
          "n_adc": n_adc = value.atoi();
          "lead_in": lead_in = value.atoi();
          "first_symbol": first_symbol = value.atoi();
          "fs_adc": fs_adc = value.atoreal();
          "fs_el": fs_el = value.atoreal();
          "if_hz": if_hz = value.atoreal();
          "cfo_hz": cfo_hz = value.atoreal();
          "sfo_ppm": sfo_ppm = value.atoreal();
          "snr_db": read_values(line, snr_db);
          "channel": channel = value;
          "doppler_hz": doppler_hz = value.atoreal();
          "path_delay": path_delay = value.atoreal();
          "path_gain_db": path_gain_db = value.atoreal();
          "event": read_event(line);
          default: ;
        endcase
      end
      $fclose(fd);
      n_fft = (mode == "8k") ? 8192 : 2048;
      k_active = (mode == "8k") ? 6817 : 1705;
      mixed = (switch_at >= 0);
    endfunction

    virtual function void read_truth();
      int fd;
      int index;
      real start;
      int mask;
      int bit_value;
      fd = $fopen({folder, "/truth.txt"}, "r");
      if (fd == 0) begin
        tb_error($sformatf("cannot open %s/truth.txt", folder));
        return;
      end
      while ($fscanf(fd, "%d %f %h %d", index, start, mask, bit_value) == 4) begin
        start_adc.push_back(start);
        alive_mask.push_back(mask);
        tps_bit.push_back(bit_value);
      end
      $fclose(fd);
    endfunction

    // Mode of transmitted symbol t
    virtual function bit symbol_8k(int t);
      if (switch_at >= 0) return t < switch_at;
      return mode == "8k";
    endfunction

    virtual function int symbol_k(int t);
      return symbol_8k(t) ? 6817 : 1705;
    endfunction

    virtual function void read_cells();
      int fd;
      int count = 0;
      logic [15:0] i_value;
      logic [15:0] q_value;
      tx_offset = new[n_symbols + 1];
      tx_8k = new[n_symbols];
      for (int t = 0; t < n_symbols; t++) begin
        tx_offset[t] = count;
        tx_8k[t] = symbol_8k(t);
        count += symbol_k(t);
      end
      tx_offset[n_symbols] = count;
      tx_i = new[count];
      tx_q = new[count];
      fd = $fopen({folder, "/cells.hex"}, "r");
      if (fd == 0) begin
        tb_error($sformatf("cannot open %s/cells.hex", folder));
        return;
      end
      for (int n = 0; n < count; n++) begin
        if ($fscanf(fd, "%h %h", i_value, q_value) != 2) begin
          tb_error($sformatf("cells.hex ends after %0d cells, expected %0d", n, count));
          break;
        end
        tx_i[n] = i_value;
        tx_q[n] = q_value;
      end
      $fclose(fd);
    endfunction

    virtual function void read_model();
      int fd;
      fd = $fopen({folder, "/model_mer.txt"}, "r");
      if (fd == 0) return;
      have_model = ($fscanf(fd, "%f", model_mer) == 1);
      $fclose(fd);
      fd = $fopen({folder, "/model_fixed_mer.txt"}, "r");
      if (fd == 0) return;
      have_fixed = ($fscanf(fd, "%f", model_fixed_mer) == 1);
      $fclose(fd);
    endfunction

    // Figures that the case's truth script wrote, one "name value" a line
    virtual function void read_figures();
      int fd;
      string line;
      string key;
      real value;
      figure_names.delete();
      figure_values.delete();
      fd = $fopen({folder, "/figures.txt"}, "r");
      if (fd == 0) return;
      while ($fgets(line, fd))
        if ($sscanf(line, "%s %f", key, value) == 2) begin
          figure_names.push_back(key);
          figure_values.push_back(value);
        end
      $fclose(fd);
      $display("case: %0d figures from figures.txt", figure_names.size());
    endfunction

    virtual function bit has_figure(string key);
      foreach (figure_names[i]) if (figure_names[i] == key) return 1;
      return 0;
    endfunction

    // A figure the test needs; a missing one fails the test
    virtual function real figure(string key);
      foreach (figure_names[i]) if (figure_names[i] == key) return figure_values[i];
      tb_error($sformatf("case figure %s is missing from %s/figures.txt", key, folder));
      return 0.0;
    endfunction

    virtual function bit load(string root, string name);
      this.name = name;
      folder = {root, "/build/cases/", name};
      load_tables({root, "/dv/tests/cases/tables"});
      read_meta();
      read_truth();
      read_cells();
      read_model();
      read_figures();
      build_data_lists();
      check_model_lists();
      loaded = (error_count == 0);
      $display("case: %s, %s guard 1/%0d, %0d branches, %0d symbols, %0d ADC samples", folder,
               mixed ? $sformatf("8K then 2K from symbol %0d,", switch_at) : mode, guard_den,
               branches, n_symbols, n_adc);
      $display("case: %0d data cells per symbol%s", data_list[0].size(),
               have_model ? $sformatf(", model MER %.2f dB", model_mer) : "");
      return loaded;
    endfunction

    virtual function int guard_len();
      return n_fft / guard_den;
    endfunction

    // Symbol period of a mode in ADC samples and in clk cycles
    virtual function real symbol_adc_of(bit is_8k);
      int n = is_8k ? 8192 : 2048;
      return (n + n / guard_den) * fs_adc / fs_el;
    endfunction

    virtual function real symbol_adc();
      return symbol_adc_of(mode == "8k");
    endfunction

    virtual function longint symbol_clk();
      return longint'((n_fft + guard_len()) * ClkHz / fs_el);
    endfunction

    virtual function longint symbol_clk_of(bit is_8k);
      int n = is_8k ? 8192 : 2048;
      return longint'((n + n / guard_den) * ClkHz / fs_el);
    endfunction

    // Carrier spacing in Hz and elementary samples per ADC sample of the receiver
    virtual function real carrier_spacing();
      return fs_el / n_fft;
    endfunction

    // Start and width of impulse burst i in ADC samples
    virtual function real impulse_start(int i);
      return burst_adc[i];
    endfunction

    virtual function real impulse_width(int i);
      return burst_width[i];
    endfunction
  endclass

  // Output checks, storage and MER
  class ool_scoreboard;
    ool_case tc;
    int dump_fd;
    bit allow_gap;
    bit in_symbol;
    int symbol_index;
    int received;
    longint valid_beats;
    int erasures;
    int impulses;
    bit have_last;
    int last_index;
    bit last_8k;
    longint first_beat_cycle = -1;
    longint last_beat_cycle;
    longint beats;
    int symbols_done;
    int overflow_symbols;
    int cells_missing;
    int partial_symbols;
    int segments;
    int print_every = 1;

    // Place of the symbol's beats in each data list (0 2K, 1 8K, 2 the other 2K lists)
    bit candidate[3];
    int position[3];
    int missing[3];
    int chosen;
    longint first_8k_cycle = -1;
    longint last_8k_cycle = -1;
    longint first_2k_cycle = -1;
    longint last_2k_cycle = -1;

    // Completed symbols
    int done_index[$];
    int done_first[$];
    int done_count[$];
    int done_missing[$];
    int done_overflow[$];
    int done_erased[$];
    int done_impulse[$];
    bit done_8k[$];
    longint done_cycle[$];
    longint done_start_cycle[$];
    bit done_new_segment[$];
    longint start_cycle;

    // Stored cells of completed and current symbols
    int cell_carrier[$];
    shortint cell_i[$];
    shortint cell_q[$];
    int cell_csi[$];
    byte cell_flags[$];
    int current_first;

    // Segment alignment results: output index minus transmitted index
    int segment_shift[$];
    int segment_first_symbol[$];

    // Per-symbol MER of the last measure() call
    int mer_done[$];
    int mer_tx[$];
    real mer_value[$];

    function new(ool_case tc, string dump_path);
      this.tc = tc;
      dump_fd = $fopen(dump_path, "w");
      if (dump_fd == 0) tb_error($sformatf("cannot write %s", dump_path));
    endfunction

    // Drop a symbol that a core reset cut short
    virtual function void core_reset();
      if (in_symbol) begin
        $display("scoreboard: symbol %0d cut by the core reset after %0d cells", symbol_index,
                 received);
        partial_symbols++;
        cell_carrier = cell_carrier[0:current_first-1];
        cell_i = cell_i[0:current_first-1];
        cell_q = cell_q[0:current_first-1];
        cell_csi = cell_csi[0:current_first-1];
        cell_flags = cell_flags[0:current_first-1];
        done_new_segment.pop_back();
      end
      in_symbol = 0;
      have_last = 0;
    endfunction

    virtual function void start_symbol(int index, longint cycle);
      int step;
      bit new_segment = !have_last;
      if (in_symbol) begin
        tb_error($sformatf("symbol %0d ends without TLAST after %0d cells (next index %0d)",
                           symbol_index, received, index));
        partial_symbols++;
        done_new_segment.pop_back();
      end
      if (have_last) begin
        step = (index - last_index) & 16'hFFFF;
        if (step == 0) tb_error($sformatf("symbol %0d sent twice", index));
        else if (step >= 16'h8000)
          tb_error($sformatf("symbol index goes back from %0d to %0d", last_index, index));
        else if (step != 1) begin
          if (!allow_gap)
            tb_error($sformatf("symbol index jumps from %0d to %0d", last_index, index));
          else $display("scoreboard: index continues at %0d after %0d", index, last_index);
          new_segment = 1;
        end
      end
      in_symbol = 1;
      symbol_index = index;
      received = 0;
      erasures = 0;
      impulses = 0;
      start_cycle = cycle;
      current_first = cell_carrier.size();
      candidate[0] = tc.mixed || tc.mode != "8k";
      candidate[1] = tc.mixed || tc.mode == "8k";
      candidate[2] = tc.have_alt && candidate[0];
      chosen = candidate[1] && !candidate[0];
      position = '{0, 0, 0};
      missing = '{0, 0, 0};
      done_new_segment.push_back(new_segment);
    endfunction

    // Advance every live list to this carrier
    virtual function bit place(int phase, int carrier);
      int found[3] = '{-1, -1, -1};
      bit any = 0;
      for (int c = 0; c < 3; c++) begin
        if (!candidate[c]) continue;
        for (int j = position[c]; j < tc.data_count(c, phase); j++)
          if (tc.data_carrier(c, phase, j) == carrier) begin
            found[c] = j;
            break;
          end
        any |= (found[c] >= 0);
      end
      if (!any) return 0;
      for (int c = 0; c < 3; c++) begin
        if (!candidate[c]) continue;
        if (found[c] < 0) candidate[c] = 0;
        else begin
          missing[c] += found[c] - position[c];
          position[c] = found[c];
        end
      end
      chosen = candidate[0] ? 0 : (candidate[2] ? 2 : 1);
      return 1;
    endfunction

    // At TLAST, the live list that ends here with the fewest cells missing
    virtual function void choose_at_last(int phase);
      int best = -1;
      for (int c = 0; c < 3; c++)
        if (candidate[c] && position[c] == tc.data_count(c, phase) - 1 &&
            (best < 0 || missing[c] < missing[best]))
          best = c;
      if (best >= 0) chosen = best;
    endfunction

    virtual function void beat(longint cycle, logic [63:0] data, logic last, logic [17:0] user);
      int carrier = int'(data[60:48]);
      int index = int'(user[15:0]);
      int phase;
      int csi = int'(data[47:32]);
      int flags;
      int size;
      bit sos = user[16];
      bit overflow = user[17];
      bit erasure = data[62];
      bit placed;
      beats++;
      last_beat_cycle = cycle;
      if (first_beat_cycle < 0) first_beat_cycle = cycle;
      if ($isunknown({data, last, user})) begin
        tb_error($sformatf("unknown bits in beat: data %h last %b user %h", data, last, user));
        return;
      end
      if (!in_symbol || index != symbol_index) start_symbol(index, cycle);
      phase = index % 4;

      // Place the carrier in the symbol's data list
      placed = place(phase, carrier);
      if (!placed) begin
        size = tc.data_count(chosen, phase);
        tb_error($sformatf("symbol %0d: carrier %0d is not the next data carrier (expected %0d)",
                           index, carrier, position[chosen] < size ?
                           tc.data_carrier(chosen, phase, position[chosen]) : -1));
      end

      // With several lists still possible at TLAST, take the one that ends here
      if (last) choose_at_last(phase);
      size = tc.data_count(chosen, phase);

      // Flags
      if (sos != (position[chosen] == 0 && placed))
        tb_error($sformatf("symbol %0d carrier %0d: SOS %0b", index, carrier, sos));
      if (overflow && !last)
        tb_error($sformatf("symbol %0d carrier %0d: OVERFLOW without TLAST", index, carrier));
      if (erasure != (csi == 0))
        tb_error($sformatf("symbol %0d carrier %0d: ERASURE %0b with CSI %0d", index, carrier,
                           erasure, csi));
      if (data[63]) tb_error($sformatf("symbol %0d carrier %0d: CASCADE set", index, carrier));
      if (last != (position[chosen] == size - 1))
        tb_error($sformatf("symbol %0d carrier %0d: TLAST %0b", index, carrier, last));
      if (erasure) erasures++;
      else valid_beats++;
      if (data[61]) impulses++;

      // Store and dump
      flags = int'(data[63:61]);
      cell_carrier.push_back(carrier);
      cell_i.push_back(shortint'(data[15:0]));
      cell_q.push_back(shortint'(data[31:16]));
      cell_csi.push_back(csi);
      cell_flags.push_back(byte'(flags));
      if (dump_fd != 0)
        $fdisplay(dump_fd, "%0d %0d %0d %0d %0d %0d", index, carrier, $signed(data[15:0]),
                  $signed(data[31:16]), csi, flags);
      received++;
      if (placed) for (int c = 0; c < 3; c++) position[c]++;
      if (last) end_symbol(cycle, overflow);
    endfunction

    virtual function void end_symbol(longint cycle, bit overflow);
      int lost = missing[chosen];
      bit is_8k = (chosen == 1);
      if (lost > 0 && !overflow)
        tb_error($sformatf("symbol %0d: %0d cells missing without OVERFLOW", symbol_index, lost));
      if (overflow && lost == 0)
        tb_error($sformatf("symbol %0d: OVERFLOW set but every cell arrived", symbol_index));

      // A change of mode starts a new segment, because the transmitted symbols differ
      if (have_last && is_8k != last_8k) done_new_segment[$] = 1;
      if (done_new_segment[$]) segments++;
      done_index.push_back(symbol_index);
      done_first.push_back(current_first);
      done_count.push_back(received);
      done_missing.push_back(lost);
      done_overflow.push_back(overflow);
      done_erased.push_back(erasures);
      done_impulse.push_back(impulses);
      done_8k.push_back(is_8k);
      done_cycle.push_back(cycle);
      done_start_cycle.push_back(start_cycle);
      if (is_8k) begin
        if (first_8k_cycle < 0) first_8k_cycle = start_cycle;
        last_8k_cycle = cycle;
      end else begin
        if (first_2k_cycle < 0) first_2k_cycle = start_cycle;
        last_2k_cycle = cycle;
      end
      symbols_done++;
      cells_missing += lost;
      if (overflow) overflow_symbols++;
      if (print_every > 0 && (symbols_done % print_every) == 0)
        $display("scoreboard: symbol %0d done at cycle %0d: %0d cells%s, %0d missing, %0d erased, %0d impulse%s",
                 symbol_index, cycle, received, tc.mixed ? (is_8k ? " (8K)" : " (2K)") : "",
                 lost, erasures, impulses, overflow ? ", OVERFLOW" : "");
      have_last = 1;
      last_index = symbol_index;
      last_8k = is_8k;
      in_symbol = 0;
    endfunction

    // Error and reference energy of one output symbol against transmitted symbol t
    virtual function void symbol_error(int done, int t, output real error, output real power);
      int base = tc.tx_offset[t];
      real di;
      real dq;
      real ri;
      real rq;
      error = 0.0;
      power = 0.0;
      for (int n = done_first[done]; n < done_first[done] + done_count[done]; n++) begin
        ri = tc.tx_i[base+cell_carrier[n]] / 4096.0;
        rq = tc.tx_q[base+cell_carrier[n]] / 4096.0;
        di = cell_i[n] / 4096.0 - ri;
        dq = cell_q[n] / 4096.0 - rq;
        error += di * di + dq * dq;
        power += ri * ri + rq * rq;
      end
    endfunction

    // Choose the transmitted symbol of the first measured output symbol of a segment
    virtual function int align(int done);
      int s = done_index[done];
      int best_shift = 0;
      real best = -1.0;
      real error;
      real power;
      for (int t = 0; t < tc.n_symbols; t++) begin
        if (((t + tc.first_symbol - s) & 3) != 0) continue;
        if (tc.tx_8k[t] != done_8k[done]) continue;
        symbol_error(done, t, error, power);
        if (best < 0.0 || error < best) begin
          best = error;
          best_shift = s - t;
        end
      end
      return best_shift;
    endfunction

    // MER over the completed symbols, each segment aligned on its own. Symbols with every
    // cell erased are left out unless keep_erased is set.
    virtual function real measure(int skip, int count, bit verbose, output int measured,
                                  input bit keep_erased = 0, input int only_mode = -1);
      real error_sum = 0.0;
      real power_sum = 0.0;
      real error;
      real power;
      int in_segment = 0;
      int shift = 0;
      int t;
      bit aligned = 0;
      measured = 0;
      segment_shift.delete();
      segment_first_symbol.delete();
      mer_done.delete();
      mer_tx.delete();
      mer_value.delete();
      for (int d = 0; d < done_index.size(); d++) begin
        if (done_new_segment[d]) begin
          in_segment = 0;
          aligned = 0;
        end
        in_segment++;
        if (in_segment <= skip || done_count[d] == 0) continue;
        if (!keep_erased && done_erased[d] == done_count[d]) continue;
        if (only_mode >= 0 && done_8k[d] != only_mode) continue;
        if (count > 0 && measured >= count) break;
        if (!aligned) begin
          aligned = 1;
          shift = align(d);
          segment_shift.push_back(shift);
          segment_first_symbol.push_back(done_index[d]);
          $display("scoreboard: output symbol %0d is transmitted symbol %0d", done_index[d],
                   done_index[d] - shift);
        end
        t = done_index[d] - shift;
        if (t < 0 || t >= tc.n_symbols) begin
          tb_error($sformatf("output symbol %0d maps to transmitted symbol %0d, outside the case",
                             done_index[d], t));
          continue;
        end
        if (tc.tx_8k[t] != done_8k[d]) begin
          tb_error($sformatf("output symbol %0d (%s) maps to transmitted symbol %0d of the other mode",
                             done_index[d], done_8k[d] ? "8K" : "2K", t));
          continue;
        end
        symbol_error(d, t, error, power);
        mer_done.push_back(d);
        mer_tx.push_back(t);
        mer_value.push_back(10.0 * $log10(power / (error > 0.0 ? error : 1e-30)));
        if (verbose)
          $display("scoreboard: MER symbol %0d (tx %0d): %6.2f dB%s", done_index[d], t,
                   mer_value[$], done_impulse[d] ? " impulse" : "");
        error_sum += error;
        power_sum += power;
        measured++;
      end
      if (measured == 0) return -99.0;
      return 10.0 * $log10(power_sum / (error_sum > 0.0 ? error_sum : 1e-30));
    endfunction

    // Transmitted symbol of an output index, from the segment it falls in
    virtual function int to_tx(int index);
      int shift = segment_shift.size() ? segment_shift[0] : 0;
      foreach (segment_first_symbol[i])
        if (((index - segment_first_symbol[i]) & 16'hFFFF) < 16'h8000) shift = segment_shift[i];
      return index - shift;
    endfunction

    // Completed symbol of an output index, or -1
    virtual function int find_done(int index);
      foreach (done_index[d]) if (done_index[d] == index) return d;
      return -1;
    endfunction

    virtual function void close();
      if (dump_fd != 0) $fclose(dump_fd);
      dump_fd = 0;
    endfunction
  endclass

  // APB4 host
  class ool_apb_host;
    virtual ool_apb_if vif;
    int timeout = 2000;
    bit check_wait = 1;
    longint accesses;

    function new(virtual ool_apb_if vif);
      this.vif = vif;
    endfunction

    virtual task idle();
      vif.psel <= 0;
      vif.penable <= 0;
      vif.pwrite <= 0;
      vif.paddr <= '0;
      vif.pwdata <= '0;
      vif.pstrb <= '0;
      vif.pprot <= '0;
    endtask

    virtual task access(input bit write, input int addr, input logic [31:0] wdata,
                          input logic [3:0] strb, output logic [31:0] rdata, output bit slverr,
                          output int waits);
      // Setup phase
      @(posedge vif.clk);
      vif.psel <= 1;
      vif.penable <= 0;
      vif.pwrite <= write;
      vif.paddr <= addr[15:0];
      vif.pwdata <= write ? wdata : 32'h0;
      vif.pstrb <= write ? strb : 4'h0;

      // Access phase until PREADY
      @(posedge vif.clk);
      vif.penable <= 1;
      waits = 0;
      forever begin
        @(posedge vif.clk);
        if (vif.pready === 1'b1) break;
        waits++;
        if (waits > timeout) begin
          tb_error($sformatf("APB %s %03h: no PREADY after %0d cycles", write ? "write" : "read",
                             addr, waits));
          break;
        end
      end
      rdata = vif.prdata;
      slverr = vif.pslverr;
      vif.psel <= 0;
      vif.penable <= 0;
      accesses++;
      if (check_wait && waits != 1)
        tb_error($sformatf("APB %s %03h took %0d wait states, expected 1",
                           write ? "write" : "read", addr, waits));
    endtask

    virtual task write(input int addr, input logic [31:0] data, input bit expect_error = 0,
                         input logic [3:0] strb = 4'hF);
      logic [31:0] rdata;
      bit slverr;
      int waits;
      access(1, addr, data, strb, rdata, slverr, waits);
      if (slverr !== expect_error)
        tb_error($sformatf("APB write %03h = %08h: PSLVERR %0b, expected %0b", addr, data, slverr,
                           expect_error));
    endtask

    virtual task read(input int addr, output logic [31:0] data, input bit expect_error = 0);
      bit slverr;
      int waits;
      access(0, addr, 32'h0, 4'h0, data, slverr, waits);
      if (slverr !== expect_error)
        tb_error($sformatf("APB read %03h: PSLVERR %0b, expected %0b", addr, slverr,
                           expect_error));
      if ($isunknown(data)) tb_error($sformatf("APB read %03h: unknown data %h", addr, data));
    endtask

    virtual task check(input int addr, input logic [31:0] expected,
                         input logic [31:0] mask = 32'hFFFF_FFFF, input string what = "");
      logic [31:0] data;
      read(addr, data);
      if ((data & mask) !== (expected & mask))
        tb_error($sformatf("read %03h %s: %08h, expected %08h (mask %08h)", addr, what, data,
                           expected, mask));
    endtask
  endclass

  // FEC sink with random stalls
  class ool_fec_sink;
    virtual ool_axis_if vif;
    ool_scoreboard sb;
    int ready_permille = 1000;
    bit starve;
    longint cycle;
    longint stalled_cycles;

    function new(virtual ool_axis_if vif, ool_scoreboard sb);
      this.vif = vif;
      this.sb = sb;
    endfunction

    virtual task run();
      bit ready;
      vif.tready <= 0;
      forever begin
        @(posedge vif.clk);
        cycle++;
        if (vif.tvalid === 1'b1 && vif.tready === 1'b1)
          sb.beat(cycle, vif.tdata, vif.tlast, vif.tuser);
        else if (vif.tvalid === 1'b1) stalled_cycles++;
        if (starve) ready = 0;
        else if (ready_permille >= 1000) ready = 1;
        else ready = ($urandom_range(999, 0) < ready_permille);
        vif.tready <= ready;
      end
    endtask
  endclass

endpackage
