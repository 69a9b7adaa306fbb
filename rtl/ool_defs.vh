// Oolite-DEMOD shared definitions
//
// Included inside module bodies, so every name here is a localparam of the
// including module. Each module uses only some of them.
/* verilator lint_off UNUSEDPARAM */

// Block limits
localparam integer MAX_BRANCHES = 4;
localparam integer BRANCH_W = 2;
localparam integer SAMPLE_CNT_W = 32;
localparam integer SYM_W = 16;
localparam integer CARRIER_W = 13;
localparam integer BIN_W = 13;
localparam integer LOG2N_W = 4;
localparam integer LOG2N_2K = 11;
localparam integer LOG2N_8K = 13;
localparam integer CARRIERS_2K = 1705;
localparam integer CARRIERS_8K = 6817;
localparam integer CENTRE_2K = 852;
localparam integer CENTRE_8K = 3408;
localparam integer SP_SPACING = 12;
localparam integer SP_STEP = 3;
localparam integer SLOTS = 8;
localparam integer SLOT_W = 3;
localparam integer COMBINE_DELAY = 7;

// Sample formats
localparam integer ADC_W = 12;
localparam integer GAIN_W = 8;
localparam integer SAMPLE_W = 12;
localparam integer NCO_W = 32;
localparam integer RATE_W = 32;

// FFT formats
localparam integer FFT_DW = 18;
localparam integer FFT_TW_W = 16;
localparam integer EXP_W = 6;
localparam integer FFT_TAG_W = 1 + BRANCH_W + SYM_W;
localparam integer TAG_KIND_LSB = BRANCH_W + SYM_W;
localparam integer TAG_BRANCH_LSB = SYM_W;
localparam integer TAG_SYMBOL_LSB = 0;
localparam [0:0] KIND_FORWARD = 1'b0;
localparam [0:0] KIND_INVERSE = 1'b1;

// Cell formats
localparam integer CELL_W = 16;
localparam integer CELL_FRAC = 12;
localparam integer H_W = 16;
localparam integer WEIGHT_W = 21;
localparam integer WEIGHT_MANT_W = 16;
localparam integer WEIGHT_EXP_W = 5;
localparam integer CSI_W = 16;
localparam integer CSI_FRAC = 4;
localparam integer ACC_W = 32;
localparam integer NOISE_W = 16;

// Carrier map entry
localparam integer CMAP_W = 3;
localparam integer CMAP_CP = 0;
localparam integer CMAP_TPS = 1;
localparam integer CMAP_SIGN = 2;

// Output beat
localparam integer AXIS_DATA_W = 64;
localparam integer AXIS_USER_W = 18;
localparam integer BEAT_I_LSB = 0;
localparam integer BEAT_Q_LSB = 16;
localparam integer BEAT_CSI_LSB = 32;
localparam integer BEAT_CARRIER_LSB = 48;
localparam integer BEAT_IMPULSE = 61;
localparam integer BEAT_ERASURE = 62;
localparam integer BEAT_CASCADE = 63;
localparam integer USER_SYMBOL_LSB = 0;
localparam integer USER_SOS = 16;
localparam integer USER_OVERFLOW = 17;
localparam integer CELL_FLAGS_W = 3;
localparam integer FLAG_IMPULSE = 0;
localparam integer FLAG_ERASURE = 1;
localparam integer FLAG_CASCADE = 2;

// Guard codes
localparam [1:0] GUARD_1_32 = 2'd0;
localparam [1:0] GUARD_1_16 = 2'd1;
localparam [1:0] GUARD_1_8 = 2'd2;
localparam [1:0] GUARD_1_4 = 2'd3;
localparam [0:0] MODE_2K = 1'b0;
localparam [0:0] MODE_8K = 1'b1;

// Global states
localparam integer GSTATE_W = 3;
localparam [2:0] GST_IDLE = 3'd0;
localparam [2:0] GST_ACQUIRE = 3'd1;
localparam [2:0] GST_TRACK = 3'd2;
localparam [2:0] GST_LOCKED = 3'd3;
localparam [2:0] GST_DRAIN = 3'd4;

// Branch states
localparam integer BSTATE_W = 2;
localparam [1:0] BST_OFF = 2'd0;
localparam [1:0] BST_LOST = 2'd1;
localparam [1:0] BST_RECOVERING = 2'd2;
localparam [1:0] BST_VALID = 2'd3;

// Symbol metadata entry, indexed by symbol index mod 16
localparam integer META_DEPTH = 16;
localparam integer BLANK_CNT_W = 14;
localparam integer OFFSET_W = 16;
localparam integer META_INDEX_LSB = 0;
localparam integer META_MODE = META_INDEX_LSB + SYM_W;
localparam integer META_GUARD_LSB = META_MODE + 1;
localparam integer META_VALID_LSB = META_GUARD_LSB + 2;
localparam integer META_EXP_LSB = META_VALID_LSB + MAX_BRANCHES;
localparam integer META_BLANK_LSB = META_EXP_LSB + MAX_BRANCHES * EXP_W;
localparam integer META_OFFSET_LSB = META_BLANK_LSB + MAX_BRANCHES * BLANK_CNT_W;
localparam integer META_PHASE_LSB = META_OFFSET_LSB + OFFSET_W;
localparam integer META_CASCADE = META_PHASE_LSB + 2;
localparam integer META_SEND = META_CASCADE + 1;
localparam integer META_LIVE = META_SEND + 1;
localparam integer META_IMPULSE_LSB = META_LIVE + 1;
localparam integer EPOCH_W = 4;
localparam integer META_EPOCH_LSB = META_IMPULSE_LSB + MAX_BRANCHES;
localparam integer META_W = META_EPOCH_LSB + EPOCH_W;

// Capture configuration, core to ADC domain
localparam integer CAPCFG_TARGET_LSB = 0;
localparam integer CAPCFG_LOSS_LSB = 12;
localparam integer CAPCFG_DEADBAND_LSB = 24;
localparam integer CAPCFG_IMP_MULT_LSB = 28;
localparam integer CAPCFG_BLANK_EN = 32;
localparam integer CAPCFG_TRACKING = 33;
localparam integer CAPCFG_PERIOD_LSB = 34;
localparam integer CAPCFG_PERIOD_W = 16;
localparam integer CAPCFG_ENABLE_LSB = 50;
localparam integer CAPCFG_IMP_LEARN_LSB = 54;
localparam integer CAPCFG_W = 58;

// Capture status per branch, ADC domain to core
localparam integer CAPSTAT_GAIN_LSB = 0;
localparam integer CAPSTAT_POWER_LSB = 8;
localparam integer CAPSTAT_CLIPS_LSB = 24;
localparam integer CAPSTAT_IMPULSES_LSB = 40;
localparam integer CAPSTAT_LEARNED = 56;
localparam integer CAPSTAT_LOSS = 57;
localparam integer CAPSTAT_W = 58;

// Interrupt sources
localparam integer IRQ_W = 9;
localparam integer IRQ_LOCK = 0;
localparam integer IRQ_LOSS = 1;
localparam integer IRQ_EXCLUDED = 2;
localparam integer IRQ_READMITTED = 3;
localparam integer IRQ_CASC_DROP = 4;
localparam integer IRQ_OUT_OVERFLOW = 5;
localparam integer IRQ_SECDED = 6;
localparam integer IRQ_IMPULSE = 7;
localparam integer IRQ_TPS_OVERFLOW = 8;

// Lock history events
localparam integer EVENT_W = 4;
localparam [3:0] EV_LOCK = 4'd1;
localparam [3:0] EV_LOSS = 4'd2;
localparam [3:0] EV_EXCLUDED = 4'd3;
localparam [3:0] EV_RECOVERING = 4'd4;
localparam [3:0] EV_READMITTED = 4'd5;
localparam [3:0] EV_MODE_CHANGE = 4'd6;
localparam [3:0] EV_SAMPLE_BREAK = 4'd7;
localparam [3:0] EV_DRAIN_DONE = 4'd8;
localparam [3:0] EV_ACQ_FAIL = 4'd9;

// Event counters kept by the host
localparam integer CNT_W = 16;
localparam integer CNT_LOCK = 0;
localparam integer CNT_LOSS = 1;
localparam integer CNT_EXCLUDED = 2;
localparam integer CNT_READMITTED = 3;
localparam integer CNT_CASC_CRC = 4;
localparam integer CNT_CASC_LATE = 5;
localparam integer CNT_CASC_INDEX = 6;
localparam integer CNT_CASC_INCOMPLETE = 7;
localparam integer CNT_OUT_DROPPED = 8;
localparam integer CNT_SECDED_CORRECTED = 9;
localparam integer CNT_SECDED_UNCORRECTABLE = 10;
localparam integer CNT_SAMPLE_OVERFLOW = 11;
localparam integer CNT_SAMPLE_BREAK = 12;
localparam integer CNT_TPS_OVERFLOW = 13;
localparam integer CNT_OUT_OVERFLOW = 14;
localparam integer CNT_CASC_DUPLICATE = 15;

// Fixed latencies between units
localparam integer DL_READ_LATENCY = 3;
localparam integer CMAP_READ_LATENCY = 1;
localparam integer FIR_SETS = 4;
localparam integer FIR_TAPS = 49;
localparam integer FIR_COEF_W = 16;
/* verilator lint_on UNUSEDPARAM */
