// Symbol path registers, encodings and channel state layout

// REGISTERS
localparam [15:0] REG_SYM_POLY = 16'h0700;
localparam [15:0] REG_SYM_SYNC = 16'h0704;
localparam [15:0] REG_SYM_DETECT = 16'h0708;
localparam [15:0] REG_SYM_SELECT = 16'h0710;
localparam [15:0] REG_SYM_CONFIG = 16'h0714;
localparam [15:0] REG_SYM_STATUS = 16'h0718;
localparam [15:0] REG_SYM_COUNTER_BASE = 16'h0720;  // + 4 x counter
localparam integer SYM_COUNTERS = 8;
localparam integer SYM_COUNTER_BITS = 16;
localparam integer SYM_COUNTER_INDEX_BITS = 3;
localparam integer SYM_COUNT_ACCEPTED = 0;
localparam integer SYM_COUNT_STALE = 1;
localparam integer SYM_COUNT_ERASED = 2;
localparam integer SYM_COUNT_LATE = 3;
localparam integer SYM_COUNT_RESYNCS = 4;
localparam integer SYM_COUNT_IGNORED = 5;
localparam integer SYM_COUNT_RECORDS = 6;
localparam integer SYM_COUNT_STEPS = 7;

// REGISTER FIELDS
localparam integer SYM_POLY_BITS = 7;
localparam integer POLY_G1_LSB = 0;
localparam integer POLY_G2_LSB = 8;
localparam integer SYNC_THRESHOLD_LSB = 0;  // 6 bits
localparam integer SYNC_THRESHOLD_BITS = 6;
localparam integer SYNC_SECONDARY_LSB = 16;  // 10 bits, chip i in bit 16 + i
localparam integer SYNC_THRESHOLD_RESET = 16;
localparam integer DETECT_POWER_DUMPS_LSB = 0;  // 8 bits
localparam integer DETECT_MESSAGE_STEPS_LSB = 8;  // 8 bits
localparam integer DETECT_CODED_SHIFT_LSB = 16;  // 3 bits
localparam integer DETECT_MESSAGE_LEVEL_LSB = 20;  // 4 bits
localparam integer DETECT_WINDOW_BITS = 8;
localparam integer DETECT_SHIFT_BITS = 3;
localparam integer DETECT_LEVEL_BITS = 4;
localparam integer POWER_DUMPS_RESET = 32;
localparam integer MESSAGE_STEPS_RESET = 64;
localparam integer CODED_SHIFT_RESET = 4;
localparam integer MESSAGE_LEVEL_RESET = 4;
localparam integer SELECT_BITS = 7;  // band 6:5, channel 4:0
localparam integer CONFIG_MODE_LSB = 0;  // 3 bits
localparam integer CONFIG_SHORT_BIT = 3;
localparam integer CONFIG_SHIFT_LSB = 4;  // 4 bits
localparam integer CONFIG_BITS = 8;
localparam integer STATUS_STARTED_BIT = 0;
localparam integer STATUS_SYNC_BIT = 1;
localparam integer STATUS_L2_LSB = 2;  // 2 bits
localparam integer STATUS_MESSAGE_LSB = 4;  // 2 bits
localparam integer STATUS_PAIR_BIT = 6;
localparam integer STATUS_FAIL_BIT = 7;
localparam integer STATUS_BITS = 8;
localparam integer STATUS_L2_BITS = 2;  // detection state of L2
localparam integer STATUS_MESSAGE_BITS = 2;  // coded or uncoded decision
localparam integer SYM_SOURCE_BITS = 2;  // source of a decoded-bit record

// MODES
localparam integer SYM_MODE_BITS = 3;
localparam [SYM_MODE_BITS-1:0] SYM_MODE_OFF = 3'd0;
localparam [SYM_MODE_BITS-1:0] SYM_MODE_CA = 3'd1;
localparam [SYM_MODE_BITS-1:0] SYM_MODE_CM = 3'd2;
localparam [SYM_MODE_BITS-1:0] SYM_MODE_L5 = 3'd3;
localparam [SYM_MODE_BITS-1:0] SYM_MODE_DETECT = 3'd4;
localparam [SYM_MODE_BITS-1:0] SYM_MODE_L1C = 3'd5;

// RESULTS
localparam [STATUS_L2_BITS-1:0] SYM_L2_NONE = 2'd0;
localparam [STATUS_L2_BITS-1:0] SYM_L2_L2C = 2'd1;
localparam [STATUS_L2_BITS-1:0] SYM_L2_CA = 2'd2;
localparam [STATUS_L2_BITS-1:0] SYM_L2_UNDECIDED = 2'd3;
localparam [STATUS_MESSAGE_BITS-1:0] SYM_MESSAGE_UNKNOWN = 2'd0;
localparam [STATUS_MESSAGE_BITS-1:0] SYM_MESSAGE_CODED = 2'd1;
localparam [STATUS_MESSAGE_BITS-1:0] SYM_MESSAGE_UNCODED = 2'd2;

// LIMITS
localparam integer SYM_GAP_MAX = 8;
localparam integer SYM_SECONDARY_CONFIRM = 3;
localparam integer SYM_SECONDARY_CHIPS = 10;
localparam integer SYM_BIT_VALUES = 20;  // 1 ms values a C/A bit
localparam integer SYM_L5_VALUES = 10;  // 1 ms values an L5 symbol
localparam integer SYM_CLEAR_CYCLES = 136;
localparam integer SYM_CHANNEL_INDEX_BITS = 7;  // 32 x band + channel
localparam integer SYM_VALUE_BITS = 16;  // soft value field
localparam integer SYM_KIND_BITS = 2;  // soft kind field
localparam integer SYM_SLOT_BITS = 6;  // decoder slot, L5 flag and channel
localparam integer SYM_BIN_BITS = 6;
localparam integer SYM_BIN_MAX = 63;
localparam integer SYM_SUM_BITS = 21;
localparam integer SYM_MAGNITUDE_BITS = 3;
localparam integer SYM_MAGNITUDE_MAX = 7;
localparam integer SYM_SHIFT_BITS = 4;
localparam integer SYM_POWER_BITS = 24;
localparam integer SYM_STAT_BITS = 12;  // growth and magnitude sums
localparam integer GAP_BITS = 4;  // zero values placed before a value, up to SYM_GAP_MAX
localparam integer SPAN_BITS = 10;  // epochs spanned by an appended bit

// VITERBI
localparam integer VIT_STATES = 64;
localparam integer VIT_STATE_BITS = 6;
localparam integer VIT_METRIC_BITS = 8;
localparam integer VIT_WORD_METRICS = 8;  // metrics a 64-bit word
localparam integer VIT_WORDS = 8;  // words a metric set
localparam integer VIT_DEPTH = 32;  // decision steps kept
localparam integer VIT_DEPTH_BITS = 5;
localparam integer VIT_TRACE_MOVES = 31;

// RECORDS
localparam [3:0] REC_DETECTION = 4'd7;
localparam integer SYM_RECORD_BITS = 32;
localparam integer DECODED_EPOCH_LSB = 16;
localparam integer DECODED_COUNT_LSB = 32;
localparam integer DECODED_COUNT_BITS = 9;
localparam integer DECODED_SOURCE_LSB = 41;  // 2 bits
localparam integer DECODED_UNCONFIRMED_LSB = 48;
localparam integer SYM_UNCONFIRMED_BITS = 6;  // 0 to 32 unconfirmed bits
localparam integer DECODED_BITS_LSB = 64;
localparam [SYM_SOURCE_BITS-1:0] SYM_SOURCE_CA = 2'd0;
localparam [SYM_SOURCE_BITS-1:0] SYM_SOURCE_SIGNS = 2'd1;
localparam [SYM_SOURCE_BITS-1:0] SYM_SOURCE_VITERBI = 2'd2;
localparam [SYM_SOURCE_BITS-1:0] SYM_SOURCE_SOFT = 2'd3;
localparam integer SYM_SOFT_SYMBOLS = 8;  // soft symbols a record
localparam integer SYM_SOFT_BITS = 8;  // two's complement, -127 to 127
localparam integer SYM_SOFT_MAGNITUDE_BITS = 7;
localparam integer SYM_SOFT_MAX = 127;
localparam integer DECODED_SOFT_LSB = 64;  // symbol i at 64 + 8i
localparam integer DETECTION_KIND_LSB = 16;
localparam integer DETECTION_KIND_BITS = 2;
localparam integer DETECTION_RESULT_LSB = 20;
localparam integer DETECTION_RESULT_BITS = 2;
localparam integer DETECTION_PAIR_BIT = 24;
localparam integer DETECTION_PASS_BIT = 25;
localparam integer DETECTION_EPOCH_LSB = 32;  // 16 bits
localparam integer DETECTION_FIRST_LSB = 64;  // 32 bits
localparam integer DETECTION_SECOND_LSB = 96;  // 32 bits
localparam [DETECTION_KIND_BITS-1:0] SYM_DETECTION_L2 = 2'd1;
localparam [DETECTION_KIND_BITS-1:0] SYM_DETECTION_MESSAGE = 2'd2;

// INTERRUPT EVENTS
localparam integer SYM_IRQ_DETECTION = 0;
localparam integer SYM_IRQ_SYNC = 1;
localparam integer SYM_IRQ_BITS = 2;

// CHANNEL STATE, WORD 0
localparam integer W0_GENERATION_LSB = 0;  // 4 bits
localparam integer W0_MODE_LSB = 4;  // 3 bits
localparam integer W0_SHORT_BIT = 7;
localparam integer W0_STARTED_BIT = 8;
localparam integer W0_EPOCH_LSB = 9;  // 16 bits, next expected epoch
localparam integer W0_PHASE_LSB = 25;
localparam integer W0_PHASE_BITS = 5;
localparam integer W0_SYNC_BIT = 30;
localparam integer W0_HISTORY_LSB = 31;  // 10 bits, newest sign in bit 31
localparam integer W0_MATCH_LSB = 41;
localparam integer W0_MATCH_BITS = 2;
localparam integer W0_SUM_LSB = 43;  // 21 bits, history length before L5 sync
localparam integer W0_LENGTH_BITS = 4;  // history length in the low sum bits
localparam integer W0_PREVIOUS_VALID_BIT = 32;  // C/A before sync, sign in bit 31

// CHANNEL STATE, WORD 1
localparam integer W1_BUFFER_LSB = 0;  // 32 bits
localparam integer W1_COUNT_LSB = 32;
localparam integer W1_COUNT_BITS = 5;
localparam integer W1_EPOCH_LSB = 37;  // 16 bits
localparam integer W1_SLOT_BIT = 53;  // first symbol of a pair held
localparam integer W1_HELD_SIGN_BIT = 54;
localparam integer W1_HELD_MAGNITUDE_LSB = 55;  // 3 bits
localparam integer W1_STEPS_LSB = 58;  // saturating at 31
localparam integer W1_STEPS_BITS = 5;

// CHANNEL STATE, WORD 2 (DECODER) OR WORDS 2 AND 3 (HISTOGRAM)
localparam integer W2_NORM_LSB = 0;  // 8 bits
localparam integer W2_BEST_LSB = 8;  // 6 bits
localparam integer W2_POINTER_LSB = 14;  // 5 bits
localparam integer W2_WINDOW_LSB = 19;  // 8 bits
localparam integer W2_GROWTH_LSB = 27;  // 12 bits
localparam integer W2_MAGNITUDE_LSB = 39;  // 12 bits
localparam integer W2_MESSAGE_LSB = 51;  // 2 bits
localparam integer W2_FAIL_BIT = 53;
localparam integer W2_PAIR_BIT = 54;
localparam integer W2_UNCONFIRMED_LSB = 55;  // 6 bits, decoder bits since the window end
localparam integer HISTOGRAM_WORD_BINS = 10;

// CHANNEL STATE, WORD 3 (L2 DETECTION)
localparam integer W3_DATA_LSB = 0;  // 24 bits
localparam integer W3_PILOT_LSB = 24;  // 24 bits
localparam integer W3_COUNT_LSB = 48;  // 8 bits
localparam integer W3_RESULT_LSB = 56;  // 2 bits

localparam integer SYM_WORD_BITS = 64;
