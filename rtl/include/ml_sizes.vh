// Block sizes and shared widths

// BANDS AND CHANNELS
localparam integer ML_BANDS = 3;
localparam integer ML_BAND_BITS = 2;
localparam integer ML_BAND_L1 = 0;
localparam integer ML_BAND_L2 = 1;
localparam integer ML_BAND_L5 = 2;
localparam integer ML_CHANNELS = 24;  // per band
localparam integer ML_CHANNEL_BITS = 5;
localparam integer ML_GENERATION_BITS = 4;

// TIMING
localparam integer ML_SLOT_CYCLES = 13;  // core cycles per input sample
localparam integer ML_SLOT_PHASE_BITS = 4;
localparam integer ML_TRACK_CYCLES = 26;  // core cycles per tracking sample
localparam integer ML_BLOCK_SAMPLES = 512;
localparam integer ML_BLOCK_SAMPLE_BITS = 9;
localparam integer ML_BLOCK_CYCLES = 13312;
localparam integer ML_SLOT_OVERHEAD_MAX = 40;
localparam integer ML_INDEX_BITS = 32;  // input and tracking sample indices, block numbers
localparam integer ML_BLOCK_TAG_BITS = 16;  // start and effective blocks, modular compare
localparam integer ML_EPOCH_BITS = 16;  // epoch count of a channel, as in the dump

// RESET
// The schedulers take no channel command in these cycles after a core reset.
// The generation copies in ml_loop and ml_sym are cleared meanwhile, and a
// generation event then would be lost.
localparam integer ML_GEN_CLEAR_CYCLES = 32;

// SAMPLES
localparam integer ML_RF_BITS = 4;  // per component, two's complement
localparam integer ML_SAMPLE_BITS = 8;  // tracking sample, I in [7:4], Q in [3:0]
localparam integer ML_SAMPLE_PART_BITS = 4;
localparam integer ML_SAMPLE_MARK_I = -8;  // I code reserved for marked samples
localparam integer ML_SAMPLE_MARK_Q_BLANK = 0;
localparam integer ML_SAMPLE_MARK_Q_GAP = 1;
localparam integer ML_TRACK_LEVEL_MAX = 7;
localparam integer ML_INPUT_FIFO_DEPTH = 8;
localparam integer ML_INPUT_FIFO_START = 4;  // level at which reading starts
localparam integer ML_INPUT_FIFO_HIGH = 6;  // level above which one sample is dropped

// BUFFERS AND CONTEXTS
localparam integer ML_BUFFER_WORDS = 256;  // two blocks, four samples a word
localparam integer ML_BUFFER_WORD_BITS = 32;
localparam integer ML_BUFFER_ADDR_BITS = 8;
localparam integer ML_CTX_WORDS = 10;  // per channel
localparam integer ML_CTX_WORD_BITS = 128;
localparam integer ML_CTX_INDEX_BITS = 4;
localparam integer ML_CTX_CONFIG_WORDS = 3;  // words 0 to 2 are command-owned
localparam integer ML_CTX_DEPTH = 256;
localparam integer ML_CTX_ADDR_BITS = 8;
localparam integer ML_CTX_LANES = 4;  // 32-bit lanes a word
localparam integer ML_CTX_LANE_BITS = 32;

// ENGINE
localparam integer ML_CORRELATORS = 8;
localparam integer ML_ACC_BITS = 27;
localparam integer ML_NCO_BITS = 32;
localparam integer ML_LFSRS = 3;
localparam integer ML_LFSR_BITS = 27;
localparam integer ML_PROFILES = 4;
localparam integer ML_PROFILE_BITS = 2;
localparam integer ML_ARMS = 2;
localparam integer ML_ARM_DATA = 0;
localparam integer ML_ARM_PILOT = 1;
localparam integer ML_WINDOW_CHIPS = 5;  // prompt - 2 to prompt + 2
localparam integer ML_WINDOW_ENTRY_BITS = 5;
localparam integer ML_WINDOW_BITS = 25;
localparam integer ML_OFFSET_BITS = 11;  // correlator offset, 1/256 chip
localparam integer ML_OFFSET_LIMIT = 512;
localparam integer ML_DITHER_SHIFT_MAX = 8;
localparam integer ML_DUMP_MS_BITS = 5;
localparam integer ML_DUMP_MS_MAX = 20;
localparam integer ML_SEC_BITS = 20;  // secondary code length limit
localparam integer ML_SEC_INDEX_BITS = 5;
localparam integer ML_MS_CHIP_BITS = 14;
localparam integer ML_SLEW_BITS = 24;
localparam integer ML_SLEW_CHIPS_PER_CYCLE = 8;
localparam integer ML_SLEW_STEP_BITS = 4;  // 0 to 8 chips a slew cycle
localparam integer ML_COUNT_SAT_BITS = 10;  // gap and blank counts in a dump
localparam [31:0] ML_DITHER_SEED = 32'h2545_F491;

// RECORDS
localparam integer ML_RECORD_BITS = 512;
localparam integer ML_RECORD_BYTES = 64;
localparam integer ML_BEAT_BITS = 128;
localparam integer ML_RECORD_BEATS = 4;
localparam integer ML_RECORD_BEAT_BITS = 2;  // beat number within a record
localparam integer ML_RINGS = 3;
localparam integer ML_RING_DUMP = 0;
localparam integer ML_RING_MEASUREMENT = 1;
localparam integer ML_RING_ACQUISITION = 2;
localparam integer ML_RING_INDEX_BITS = 16;

// BUSES
localparam integer ML_AXIL_ADDR_BITS = 16;
localparam integer ML_AXIL_DATA_BITS = 32;
localparam integer ML_AXI_ADDR_BITS = 32;
localparam integer ML_AXI_DATA_BITS = 128;
localparam integer ML_AXI_ID_BITS = 2;
localparam integer ML_AXI_LEN_BITS = 8;
localparam integer ML_AXI_SIZE_BITS = 3;
localparam integer ML_AXI_BURST_BITS = 2;
localparam integer ML_AXI_CACHE_BITS = 4;
localparam integer ML_AXI_PROT_BITS = 3;
localparam integer ML_AXI_RESP_BITS = 2;
localparam [1:0] ML_AXI_RESP_OKAY = 2'b00;
localparam [1:0] ML_AXI_RESP_SLVERR = 2'b10;

// UNIT REGISTER BUS
localparam integer ML_UREG_TIMEOUT = 64;  // cycles from request to done, at most

// SOFT VALUES, LOOP PROCESSOR TO SYMBOL PATH
localparam integer SOFT_VALUE_LSB = 0;  // 16 bits, signed, or unsigned power
localparam integer SOFT_EPOCH_LSB = 16;  // 16 bits, epoch field of the dump
localparam integer SOFT_GENERATION_LSB = 32;  // 4 bits
localparam integer SOFT_CHANNEL_LSB = 36;  // 5 bits
localparam integer SOFT_BAND_LSB = 41;  // 2 bits
localparam integer SOFT_KIND_LSB = 43;  // 2 bits
localparam integer SOFT_BITS = 48;
localparam [1:0] SOFT_KIND_PROMPT = 2'd0;  // data arm prompt, signed
localparam [1:0] SOFT_KIND_DATA_POWER = 2'd1;  // data arm power, unsigned
localparam [1:0] SOFT_KIND_PILOT_POWER = 2'd2;  // pilot arm power, unsigned

// ACQUISITION JOBS AND RESULTS
localparam integer ML_ACQ_JOB_WORDS = 6;
localparam integer ML_ACQ_JOB_BITS = 192;  // JOB0 in bits 31:0
localparam integer ML_ACQ_RESULT_BITS = 160;  // result record bits 159:0

// MEASUREMENT CAPTURE, ENGINE TO TIME BASE
localparam integer CAPTURE_CHIPS_LSB = 0;  // integrated chip count
localparam integer CAPTURE_FRACTION_LSB = 32;  // code fraction
localparam integer CAPTURE_WHOLE_LSB = 64;  // carrier whole cycles
localparam integer CAPTURE_PHASE_LSB = 96;  // carrier phase
localparam integer CAPTURE_BITS = 128;
