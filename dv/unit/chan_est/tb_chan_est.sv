// Channel estimator testbench

`timescale 1ns / 1ps

module tb_chan_est;

  `include "ool_defs.vh"

`ifdef CHAN_EST_8K
  localparam integer NB = 4;
  localparam integer FFT_LOG2_MAX = 13;
  localparam string MODE = "8k";
  localparam integer GUARD = 4;
`else
  localparam integer NB = 2;
  localparam integer FFT_LOG2_MAX = 11;
  localparam string MODE = "2k";
  localparam integer GUARD = 8;
`endif
  localparam integer H_TOLERANCE = 6;
  localparam integer WATCHDOG_CYCLES = 3000000;

  reg clk = 1'b0;
  reg rst = 1'b1;
  always #1.389 clk = ~clk;

  // Stimulus
  reg [META_DEPTH*META_W-1:0] meta_table = {(META_DEPTH * META_W) {1'b0}};
  reg [META_DEPTH*MAX_BRANCHES-1:0] node_table = {(META_DEPTH * MAX_BRANCHES) {1'b0}};
  reg [15:0] timing_drift = 16'd0;
  reg bin_valid = 1'b0;
  reg bin_first = 1'b0;
  reg bin_last = 1'b0;
  reg [BIN_W-1:0] bin_index = {BIN_W{1'b0}};
  reg [FFT_DW-1:0] bin_i = {FFT_DW{1'b0}};
  reg [FFT_DW-1:0] bin_q = {FFT_DW{1'b0}};
  reg [EXP_W-1:0] bin_exp = {EXP_W{1'b0}};
  reg [FFT_TAG_W-1:0] bin_tag = {FFT_TAG_W{1'b0}};
  reg pass_valid = 1'b0;
  reg [SYM_W-1:0] pass_symbol_in = {SYM_W{1'b0}};
  reg pass_pause = 1'b0;
  reg inv_ready = 1'b0;
  reg [1:0] guard_code = 2'd2;
  reg rx_mode = MODE_2K;
  reg cubic = 1'b0;
  reg doppler = 1'b0;
  reg [FIR_SETS*FIR_TAPS*FIR_COEF_W-1:0] fir_table;

  // Active FIR sets as the host serves them, one cycle of read latency
  wire fir_rd_en;
  wire [7:0] fir_rd_addr;
  reg [FIR_COEF_W-1:0] fir_rd_data;
  reg fir_rd_ready = 1'b1;
  bit fir_busy;
  int fir_busy_count = 0;

  // Count whole and abandoned tap loads as seen at the read port
  int tap_loads = 0;
  int tap_loads_abandoned = 0;
  int tap_run = 0;

  // With +fir_busy a copy of 260 cycles starts every 3,000 cycles, and every
  // other load meets one after its twentieth read
  bit fir_busy_next = 1'b1;
  int fir_copy_timer = 0;

  always @(posedge clk) begin
    // A read while the sets are changing returns a wrong tap
    if (fir_rd_en || !fir_rd_ready)
      fir_rd_data <= fir_table[fir_rd_addr*FIR_COEF_W+:FIR_COEF_W] ^ {FIR_COEF_W{!fir_rd_ready}};
    fir_copy_timer <= (fir_copy_timer == 2999) ? 0 : fir_copy_timer + 1;
    if (fir_busy_count != 0) begin
      fir_busy_count <= fir_busy_count - 1;
      fir_rd_ready   <= fir_busy_count == 1;
    end else if (fir_busy && fir_copy_timer == 0) begin
      fir_busy_count <= 260;
      fir_rd_ready   <= 1'b0;
    end else if (fir_busy && fir_rd_en && tap_run == 19) begin
      fir_busy_next <= !fir_busy_next;
      if (fir_busy_next) begin
        fir_busy_count <= 260;
        fir_rd_ready   <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (fir_rd_en) begin
      tap_run <= tap_run + 1;
    end else if (tap_run == FIR_TAPS) begin
      tap_loads <= tap_loads + 1;
      tap_run   <= 0;
    end else if (tap_run != 0 && !fir_rd_ready) begin
      tap_loads_abandoned <= tap_loads_abandoned + 1;
      tap_run <= 0;
    end
  end

  // Carrier map with its read latency
  reg [CMAP_W-1:0] cmap_mem[0:(1<<LOG2N_8K)-1];
  wire [CARRIER_W-1:0] cmap_router_addr;
  wire [CARRIER_W-1:0] cmap_pass_addr;
  reg [CMAP_W-1:0] cmap_router_data;
  reg [CMAP_W-1:0] cmap_pass_data;

  always @(posedge clk) begin
    cmap_router_data <= cmap_mem[cmap_router_addr];
    cmap_pass_data   <= cmap_mem[cmap_pass_addr];
  end

  // Outputs
  wire dlw_valid;
  wire [BRANCH_W-1:0] dlw_branch;
  wire [SYM_W-1:0] dlw_symbol;
  wire [SLOT_W-1:0] dlw_slot = dlw_symbol[SLOT_W-1:0];
  wire [CARRIER_W-1:0] dlw_carrier;
  wire [CELL_W-1:0] dlw_i;
  wire [CELL_W-1:0] dlw_q;
  wire cp_valid;
  wire [BRANCH_W-1:0] cp_branch;
  wire [SYM_W-1:0] cp_symbol;
  wire [ACC_W-1:0] cp_sum_i;
  wire [ACC_W-1:0] cp_sum_q;
  wire [ACC_W-1:0] cp_energy;
  wire tps_valid;
  wire [BRANCH_W-1:0] tps_branch;
  wire [SYM_W-1:0] tps_symbol;
  wire [ACC_W-1:0] tps_sum_i;
  wire [ACC_W-1:0] tps_sum_q;
  wire routed_valid;
  wire [SYM_W-1:0] routed_symbol;
  wire pass_ready;
  wire pass_done;
  wire dlr_valid;
  wire [BRANCH_W-1:0] dlr_branch;
  wire [SYM_W-1:0] dlr_symbol;
  wire [SLOT_W-1:0] dlr_slot = dlr_symbol[SLOT_W-1:0];
  wire [CARRIER_W-1:0] dlr_carrier;
  wire beat_valid;
  wire [SYM_W-1:0] beat_symbol;
  wire [CARRIER_W-1:0] beat_carrier;
  wire [BRANCH_W-1:0] beat_branch;
  wire [H_W-1:0] beat_h_i;
  wire [H_W-1:0] beat_h_q;
  wire [WEIGHT_W-1:0] beat_weight;
  wire beat_use;
  wire beat_last_branch;
  wire beat_last;
  wire inv_valid;
  wire inv_first;
  wire inv_last;
  wire [FFT_DW-1:0] inv_i;
  wire [FFT_DW-1:0] inv_q;
  wire [EXP_W-1:0] inv_exp;
  wire [FFT_TAG_W-1:0] inv_tag;
  wire [LOG2N_W-1:0] inv_log2n;
  wire [NB*NOISE_W-1:0] branch_mer;
  wire interp_cubic;

  ool_chan_est #(
      .NUM_BRANCHES(NB),
      .FFT_LOG2_MAX(FFT_LOG2_MAX)
  ) dut (
      .clk               (clk),
      .rst               (rst),
      .restart           (1'b0),
      .guard             (guard_code),
      .force_interp_en   (cubic),
      .force_interp      (cubic),
      .force_fir_en      (1'b0),
      .force_fir         (2'd0),
      .doppler_thr       ({8'd48, 8'd64}),
      .fir_rd_en         (fir_rd_en),
      .fir_rd_addr       (fir_rd_addr),
      .fir_rd_data       (fir_rd_data),
      .fir_rd_ready      (fir_rd_ready),
      .meta_table        (meta_table),
      .node_table        (node_table),
      .timing_drift      (timing_drift),
      .s_bin_valid       (bin_valid),
      .s_bin_first       (bin_first),
      .s_bin_last        (bin_last),
      .s_bin_index       (bin_index),
      .s_bin_i           (bin_i),
      .s_bin_q           (bin_q),
      .s_bin_exp         (bin_exp),
      .s_bin_tag         (bin_tag),
      .s_bin_log2n       (rx_mode ? LOG2N_8K[LOG2N_W-1:0] : LOG2N_2K[LOG2N_W-1:0]),
      .cmap_router_addr  (cmap_router_addr),
      .cmap_router_data  (cmap_router_data),
      .cmap_pass_addr    (cmap_pass_addr),
      .cmap_pass_data    (cmap_pass_data),
      .m_dlw_valid       (dlw_valid),
      .m_dlw_branch      (dlw_branch),
      .m_dlw_symbol      (dlw_symbol),
      .m_dlw_carrier     (dlw_carrier),
      .m_dlw_i           (dlw_i),
      .m_dlw_q           (dlw_q),
      .m_cp_valid        (cp_valid),
      .m_cp_branch       (cp_branch),
      .m_cp_symbol       (cp_symbol),
      .m_cp_sum_i        (cp_sum_i),
      .m_cp_sum_q        (cp_sum_q),
      .m_cp_energy       (cp_energy),
      .m_tps_valid       (tps_valid),
      .m_tps_branch      (tps_branch),
      .m_tps_symbol      (tps_symbol),
      .m_tps_sum_i       (tps_sum_i),
      .m_tps_sum_q       (tps_sum_q),
      .routed_valid      (routed_valid),
      .routed_symbol     (routed_symbol),
      .s_pass_valid      (pass_valid),
      .s_pass_ready      (pass_ready),
      .s_pass_symbol     (pass_symbol_in),
      .s_pass_drain      (1'b0),
      .s_pass_held       (1'b0),
      .pass_preparing    (),
      .pass_pause        (pass_pause),
      .pass_done         (pass_done),
      .m_dlr_valid       (dlr_valid),
      .m_dlr_branch      (dlr_branch),
      .m_dlr_symbol      (dlr_symbol),
      .m_dlr_carrier     (dlr_carrier),
      .m_pass_valid      (beat_valid),
      .m_pass_symbol     (beat_symbol),
      .m_pass_carrier    (beat_carrier),
      .m_pass_branch     (beat_branch),
      .m_pass_h_i        (beat_h_i),
      .m_pass_h_q        (beat_h_q),
      .m_pass_weight     (beat_weight),
      .m_pass_use        (beat_use),
      .m_pass_last_branch(beat_last_branch),
      .m_pass_last       (beat_last),
      .m_inv_valid       (inv_valid),
      .m_inv_ready       (inv_ready),
      .m_inv_first       (inv_first),
      .m_inv_last        (inv_last),
      .m_inv_i           (inv_i),
      .m_inv_q           (inv_q),
      .m_inv_exp         (inv_exp),
      .m_inv_tag         (inv_tag),
      .m_inv_log2n       (inv_log2n),
      .branch_mer        (branch_mer),
      .interp_cubic      (interp_cubic)
  );

  `include "ool_fir_default.vh"

  // Test state
  string test_name;
  string folder;
  integer seed;
  integer errors = 0;
  integer log2n;
  integer carriers;
  integer branches;
  integer symbols;
  integer passes;
  integer cfg_guard;
  integer meta_mask[0:63];
  integer meta_node[0:63];
  integer meta_epoch[0:63];
  integer meta_offset[0:63];
  integer meta_drift[0:63];
  integer meta_exp[0:63][0:3];
  integer dlw_fd = 0;
  integer products_fd;
  integer pass_fd;
  integer cir_fd;
  integer mer_fd;
  integer bins_fd = 0;
  integer dlw_count = 0;
  integer cp_count = 0;
  integer beat_count = 0;
  integer cir_points = 0;
  integer cir_transforms = 0;
  integer routed_count = 0;
  integer passes_done = 0;
  integer h_error_max = 0;
  real h_error_power = 0.0;
  integer cycle = 0;

  function automatic real magnitude(input real value);
    magnitude = (value < 0.0) ? -value : value;
  endfunction

  task automatic fail(input string message);
    errors = errors + 1;
    $error("FAIL %s: %s", test_name, message);
    if (errors > 20) begin
      $fatal(1, "FAIL %s: too many errors", test_name);
    end
  endtask

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $fatal(1, "FAIL %s: watchdog after %0d cycles", test_name, cycle);
    end
  end

  // Check that every accepted pass starts with its guard's whole set in the filter
  int passes_checked = 0;

  always @(posedge clk) begin
    if (!rst && pass_valid && pass_ready) begin
      passes_checked <= passes_checked + 1;
      if (dut.u_fir.taps !== fir_table[guard_code*FIR_TAPS*FIR_COEF_W+:FIR_TAPS*FIR_COEF_W])
        fail($sformatf("pass %0d started without the taps of FIR set %0d", passes_checked,
                       guard_code));
    end
  end

  // Metadata entry of symbol l
  task automatic write_meta(input integer l);
    reg [META_W-1:0] entry;
    integer b;
    begin
      entry = {META_W{1'b0}};
      entry[META_INDEX_LSB+:SYM_W] = l[SYM_W-1:0];
      entry[META_MODE] = rx_mode;
      entry[META_GUARD_LSB+:2] = cfg_guard[1:0];
      entry[META_VALID_LSB+:MAX_BRANCHES] = meta_mask[l][MAX_BRANCHES-1:0];
      for (b = 0; b < branches; b = b + 1) begin
        entry[META_EXP_LSB+b*EXP_W+:EXP_W] = meta_exp[l][b][EXP_W-1:0];
      end
      entry[META_OFFSET_LSB+:OFFSET_W] = meta_offset[l][OFFSET_W-1:0];
      entry[META_PHASE_LSB+:2] = l[1:0];
      entry[META_SEND] = 1'b1;
      entry[META_LIVE] = 1'b1;
      entry[META_EPOCH_LSB+:EPOCH_W] = meta_epoch[l][EPOCH_W-1:0];
      meta_table[(l%META_DEPTH)*META_W+:META_W] = entry;
      node_table[(l%META_DEPTH)*MAX_BRANCHES+:MAX_BRANCHES] = meta_node[l][MAX_BRANCHES-1:0];
    end
  endtask

  // Play one forward transform from the vector file
  task automatic play_transform(input integer l, input integer b);
    integer header_l;
    integer header_b;
    integer header_exp;
    integer index;
    integer value_i;
    integer value_q;
    integer point;
    integer status;
    string  marker;
    begin
      status = $fscanf(bins_fd, "%s %d %d %d\n", marker, header_l, header_b, header_exp);
      if (status != 4 || header_l != l || header_b != b) begin
        $fatal(1, "FAIL %s: bins file out of step at symbol %0d branch %0d", test_name, l, b);
      end
      for (point = 0; point < (1 << log2n); point = point + 1) begin
        status = $fscanf(bins_fd, "%d %d %d\n", index, value_i, value_q);
        @(negedge clk);
        bin_valid = 1'b1;
        bin_first = (point == 0);
        bin_last  = (point == (1 << log2n) - 1);
        bin_index = index[BIN_W-1:0];
        bin_i     = value_i[FFT_DW-1:0];
        bin_q     = value_q[FFT_DW-1:0];
        bin_exp   = point == 0 ? header_exp[EXP_W-1:0] : {EXP_W{1'bx}};
        bin_tag   = point == 0 ? {KIND_FORWARD, b[BRANCH_W-1:0], l[SYM_W-1:0]} : {FFT_TAG_W{1'bx}};
      end
      @(negedge clk);
      bin_valid = 1'b0;
      bin_first = 1'b0;
      bin_last  = 1'b0;
    end
  endtask

  // An inverse transform on the FFT output must be ignored by the router
  task automatic play_inverse();
    integer point;
    begin
      for (point = 0; point < 64; point = point + 1) begin
        @(negedge clk);
        bin_valid = 1'b1;
        bin_first = (point == 0);
        bin_last  = (point == 63);
        bin_index = point[BIN_W-1:0];
        bin_i     = 18'h1ffff;
        bin_q     = 18'h1ffff;
        bin_tag   = {KIND_INVERSE, 2'd0, 16'hdead};
      end
      @(negedge clk);
      bin_valid = 1'b0;
      bin_first = 1'b0;
      bin_last  = 1'b0;
    end
  endtask

  // Delay-line writes against the model
  always @(posedge clk) begin
    integer k;
    integer value_i;
    integer value_q;
    integer status;
    integer transform;
    if (!rst && dlw_valid) begin
      status = $fscanf(dlw_fd, "%d %d %d\n", k, value_i, value_q);
      transform = dlw_count / carriers;
      if (status != 3) begin
        fail("delay-line write beyond the expected cells");
      end else if (dlw_carrier != k || $signed(
              dlw_i
          ) != value_i || $signed(
              dlw_q
          ) != value_q || dlw_branch != transform % branches ||
              dlw_slot != (transform / branches) % 8) begin
        fail($sformatf(
             "delay-line write %0d: carrier %0d (%0d) cell %0d %0d (%0d %0d) branch %0d slot %0d",
             dlw_count,
             dlw_carrier,
             k,
             $signed(
                 dlw_i
             ),
             $signed(
                 dlw_q
             ),
             value_i,
             value_q,
             dlw_branch,
             dlw_slot
             ));
      end
      dlw_count = dlw_count + 1;
    end
  end

  // Continual-pilot and TPS products, rotated across the window move and the timing step
  always @(posedge clk) begin
    integer l;
    integer b;
    real cp_i;
    real cp_q;
    real cp_e;
    real tps_i;
    real tps_q;
    integer status;
    if (!rst && cp_valid) begin
      routed_count = routed_count + 1;
      if (!tps_valid || tps_symbol != cp_symbol || tps_branch != cp_branch) begin
        fail("TPS sums do not come with the continual-pilot sums");
      end
      if (cp_symbol >= 1 && $isunknown({cp_sum_i, cp_sum_q, cp_energy, tps_sum_i, tps_sum_q})) begin
        fail($sformatf("unknown bits in the product sums of symbol %0d", cp_symbol));
      end
      if (cp_symbol >= 1) begin
        status =
            $fscanf(products_fd, "%d %d %f %f %f %f %f\n", l, b, cp_i, cp_q, cp_e, tps_i, tps_q);
        if (status != 7 || l != cp_symbol || b != cp_branch) begin
          fail($sformatf("product sums out of step at symbol %0d branch %0d", cp_symbol, cp_branch
               ));
        end else begin
          if (magnitude(
                  $signed(cp_sum_i) - cp_i
              ) > 0.004 * cp_e + 16 || magnitude(
                  $signed(cp_sum_q) - cp_q
              ) > 0.004 * cp_e + 16 || magnitude(
                  $signed(cp_energy) - cp_e
              ) > 0.002 * cp_e + 16 || magnitude(
                  $signed(tps_sum_i) - tps_i
              ) > 0.004 * cp_e + 16 || magnitude(
                  $signed(tps_sum_q) - tps_q
              ) > 0.004 * cp_e + 16) begin
            fail($sformatf(
                 "products of symbol %0d branch %0d: cp %0d %0d e %0d tps %0d %0d, model %.0f %.0f %.0f %.0f %.0f",
                 l,
                 b,
                 $signed(
                     cp_sum_i
                 ),
                 $signed(
                     cp_sum_q
                 ),
                 $signed(
                     cp_energy
                 ),
                 $signed(
                     tps_sum_i
                 ),
                 $signed(
                     tps_sum_q
                 ),
                 cp_i,
                 cp_q,
                 cp_e,
                 tps_i,
                 tps_q
                 ));
          end
          cp_count = cp_count + 1;
        end
      end
    end
  end

  // Pass stream against the model
  integer pass_lines_left = 0;
  integer next_m;
  integer next_k;
  integer next_b;
  integer next_hi;
  integer next_hq;
  integer next_use;
  integer next_weight;
  integer next_status = 0;
  integer next_cubic;
  integer beat_cubic = 0;
  real next_exact_i;
  real next_exact_q;
  real float_error_power = 0.0;
  real float_power = 0.0;

  // Weights come from the noise estimate, which the model follows to a few tenths of a dB
  function automatic bit weight_close(input [WEIGHT_W-1:0] actual, input [WEIGHT_W-1:0] expected);
    real value_actual;
    real value_expected;
    begin
      value_actual = actual[WEIGHT_MANT_W-1:0] * (2.0 ** (-1.0 * actual[WEIGHT_W-1:WEIGHT_MANT_W]));
      value_expected = expected[WEIGHT_MANT_W-1:0] * (2.0 ** (-1.0 * expected[WEIGHT_W-1:WEIGHT_MANT_W]));
      weight_close = (value_actual < value_expected * 1.05) && (value_actual > value_expected / 1.05);
    end
  endfunction

  task automatic read_beat();
    next_status = $fscanf(
        pass_fd,
        "%d %d %d %d %d %d %d %f %f %d\n",
        next_m,
        next_k,
        next_b,
        next_hi,
        next_hq,
        next_use,
        next_weight,
        next_exact_i,
        next_exact_q,
        next_cubic
    );
  endtask

  always @(posedge clk) begin
    integer difference;
    if (!rst && beat_valid) begin
      if (next_status != 10) begin
        fail("pass beat beyond the expected stream");
      end else if ($isunknown(
              {beat_h_i, beat_h_q, beat_weight, beat_use, beat_carrier, beat_branch, beat_last}
          )) begin
        fail($sformatf("unknown bits in the beat of carrier %0d branch %0d", next_k, next_b));
      end else begin
        difference = ($signed(beat_h_i) - next_hi) * ($signed(beat_h_i) - next_hi) +
            ($signed(beat_h_q) - next_hq) * ($signed(beat_h_q) - next_hq);
        h_error_power = h_error_power + difference;
        if (next_use) begin
          float_error_power = float_error_power + ($signed(beat_h_i) - next_exact_i) ** 2 +
              ($signed(beat_h_q) - next_exact_q) ** 2;
          float_power = float_power + next_exact_i ** 2 + next_exact_q ** 2;
        end
        if (difference > h_error_max) h_error_max = difference;
        if (beat_symbol != next_m || beat_carrier != next_k || beat_branch != next_b) begin
          fail($sformatf(
               "beat %0d is symbol %0d carrier %0d branch %0d, model %0d %0d %0d",
               beat_count,
               beat_symbol,
               beat_carrier,
               beat_branch,
               next_m,
               next_k,
               next_b
               ));
        end else if (difference > H_TOLERANCE * H_TOLERANCE) begin
          fail($sformatf(
               "H of symbol %0d carrier %0d branch %0d: %0d %0d, model %0d %0d",
               next_m,
               next_k,
               next_b,
               $signed(
                   beat_h_i
               ),
               $signed(
                   beat_h_q
               ),
               next_hi,
               next_hq
               ));
        end else if (beat_use != next_use) begin
          fail($sformatf(
               "use of symbol %0d carrier %0d branch %0d: %0d, model %0d",
               next_m,
               next_k,
               next_b,
               beat_use,
               next_use
               ));
        end else if (!weight_close(beat_weight, next_weight[WEIGHT_W-1:0])) begin
          fail($sformatf(
               "weight of symbol %0d branch %0d: %h, model %h",
               next_m,
               next_b,
               beat_weight,
               next_weight
               ));
        end
        if (dlr_valid != beat_use || (beat_use && (dlr_branch != beat_branch
            || dlr_carrier != beat_carrier || dlr_slot != beat_symbol[SLOT_W-1:0]))) begin
          fail("delay-line read not issued with its beat in use");
        end
        if (beat_last_branch != (beat_branch == NB - 1)) fail("last_branch flag wrong");
        beat_count = beat_count + 1;
        beat_cubic = next_cubic;
        read_beat();
        if (beat_last != (next_status != 10 || next_m != beat_symbol)) begin
          fail($sformatf(
               "last flag %0d wrong at symbol %0d carrier %0d branch %0d",
               beat_last,
               beat_symbol,
               beat_carrier,
               beat_branch
               ));
        end
      end
    end
    if (!rst && dlr_valid && !beat_valid) fail("delay-line read without a beat");
    if (!rst && beat_valid && interp_cubic != beat_cubic) begin
      fail($sformatf(
           "interp_cubic %0d in the pass of symbol %0d, model %0d",
           interp_cubic,
           beat_symbol,
           beat_cubic
           ));
    end
    if (rst && $past(
            rst
        ) && (beat_valid || dlw_valid || inv_valid || routed_valid)) begin
      fail("output valid while in reset");
    end
  end

  // CIR transforms
  integer cir_expect_m;
  integer cir_expect_b;
  always @(posedge clk) begin
    integer value_i;
    integer value_q;
    integer point_i;
    integer point_q;
    integer status;
    string  marker;
    if (!rst && inv_valid && inv_ready) begin
      if (cir_points == 0) begin
        status = $fscanf(cir_fd, "%s %d %d\n", marker, cir_expect_m, cir_expect_b);
        if (!inv_first) fail("CIR transform does not start with first");
        if (inv_tag != {KIND_INVERSE, cir_expect_b[BRANCH_W-1:0], cir_expect_m[SYM_W-1:0]}
            || inv_log2n != log2n || $signed(
                inv_exp
            ) != -2) begin
          fail($sformatf(
               "CIR tag %h log2n %0d exp %0d, model symbol %0d branch %0d",
               inv_tag,
               inv_log2n,
               $signed(
                   inv_exp
               ),
               cir_expect_m,
               cir_expect_b
               ));
        end
      end
      if ($isunknown({inv_i, inv_q, inv_first, inv_last})) fail("unknown bits in a CIR point");
      status  = $fscanf(cir_fd, "%d %d\n", value_i, value_q);
      point_i = $signed(inv_i);
      point_q = $signed(inv_q);
      if (point_i - value_i > 12 || value_i - point_i > 12 || point_q - value_q > 12
          || value_q - point_q > 12) begin
        fail($sformatf(
             "CIR point %0d of symbol %0d: %0d %0d, model %0d %0d",
             cir_points,
             cir_expect_m,
             $signed(
                 inv_i
             ),
             $signed(
                 inv_q
             ),
             value_i,
             value_q
             ));
      end
      cir_points = cir_points + 1;
      if (inv_last != (cir_points == (1 << log2n))) fail("CIR last flag wrong");
      if (inv_last) begin
        cir_points = 0;
        cir_transforms = cir_transforms + 1;
      end
    end
  end

  // The FFT grants the inverse transform after a while and then takes every point
  always @(posedge clk) begin
    if (rst) begin
      inv_ready <= 1'b0;
    end else if (inv_valid && inv_ready && inv_last) begin
      inv_ready <= 1'b0;
    end else if (inv_valid && !inv_ready && ($urandom % 16 == 0)) begin
      inv_ready <= 1'b1;
    end
  end

  // Output pressure: pause requests at random
  always @(posedge clk) begin
    if (rst) pass_pause <= 1'b0;
    else if ($urandom % 64 == 0) pass_pause <= ~pass_pause;
  end

  // MER estimates after each pass
  task automatic check_mer(input integer m);
    integer line_m;
    integer b;
    integer mer;
    integer mant;
    integer exp_value;
    integer status;
    integer index;
    real mer_db;
    begin
      for (index = 0; index < branches; index = index + 1) begin
        if (meta_node[m] & (1 << index)) begin
          status = $fscanf(mer_fd, "%d %d %d %d %d\n", line_m, b, mer, mant, exp_value);
          if (status != 5 || line_m != m || b != index) begin
            fail($sformatf("MER file out of step at symbol %0d", m));
          end else if (branch_mer[b*NOISE_W+:NOISE_W] > mer * 1.05 + 2
              || branch_mer[b*NOISE_W+:NOISE_W] < mer / 1.05 - 2) begin
            fail($sformatf(
                 "MER of branch %0d after symbol %0d: %0d, model %0d",
                 b,
                 m,
                 branch_mer[b*NOISE_W+:NOISE_W],
                 mer
                 ));
          end
          // Against the true channel power to noise ratio, once the second
          // difference has nodes and away from the timing step
          if (truth_db > 0.0 && m >= 4 && m < 9) begin
            mer_db = 10.0 * $log10((real'(branch_mer[b*NOISE_W+:NOISE_W]) + 0.5) / true_mer);
            if (magnitude(mer_db) > max_truth_db) max_truth_db = magnitude(mer_db);
            if (magnitude(mer_db) > truth_db) begin
              fail($sformatf("MER of branch %0d after symbol %0d is %.2f dB from the truth", b, m,
                             mer_db));
            end
          end
        end
      end
    end
  endtask

  integer l;
  integer b;
  integer routed_target;

  // Vector files, opened again after a reset
  task automatic open_vectors();
    if (bins_fd != 0) begin
      $fclose(bins_fd);
      $fclose(dlw_fd);
      $fclose(products_fd);
      $fclose(pass_fd);
      $fclose(cir_fd);
      $fclose(mer_fd);
    end
    bins_fd = $fopen({folder, "/bins.txt"}, "r");
    dlw_fd = $fopen({folder, "/dlw.txt"}, "r");
    products_fd = $fopen({folder, "/products.txt"}, "r");
    pass_fd = $fopen({folder, "/pass.txt"}, "r");
    cir_fd = $fopen({folder, "/cir.txt"}, "r");
    mer_fd = $fopen({folder, "/mer.txt"}, "r");
    dlw_count = 0;
    cp_count = 0;
    beat_count = 0;
    cir_points = 0;
    cir_transforms = 0;
    routed_count = 0;
    meta_table = {(META_DEPTH * META_W) {1'b0}};
    node_table = {(META_DEPTH * MAX_BRANCHES) {1'b0}};
    read_beat();
  endtask

  // Play symbols and request each pass once its last node symbol is routed
  task automatic run_symbols(input integer stop_at);
    for (l = 0; l < stop_at; l = l + 1) begin
      write_meta(l);
      timing_drift = meta_drift[l][15:0];
      for (b = 0; b < branches; b = b + 1) begin
        play_transform(l, b);
        repeat ($urandom % 4) @(negedge clk);
      end
      if (l == 3) play_inverse();
      routed_target = (l + 1) * branches;
      while (routed_count < routed_target) @(posedge clk);
      $display("symbol %0d routed at cycle %0d", l, cycle);
      if (l >= 7) begin
        @(negedge clk);
        pass_valid = 1'b1;
        pass_symbol_in = l - 7;
        @(posedge clk);
        while (!pass_ready) @(posedge clk);
        @(negedge clk);
        pass_valid = 1'b0;
        if (l == stop_at - 1 && stop_at < symbols) begin
          return;
        end
        @(posedge pass_done);
        passes_done = passes_done + 1;
        repeat (1500) @(posedge clk);
        while (inv_valid) @(posedge clk);
        check_mer(l - 7);
        $display(
            "pass of symbol %0d done at cycle %0d, %0d beats so far, MER of branch 0 %0d (true %.0f)",
            l - 7, cycle, beat_count, branch_mer[0+:NOISE_W], true_mer);
      end
    end
  endtask

  // Main sequence
  integer status;
  string command;
  string root;
  real model_error_db;
  real true_mer;
  real truth_db = 0.0;
  real max_truth_db = 0.0;
  integer guard_den;
  integer epoch_symbol;
  integer doppler_hz;
  real snr_db;

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "chan_est";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("root=%s", root)) root = ".";
    cubic = $test$plusargs("cubic");
    doppler = $test$plusargs("doppler");
    fir_busy = $test$plusargs("fir_busy");
    if (!$value$plusargs("guard=%d", guard_den)) guard_den = GUARD;
    if (!$value$plusargs("doppler_hz=%d", doppler_hz)) doppler_hz = doppler ? 200 : 0;
    if (!$value$plusargs("snr=%f", snr_db)) snr_db = 25.0;
    if (!$value$plusargs("truth_db=%f", truth_db)) truth_db = 0.0;
    if (!$value$plusargs("epoch_symbol=%d", epoch_symbol)) epoch_symbol = -1;
    folder = "chan_est_vectors";
    command = $sformatf(
        "python3 %s/dv/unit/chan_est/gen_chan_est.py --mode %s --guard %0d --doppler %0d --snr %.1f%s --epoch-symbol %0d --seed %0d --branches %0d --out %s",
        root,
        MODE,
        guard_den,
        doppler_hz,
        snr_db,
        cubic ? " --cubic" : "",
        epoch_symbol,
        seed,
        NB,
        folder
    );
    $display("generating vectors: %s", command);
    if ($system(command) != 0) $fatal(1, "FAIL %s: vector generation failed", test_name);

    status = $fopen({folder, "/config.txt"}, "r");
    if (status == 0) $fatal(1, "FAIL %s: no config", test_name);
    void'($fscanf(
        status, "%d %d %d %d %d %d\n", log2n, carriers, branches, symbols, cfg_guard, passes
    ));
    $fclose(status);
    status = $fopen({folder, "/summary.txt"}, "r");
    void'($fscanf(status, "%f %f\n", model_error_db, true_mer));
    $fclose(status);
    $readmemh({folder, "/cmap.txt"}, cmap_mem);
    status = $fopen({folder, "/meta.txt"}, "r");
    for (l = 0; l < symbols; l = l + 1) begin
      void'($fscanf(status, "%d %d %d %d", b, meta_mask[l], meta_offset[l], meta_drift[l]));
      for (b = 0; b < branches; b = b + 1) void'($fscanf(status, "%d", meta_exp[l][b]));
      void'($fscanf(status, "%d %d", meta_node[l], meta_epoch[l]));
    end
    $fclose(status);
    guard_code = cfg_guard[1:0];
    rx_mode = (log2n == LOG2N_8K);
    fir_table = FIR_DEFAULT;
    open_vectors();
    repeat (5) @(posedge clk);
    rst = 1'b0;
    repeat (3) @(posedge clk);

    // Reset in the middle of a pass, then everything again from the first cycle after it
    if ($test$plusargs("reset_mid_pass")) begin
      run_symbols(10);
      repeat (200 + $urandom % 2000) @(posedge clk);
      $display("reset in the middle of the pass at cycle %0d", cycle);
      @(negedge clk);
      rst = 1'b1;
      repeat (3) @(negedge clk);
      rst = 1'b0;
      open_vectors();
    end

    run_symbols(symbols);
    repeat (100) @(posedge clk);

    // Summary
    if (dlw_count != symbols * branches * carriers)
      fail($sformatf("%0d delay-line writes", dlw_count));
    if (cp_count != (symbols - 1) * branches) fail($sformatf("%0d product reports", cp_count));
    if (next_status == 10) fail("pass stream ended early");
    if (cir_transforms != passes) fail($sformatf("%0d CIR transforms", cir_transforms));
    $display("H against the model: worst squared error %0d, mean %.3f LSB^2 over %0d beats",
             h_error_max, h_error_power / beat_count, beat_count);
    $display("H against the same algorithm without rounding: %.2f dB", 10.0 * $log10
             (float_error_power / float_power));
    $display("model estimate against the true channel %.2f dB", model_error_db);
    $display("FIR tap loads: %0d whole, %0d abandoned, %0d passes checked against set %0d",
             tap_loads, tap_loads_abandoned, passes_checked, guard_code);
    if (tap_loads == 0) fail("no FIR tap load");
    if (passes_checked == 0) fail("no pass checked against its FIR set");
    if (fir_busy && tap_loads_abandoned == 0) fail("no tap load met a change of the active sets");
    if (truth_db > 0.0) begin
      $display("MER estimates within %.2f dB of the truth (limit %.2f dB)", max_truth_db, truth_db);
    end
    if (errors == 0) begin
      $display("PASS %s", test_name);
    end else begin
      $error("FAIL %s: %0d errors", test_name, errors);
    end
    $finish;
  end

endmodule
