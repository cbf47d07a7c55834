// Acquisition job fields, registers and search constants

// JOB WORD 0
localparam integer ACQ_BAND_LSB = 0;  // 2 bits
localparam integer ACQ_MODE_LSB = 2;  // 2 bits
localparam integer ACQ_PROFILE_LSB = 4;  // 2 bits
localparam integer ACQ_ARM_BIT = 6;
localparam integer ACQ_NOW_BIT = 7;
localparam integer ACQ_TAG_JOB_LSB = 8;  // 8 bits
localparam integer ACQ_TAG_CHANNEL_LSB = 16;  // 5 bits
localparam integer ACQ_TAG_GENERATION_LSB = 21;  // 4 bits
localparam integer ACQ_NONCOHERENT_LSB = 25;  // 5 bits
localparam [31:0] ACQ_JOB0_MASK = 32'h3FFF_FFFF;

// JOB WORDS 1 TO 5
localparam integer ACQ_INIT_LSB = 0;  // 27 bits in JOB1 and JOB2, 13 bits in JOB3
localparam integer ACQ_COHERENT_LSB = 27;  // JOB1, 5 bits
localparam integer ACQ_PHASE_LSB = 13;  // JOB3, 14 bits
localparam integer ACQ_DRIFT_LSB = 27;  // JOB3, 5 bits signed
localparam integer ACQ_FIRST_BIN_LSB = 0;  // JOB4, 20 bits signed
localparam integer ACQ_SPACING_LSB = 20;  // JOB4, 12 bits signed
localparam integer ACQ_START_LSB = 0;  // JOB5, 24 bits
localparam integer ACQ_BINS_LSB = 24;  // JOB5, 7 bits
localparam [31:0] ACQ_JOB1_MASK = 32'hFFFF_FFFF;
localparam [31:0] ACQ_JOB2_MASK = 32'h07FF_FFFF;
localparam [31:0] ACQ_JOB3_MASK = 32'hFFFF_FFFF;
localparam [31:0] ACQ_JOB4_MASK = 32'hFFFF_FFFF;
localparam [31:0] ACQ_JOB5_MASK = 32'h7FFF_FFFF;

// FIELD WIDTHS
localparam integer ACQ_MODE_BITS = 2;
localparam integer ACQ_TAG_JOB_BITS = 8;
localparam integer ACQ_NONCOHERENT_BITS = 5;
localparam integer ACQ_COHERENT_BITS = 5;
localparam integer ACQ_INIT2_BITS = 13;
localparam integer ACQ_PHASE_BITS = 14;
localparam integer ACQ_DRIFT_BITS = 5;
localparam integer ACQ_FIRST_BIN_BITS = 20;
localparam integer ACQ_SPACING_BITS = 12;
localparam integer ACQ_START_BITS = 24;
localparam integer ACQ_BINS_BITS = 7;

// MODES
localparam [1:0] ACQ_MODE_CA = 2'd0;
localparam [1:0] ACQ_MODE_CM = 2'd1;
localparam [1:0] ACQ_MODE_L5 = 2'd2;

// STATUS CODES
localparam integer ACQ_STATUS_BITS = 4;
localparam [3:0] ACQ_STATUS_OK = 4'd0;
localparam [3:0] ACQ_STATUS_BAD_BAND = 4'd1;
localparam [3:0] ACQ_STATUS_BAD_MODE = 4'd2;
localparam [3:0] ACQ_STATUS_NOT_BUILT = 4'd3;  // reserved, never sent
localparam [3:0] ACQ_STATUS_BAD_BINS = 4'd4;
localparam [3:0] ACQ_STATUS_BAD_LENGTH = 4'd5;
localparam [3:0] ACQ_STATUS_BAD_PROFILE = 4'd6;
localparam [3:0] ACQ_STATUS_LATE = 4'd7;
localparam [3:0] ACQ_STATUS_CANCELLED = 4'd8;

// REGISTER OFFSETS IN THE PAGE
localparam [7:0] ACQ_REG_JOB0 = 8'h00;  // JOB w at 4w
localparam [7:0] ACQ_REG_POST = 8'h18;
localparam [7:0] ACQ_REG_STATUS = 8'h1C;
localparam [7:0] ACQ_REG_DONE = 8'h20;
localparam [7:0] ACQ_REG_REJECTS = 8'h24;
localparam [7:0] ACQ_REG_CANCEL = 8'h28;

// STATUS REGISTER
localparam integer ACQ_STAT_SLOT_BIT = 0;
localparam integer ACQ_STAT_CAPTURE_BIT = 1;
localparam integer ACQ_STAT_SEARCH_BIT = 2;
localparam integer ACQ_STAT_LAST_STATUS_LSB = 4;
localparam integer ACQ_STAT_LAST_JOB_LSB = 8;
localparam integer ACQ_STAT_LAST_SOURCE_BIT = 16;

// INTERRUPT EVENTS
localparam integer ACQ_IRQ_DONE_BIT = 0;
localparam integer ACQ_IRQ_REJECT_BIT = 1;
localparam integer ACQ_IRQ_BITS = 2;

// LIMITS
localparam integer ACQ_BINS_MAX = 64;
localparam integer ACQ_NONCOHERENT_MAX = 20;
localparam integer ACQ_AIDED_BINS_MAX = 5;
localparam integer ACQ_CA_MS_CHIPS = 1023;
localparam integer ACQ_L5_MS_CHIPS = 10230;
localparam integer ACQ_CM_COHERENT = 20;  // milliseconds
localparam integer ACQ_CM_SEGMENTS = 20;
localparam integer ACQ_L5_SEGMENTS = 10;
localparam integer ACQ_L5_NONCOHERENT_MAX = 10;  // milliseconds
localparam integer ACQ_MS_BITS = 4;
localparam integer ACQ_L5_SPACING = 61380;  // tracking samples between milliseconds
localparam integer ACQ_CM_START_SPAN = 10;  // tracking samples an acquisition sample

// SNAPSHOT
localparam integer ACQ_SNAPSHOT_SAMPLES = 43008;
localparam integer ACQ_SNAP_INDEX_BITS = 16;  // sample number in the snapshot
localparam integer ACQ_SNAP_WORD_BITS = 39;  // four samples, upper bits unused
localparam integer ACQ_SNAP_WORD_SAMPLES = 4;
localparam integer ACQ_SNAP_BANK_DEPTH = 2048;
localparam integer ACQ_SNAP_BANK_ADDR_BITS = 11;
localparam integer ACQ_SNAP_BANKS = 6;
localparam integer ACQ_SEGMENT_SAMPLES = 2046;  // 1,023 chips at two samples a chip

// TRANSFORM
localparam integer ACQ_FFT_POINTS = 4096;
localparam integer ACQ_FFT_ADDR_BITS = 10;  // four points a word
localparam integer ACQ_FFT_WORD_BITS = 128;
localparam integer ACQ_POINT_BITS = 16;  // each part of a point
localparam integer ACQ_EXPONENT_BITS = 6;

// ARITHMETIC
localparam integer ACQ_WIPE_SHIFT = 4;  // wiped point scaled by 16
localparam integer ACQ_TRIG_BITS = 8;  // sine and cosine table, signed
localparam integer ACQ_RATE_BITS = 32;
localparam integer ACQ_FIRST_BIN_SHIFT = 8;
localparam integer ACQ_SPACING_SHIFT = 12;
localparam integer ACQ_REPLICA_LEVEL = 16384;
localparam integer ACQ_CODE_BITS = 8;  // each part of a stored code spectrum point
localparam integer ACQ_CODE_LIMIT = 127;
localparam integer ACQ_CODE_TOP = 6;  // highest magnitude bit kept in the code spectrum
localparam integer ACQ_CODE_SHIFT_BITS = 4;
localparam integer ACQ_PRODUCT_SHIFT = 8;
localparam integer ACQ_POWER_BITS = 32;
localparam integer ACQ_POWER_GUARD = 10;
localparam integer ACQ_LAGS = 2048;
localparam integer ACQ_LAG_BITS = 11;
localparam integer ACQ_PEAKS = 4;

// CODE SPECTRUM AND ACCUMULATION MEMORIES
localparam integer ACQ_CODE_BANKS = 4;  // 256 words of four points each
localparam integer ACQ_CODE_WORD_BITS = 64;
localparam integer ACQ_ACC_WORDS = 512;  // four lags a word
localparam integer ACQ_ACC_ADDR_BITS = 9;
localparam integer ACQ_ACC_WORD_BITS = 128;

// FREQUENCY-DOMAIN SUM MEMORY
localparam integer ACQ_SUM_BITS = 19;  // each part of a summed point
localparam integer ACQ_SUM_ALIGN_BITS = 20;  // aligned product part before the sum
localparam integer ACQ_SUM_ALIGN_HIGH_BITS = 32;  // bits 19:16 of the eight aligned parts
localparam integer ACQ_SUM_SHIFT_BITS = 7;  // signed product alignment
localparam integer ACQ_SUM_SCALE_BITS = 2;  // right shift of a sum into the inverse
localparam integer ACQ_SUM_TOP = 14;  // highest magnitude bit loaded into the inverse
localparam integer ACQ_SUM_BIN_BITS = 3;
localparam integer ACQ_SUM_ADDR_BITS = ACQ_SUM_BIN_BITS + ACQ_FFT_ADDR_BITS;
localparam integer ACQ_SUM_ROWS = 3;  // of 2,048 words, bins 0 and 1, 2 and 3, 4
localparam integer ACQ_SUM_ROW_BITS = 2;
localparam integer ACQ_SUM_ROW_DEPTH = 2048;
localparam integer ACQ_SUM_ROW_ADDR_BITS = 11;
localparam integer ACQ_SUM_LANE_BITS = 39;  // one point, top bit unused

// RECORD FIELDS BEYOND ml_record.vh
localparam integer ACQ_REC_SOURCE_BIT = 15;
localparam integer ACQ_REC_SATURATED_BIT = 34;
localparam integer ACQ_REC_START_LSB = 40;  // 24 bits
localparam integer ACQ_PEAK_LAG_LSB = 0;  // within a peak, 16 bits
localparam integer ACQ_PEAK_BIN_LSB = 16;  // 16 bits
localparam integer ACQ_PEAK_POWER_LSB = 32;  // 32 bits

// SEQUENCER STATES
localparam integer ACQ_STATE_BITS = 5;
localparam [ACQ_STATE_BITS-1:0] ACQ_ST_IDLE = 5'd0;
localparam [ACQ_STATE_BITS-1:0] ACQ_ST_CHECK = 5'd1;
localparam [ACQ_STATE_BITS-1:0] ACQ_ST_CAPTURE = 5'd2;
localparam [ACQ_STATE_BITS-1:0] ACQ_ST_REPLICA = 5'd3;
localparam [ACQ_STATE_BITS-1:0] ACQ_ST_CODE_FFT = 5'd4;
localparam [ACQ_STATE_BITS-1:0] ACQ_ST_SCAN = 5'd5;
localparam [ACQ_STATE_BITS-1:0] ACQ_ST_STORE = 5'd6;
localparam [ACQ_STATE_BITS-1:0] ACQ_ST_LOAD = 5'd7;
localparam [ACQ_STATE_BITS-1:0] ACQ_ST_FORWARD = 5'd8;
localparam [ACQ_STATE_BITS-1:0] ACQ_ST_MULTIPLY = 5'd9;
localparam [ACQ_STATE_BITS-1:0] ACQ_ST_INVERSE = 5'd10;
localparam [ACQ_STATE_BITS-1:0] ACQ_ST_LAST_ACC = 5'd11;
localparam [ACQ_STATE_BITS-1:0] ACQ_ST_FINISH = 5'd12;
localparam [ACQ_STATE_BITS-1:0] ACQ_ST_RECORD = 5'd13;
localparam [ACQ_STATE_BITS-1:0] ACQ_ST_PHASE = 5'd14;
localparam [ACQ_STATE_BITS-1:0] ACQ_ST_SUM = 5'd15;
localparam [ACQ_STATE_BITS-1:0] ACQ_ST_SUM_SCAN = 5'd16;
localparam [ACQ_STATE_BITS-1:0] ACQ_ST_SUM_LOAD = 5'd17;
localparam [ACQ_STATE_BITS-1:0] ACQ_ST_NEXT_MS = 5'd18;
