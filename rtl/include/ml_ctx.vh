// Channel context layout, ten 128-bit words a channel

// WORD INDICES
localparam integer CTX_W_CONFIG = 0;  // command-owned
localparam integer CTX_W_CORR = 1;  // command-owned
localparam integer CTX_W_NCO_PENDING = 2;  // command-owned
localparam integer CTX_W_PHASE = 3;  // engine-owned from here on
localparam integer CTX_W_RATE = 4;
localparam integer CTX_W_CODE = 5;
localparam integer CTX_W_ACC0 = 6;
localparam integer CTX_W_ACC1 = 7;
localparam integer CTX_W_ACC2 = 8;
localparam integer CTX_W_ACC3 = 9;
localparam integer CTX_FIRST_DYNAMIC = 3;

// WORD 0 LANES
localparam integer CTX_LANE_CFG = 0;  // word 0 lane 0
localparam integer CTX_LANE_START = 1;  // word 0 lane 1
localparam integer CTX_LANE_INIT0 = 2;  // word 0 lane 2
localparam integer CTX_LANE_INIT1 = 3;  // word 0 lane 3
// word 1 lanes 0 to 3 hold correlators 0/1, 2/3, 4/5, 6/7
localparam integer CTX_LANE_INIT2 = 8;  // word 2 lane 0
localparam integer CTX_LANE_PEND_CARRIER = 9;  // word 2 lane 1
localparam integer CTX_LANE_PEND_CODE = 10;  // word 2 lane 2
localparam integer CTX_LANE_PEND_BLOCK = 11;  // word 2 lane 3
localparam integer CTX_CONFIG_LANES = 12;
localparam integer CTX_LANE_WEIL = 40;  // pilot arm w and p, held apart from the ten words
localparam integer CTX_LANES = 41;

// CFG LANE FIELDS
localparam integer CFG_PROFILE_LSB = 0;  // 2 bits
localparam integer CFG_DUMP_MS_LSB = 2;  // 5 bits, 1 to 20
localparam integer CFG_DITHER_LSB = 7;  // 4 bits, 0 to 8
localparam integer CFG_DITHER_BITS = 4;
localparam integer CFG_GATE_LSB = 11;  // 8 bits, gate half width in 1/256 chip
localparam integer CFG_GATE_BITS = 8;
localparam integer CFG_RAW_LOG_BIT = 19;
localparam integer CFG_USED_BITS = 20;  // bits 31:20 reserved, must be zero

// CORRELATOR FIELDS, 16 BITS EACH
localparam integer CORR_FIELD_BITS = 16;
localparam integer CORR_OFFSET_LSB = 0;  // 11 bits signed, 1/256 chip
localparam integer CORR_ARM_BIT = 11;  // 0 data arm, 1 pilot arm
localparam integer CORR_KIND_BIT = 12;  // 0 point, 1 gated
localparam integer CORR_BOC11_BIT = 13;  // BOC(1,1)-only reference on a TMBOC arm
localparam integer CORR_USED_BITS = 14;

// WORD 3: PHASES
localparam integer CTX_CARRIER_PHASE_LSB = 0;
localparam integer CTX_CARRIER_CYCLES_LSB = 32;
localparam integer CTX_CODE_FRACTION_LSB = 64;
localparam integer CTX_CHIP_COUNT_LSB = 96;

// WORD 4: RATES, DITHER, WINDOW
localparam integer CTX_CARRIER_RATE_LSB = 0;
localparam integer CTX_CODE_RATE_LSB = 32;
localparam integer CTX_DITHER_STATE_LSB = 64;
localparam integer CTX_WINDOW_LSB = 96;  // 25 bits
localparam integer CTX_DUMP_MS_COUNT_LSB = 121;  // 5 bits
localparam integer CTX_FLAG_STARTED_BIT = 126;
localparam integer CTX_FLAG_LATE_BIT = 127;

// WEIL LANES: INIT2 HOLDS THE DATA ARM, THE WEIL LANE THE PILOT ARM
localparam integer WEIL_W_LSB = 0;  // 13 bits
localparam integer WEIL_P_LSB = 13;  // 14 bits
// INIT0 AND INIT1 IN WEIL MODE: OVERLAY LFSR 0 AND 1
localparam integer OVL_INIT_LSB = 0;  // 11 bits
localparam integer OVL_TAPS_LSB = 11;  // 11 bits

// WEIL LANE STORAGE
// Channel c keeps its Weil lane in lane c mod 4 of array word 240 + c / 4.
localparam integer CTX_WEIL_BASE = 240;
localparam integer CTX_W_WEIL = 11;  // load index, the lane arrives in bits 31:0

// WORD 5: CODE GENERATOR
localparam integer CTX_LFSR0_LSB = 0;
localparam integer CTX_LFSR1_LSB = 27;
localparam integer CTX_LFSR2_LSB = 54;
localparam integer CTX_COUNT0_LSB = 81;  // 20 bits
localparam integer CTX_COUNT0_BITS = 20;
localparam integer CTX_COUNT1_LSB = 101;  // 14 bits
localparam integer CTX_COUNT1_BITS = 14;
localparam integer CTX_COUNT2_LSB = 115;  // 13 bits
localparam integer CTX_COUNT2_BITS = 13;
// Word 5 in Weil mode. LFSR 0 and 1 hold the overlay states, counter 0 the overlay
// count, and the LFSR 2 field the code index and TMBOC slot of window entry 0.
localparam integer CTX_OVERLAY0_LSB = 0;  // 11 bits
localparam integer CTX_OVERLAY1_LSB = 27;  // 11 bits
localparam integer CTX_WEIL_INDEX_LSB = 54;  // 14 bits, T
localparam integer CTX_WEIL_SLOT_LSB = 68;  // 6 bits
localparam integer CTX_OVERLAY_COUNT_LSB = 81;  // 11 bits

// WORDS 6 TO 9: ACCUMULATORS AND COUNTERS
// Word 6 + k holds correlators 2k and 2k + 1 as I, Q, I, Q from bit 0 up.
localparam integer CTX_ACC_PER_WORD = 4;
localparam integer CTX_ACC_BITS_PER_WORD = 108;
localparam integer CTX_GEN_MS_CHIP_LSB = 108;  // word 6, 14 bits
localparam integer CTX_SEC_INDEX0_LSB = 122;  // word 6, 5 bits
localparam integer CTX_GEN_PARITY_BIT = 127;  // word 6
localparam integer CTX_GAP_COUNT_LSB = 108;  // word 7, 10 bits
localparam integer CTX_BLANK_COUNT_LSB = 118;  // word 7, 10 bits
localparam integer CTX_EPOCH_COUNT_LSB = 108;  // word 8, 16 bits
localparam integer CTX_FLAG_REPLACED_BIT = 124;  // word 8
localparam integer CTX_FLAG_OVERRUN_BIT = 125;  // word 8
localparam integer CTX_FLAG_CL_BIT = 126;  // word 8, CL state installed in the slot
localparam integer CTX_SEC_INDEX1_LSB = 108;  // word 9, 5 bits
localparam integer CTX_LAST_BLOCK_LSB = 113;  // word 9, 15 bits
localparam integer CTX_LAST_BLOCK_BITS = 15;

// CL ENTRY, LOAD INDEX 10, NEVER STORED
localparam integer CTX_W_CL = 10;
localparam integer CL_WORD_STATE_LSB = 0;  // 27 bits, LFSR 0
localparam integer CL_WORD_COUNT_LSB = 32;  // 20 bits, counter 0
localparam integer CL_WORD_EPOCH_LSB = 64;  // 16 bits
localparam integer CL_WORD_STATE1_LSB = 96;  // 11 bits, overlay LFSR 1 of an overlay entry

// WINDOW ENTRY FIELDS, ENTRY 0 IS PROMPT - 2
localparam integer WIN_ARM0_LSB = 0;  // 2-bit reference
localparam integer WIN_ARM1_LSB = 2;
localparam integer WIN_MS_START_BIT = 4;
localparam [1:0] REF_ZERO = 2'b00;
localparam [1:0] REF_PLUS = 2'b01;
localparam [1:0] REF_MINUS = 2'b11;
