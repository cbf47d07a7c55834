// Engine constants

// SAMPLE MARKS
localparam [3:0] MARK_I_CODE = ML_SAMPLE_MARK_I[3:0];
localparam [3:0] MARK_Q_GAP_CODE = ML_SAMPLE_MARK_Q_GAP[3:0];
localparam [3:0] MARK_Q_BLANK_CODE = ML_SAMPLE_MARK_Q_BLANK[3:0];

// DATAPATH WIDTHS
localparam integer WIPE_BITS = 6;  // I C + Q S, at most 24 in magnitude
localparam integer BASE_BITS = 10;  // code fraction plus dither, 1/256 chip
localparam integer QUADRANT_BITS = 3;  // carrier phase bits that pick C and S
localparam integer REPLICA_TOP_BITS = 8;  // fraction and dither bits used by the replicas
localparam [3:0] DITHER_TOP_SHIFT = 4'd9;  // d = 2 (u >> (9 - k)) - (2^(k-1) - 1)
localparam [3:0] DITHER_SHIFT_LIMIT = ML_DITHER_SHIFT_MAX[3:0];

// WINDOW
localparam integer NEXT_PROMPT_MS_BIT = 3 * ML_WINDOW_ENTRY_BITS + WIN_MS_START_BIT;  // entry 3

// EPOCH
localparam [15:0] FIRST_EPOCH = 16'd1;  // epoch field of the dump after the started one

// CONTEXT WORDS AS 4-BIT INDICES
localparam [3:0] WORD_CONFIG = CTX_W_CONFIG[3:0];
localparam [3:0] WORD_CORR = CTX_W_CORR[3:0];
localparam [3:0] WORD_PENDING = CTX_W_NCO_PENDING[3:0];
localparam [3:0] WORD_PHASE = CTX_W_PHASE[3:0];
localparam [3:0] WORD_RATE = CTX_W_RATE[3:0];
localparam [3:0] WORD_CODE = CTX_W_CODE[3:0];
localparam [3:0] WORD_ACC0 = CTX_W_ACC0[3:0];
localparam [3:0] WORD_ACC1 = CTX_W_ACC1[3:0];
localparam [3:0] WORD_ACC2 = CTX_W_ACC2[3:0];
localparam [3:0] WORD_ACC3 = CTX_W_ACC3[3:0];
localparam [3:0] WORD_CL = CTX_W_CL[3:0];
