// Record layouts, 512 bits, bit 0 is bit 0 of byte 0

// TYPES
localparam integer REC_TYPE_BITS = 4;
localparam [3:0] REC_DUMP = 4'd1;
localparam [3:0] REC_LOOP_STATUS = 4'd2;
localparam [3:0] REC_DECODED = 4'd3;
localparam [3:0] REC_MEASUREMENT = 4'd4;
localparam [3:0] REC_EVENT = 4'd5;
localparam [3:0] REC_ACQUISITION = 4'd6;

// COMMON HEADER
localparam integer REC_TYPE_LSB = 0;
localparam integer REC_BAND_LSB = 4;  // 2 bits
localparam integer REC_CHANNEL_LSB = 6;  // 5 bits
localparam integer REC_GENERATION_LSB = 11;  // 4 bits

// DUMP RECORD
localparam integer DUMP_STARTED_BIT = 15;
localparam integer DUMP_LATE_BIT = 16;
localparam integer DUMP_REPLACED_BIT = 17;
localparam integer DUMP_OVERRUN_BIT = 18;
localparam integer DUMP_EPOCH_LSB = 19;  // 16 bits, start block when started
localparam integer DUMP_BLOCK_LSB = 35;  // 16 bits
localparam integer DUMP_SAMPLE_LSB = 51;  // 9 bits
localparam integer DUMP_GAP_LSB = 60;  // 10 bits, saturating
localparam integer DUMP_BLANK_LSB = 70;  // 10 bits, saturating
localparam integer DUMP_CORR_LSB = 80;  // correlator k: I at 80 + 54k, Q at 107 + 54k
localparam integer DUMP_CORR_STRIDE = 54;

// MEASUREMENT RECORD, THREE CHANNELS
localparam integer MEAS_BLOCK_LSB = 16;  // 32 bits
localparam integer MEAS_SAMPLE_LSB = 48;  // 9 bits
localparam integer MEAS_SET_LSB = 57;  // 5 bits, record number within the latch
localparam integer MEAS_ENTRY_LSB = 64;  // entry k at 64 + 144k
localparam integer MEAS_ENTRY_BITS = 144;

// EVENT RECORD
localparam integer EVENT_COUNT_LSB = 16;  // 16 bits
localparam integer EVENT_BLOCK_LSB = 32;  // 32 bits
localparam integer EVENT_SAMPLE_LSB = 64;  // 9 bits
localparam integer EVENT_CYCLE_LSB = 73;  // 5 bits, core cycle within the tracking sample

// ACQUISITION RECORD
localparam integer ACQ_JOB_LSB = 16;  // 8 bits
localparam integer ACQ_STATUS_LSB = 24;  // 4 bits
localparam integer ACQ_EXPONENT_LSB = 28;  // 6 bits
localparam integer ACQ_NOISE_LSB = 64;  // 32 bits
localparam integer ACQ_PEAK_LSB = 96;  // peak k at 96 + 64k: lag 16, bin 16, power 32
localparam integer ACQ_PEAK_BITS = 64;
