// Front-end widths, arithmetic constants and schedule

// INPUT FIFO
localparam integer FE_FIFO_ADDR_BITS = 3;
localparam integer FE_FIFO_PTR_BITS = 4;  // address and wrap bit
localparam integer FE_FIFO_ENTRY_BITS = 24;  // three bands of I and Q codes
localparam integer FE_SYNC_STAGES = 2;
localparam integer FE_BLOCK_INPUT_BITS = 10;  // input samples a block, as a power of two

// DC REMOVAL
localparam integer FE_LEVEL_BITS = 5;  // input level 2c + 1
localparam integer FE_DC_BITS = 24;
localparam integer FE_DC_SHIFT_BITS = 4;
localparam integer FE_Y_SCALE_SHIFT = 4;  // y = 16x
localparam integer FE_DC_SCALE_SHIFT = 12;  // dc target 4096x
localparam integer FE_DC_OUT_SHIFT = 8;  // dc >>> 8 in units of y
localparam integer FE_Y_BITS = 10;  // |y| <= 480

// HALF-BAND
// Only the odd taps (3, -25, 150, 150, -25, 3) and the centre tap 256 are
// non-zero, so five odd inputs and two even inputs are kept per component.
localparam integer FE_HB_ODD_TAPS = 5;
localparam integer FE_HB_EVEN_TAPS = 2;
localparam integer FE_Z_BITS = 20;  // |z| <= 612 x 480
localparam integer FE_HB_SHIFT_BITS = 4;
localparam integer FE_HB_SOURCE_BITS = 3;
localparam [2:0] FE_HB_SOURCE_ODD0 = 3'd0;  // newest odd input
localparam [2:0] FE_HB_SOURCE_ODD1 = 3'd1;
localparam [2:0] FE_HB_SOURCE_ODD2 = 3'd2;
localparam [2:0] FE_HB_SOURCE_ODD3 = 3'd3;
localparam [2:0] FE_HB_SOURCE_ODD4 = 3'd4;
localparam [2:0] FE_HB_SOURCE_EVEN1 = 3'd5;  // even input before the newest
localparam integer FE_HB_STEP_BITS = 5;
localparam integer FE_HB_STEPS = 19;

// REQUANTIZATION
localparam integer FE_PRODUCT_BITS = 28;  // |z G| < 2^27
localparam integer FE_GAIN_NIBBLE_BITS = 4;
localparam integer FE_GAIN_ROUND = 262144;  // 2^18
localparam integer FE_GAIN_SHIFT = 19;
localparam integer FE_SCALED_BITS = 9;

// SCHEDULE
// Cycles count from the fe_input_valid of an odd input (0) to the end of the
// following even slot (25). Q runs one cycle behind I in every shared unit.
localparam integer FE_CYCLE_BITS = 5;
localparam integer FE_CYCLE_EVEN = 13;  // fe_input_valid of the even input
localparam integer FE_CYCLE_MAC_FIRST = 5;  // first MAC step of I, newest odd input in place
localparam integer FE_TRACK_LATENCY = 12;  // track_valid after the odd fe_input_valid
localparam integer FE_ACQ_LATENCY = 3;  // acq_valid after track_valid of sample 10k + 9

// PULSE BLANKING
localparam integer FE_MAGNITUDE_BITS = 5;  // |2cI + 1| + |2cQ + 1|, 2 to 30
localparam integer FE_HOLD_BITS = 10;
localparam integer FE_WINDOW_AGE_BITS = 4;
localparam integer FE_HB_WINDOW = 11;  // inputs 2m - 9 to 2m + 1 of tracking sample m

// NOTCH
localparam integer FE_NOTCH_SECTIONS = 2;
localparam integer FE_NOTCH_STATE_BITS = 16;
localparam integer FE_NOTCH_RESIDUAL_BITS = 12;
localparam integer FE_NOTCH_THETA_BITS = 20;
localparam integer FE_NOTCH_DEPTH_BITS = 16;
localparam integer FE_NOTCH_RATE_BITS = 4;
localparam integer FE_NOTCH_START_BITS = 10;
localparam integer FE_NOTCH_POLE_SHIFT = 5;  // pole radius 1 - 2^-5
localparam integer FE_NOTCH_DEPTH_SHIFT = 6;
localparam integer FE_NOTCH_TABLE_BITS = 8;  // quarter-wave index
localparam integer FE_NOTCH_TRIG_BITS = 12;  // signed C and S, 2047 full scale
localparam integer FE_NOTCH_TRIG_SHIFT = 11;
localparam integer FE_NOTCH_PRODUCT_BITS = 28;
localparam integer FE_NOTCH_OUTPUT_MAX = 511;

// Slot phases of section 0, section 1 one phase later. Phase 13 is phase 0
// of the next slot.
localparam integer FE_NOTCH_PHASE_RESIDUAL = 2;  // eI, x from DC removal
localparam integer FE_NOTCH_PHASE_DIRECTION = 5;  // g and a
localparam integer FE_NOTCH_PHASE_THETA = 6;  // theta and a - D
localparam integer FE_NOTCH_PHASE_DEPTH = 7;  // D
localparam integer FE_NOTCH_PHASE_TABLE0 = 7;  // C and S of section 0
localparam integer FE_NOTCH_PHASE_TABLE1 = 10;  // C and S of section 1
localparam integer FE_NOTCH_PHASE_MULTIPLY0 = 8;  // products of tI, section 0
localparam integer FE_NOTCH_PHASE_MULTIPLY1 = 11;  // products of tI, section 1

// HISTOGRAMS
localparam integer FE_HIST_LEVELS = 16;
localparam integer FE_HIST_ADDR_BITS = 5;  // bank, code
localparam integer FE_HIST_COUNT_BITS = 23;
localparam integer FE_HIST_WORD_BITS = 46;  // Q count 45:23, I count 22:0
localparam integer FE_HIST_DEPTH = 32;
localparam integer FE_HIST_LENGTH_BITS = 4;
localparam integer FE_HIST_LENGTH_MAX = 14;
localparam integer FE_HIST_WINDOW_MIN_BITS = 8;  // window 2^(8 + length)
localparam integer FE_HIST_STATUS_BITS = 16;
localparam integer FE_HIST_INDEX_BITS = 5;  // component 4, code 3:0
localparam integer FE_HIST_PHASE_READ_I = 1;  // word registered in 2, written in 3
localparam integer FE_HIST_PHASE_READ_Q = 4;  // word registered in 5, written in 6
localparam integer FE_HIST_PHASE_SWAP = 7;
localparam integer FE_HIST_PHASE_READ_HOST = 8;  // word registered in 9

// CIC
localparam integer FE_CIC_RATIO = 10;
localparam integer FE_CIC_COUNT_BITS = 4;
localparam integer FE_CIC_SUM_BITS = 8;  // -70 to 70
localparam integer FE_CIC_SCALED_BITS = 7;  // (5 sigma + 8) >>> 4
localparam integer FE_CIC_ROUND = 8;
localparam integer FE_CIC_SHIFT = 4;

// FRONT-END UNIT PAGE
localparam integer FE_PAGE_ADDR_BITS = 6;
localparam [5:0] FE_BLANK_CTRL_OFFSET = 6'h00;
localparam [5:0] FE_NOTCH0_CTRL_OFFSET = 6'h04;
localparam [5:0] FE_NOTCH1_CTRL_OFFSET = 6'h08;
localparam [5:0] FE_HIST_CTRL_OFFSET = 6'h0C;
localparam [5:0] FE_NOTCH0_FREQ_OFFSET = 6'h10;
localparam [5:0] FE_NOTCH0_DEPTH_OFFSET = 6'h14;
localparam [5:0] FE_NOTCH1_FREQ_OFFSET = 6'h18;
localparam [5:0] FE_NOTCH1_DEPTH_OFFSET = 6'h1C;
localparam [5:0] FE_HIST_STATUS_OFFSET = 6'h20;
localparam [5:0] FE_HIST_INDEX_OFFSET = 6'h24;
localparam [5:0] FE_HIST_DATA_OFFSET = 6'h28;
localparam integer FE_CTRL_ENABLE_BIT = 0;
localparam integer FE_BLANK_THRESHOLD_LSB = 4;
localparam integer FE_BLANK_HOLD_LSB = 16;
localparam integer FE_NOTCH_RATE_LSB = 4;
localparam integer FE_NOTCH_START_LSB = 16;
localparam integer FE_HIST_LENGTH_LSB = 8;
localparam integer FE_BLANK_SETTING_BITS = 16;  // hold, threshold, enable
localparam integer FE_NOTCH_SETTING_BITS = 15;  // start, rate, enable
localparam integer FE_HIST_SETTING_BITS = 5;  // length, enable
