// Time base, PPS, events and measurement latch

// TIME
localparam integer TIME_CYCLE_BITS = 5;  // core cycle within a tracking sample
localparam [4:0] TIME_CYCLE_LAST = 5'd25;
localparam [4:0] TIME_CYCLE_SATURATED = 5'd31;
localparam integer TIME_BLOCK_BITS = 23;  // block numbers wrap with the 32-bit sample index
localparam integer FRAME_BITS = 25;
localparam [24:0] FRAME_SAMPLES = 25'd30690000;  // 1.5 s of tracking samples
localparam [24:0] FRAME_LAST = 25'd30689999;

// PPS
localparam integer PPS_PERIOD_SAMPLE_BITS = 26;
localparam integer PPS_WIDTH_BITS = 27;
localparam [25:0] PPS_PERIOD_MIN = 26'd2;  // samples

// EVENTS AND INTERRUPTS
localparam integer TIME_EVENT_COUNT_BITS = 16;  // recorded events
localparam integer TIME_IRQ_BITS = 2;

// REGISTER OFFSETS IN THE TIME PAGE
localparam [7:0] TIME_SAMPLE_OFFSET = 8'h00;
localparam [7:0] TIME_CYCLE_OFFSET = 8'h04;
localparam [7:0] TIME_FRAME_OFFSET = 8'h08;
localparam [7:0] TIME_STATUS_OFFSET = 8'h0C;
localparam [7:0] FRAME_SET_SAMPLE_OFFSET = 8'h10;
localparam [7:0] FRAME_SET_PHASE_OFFSET = 8'h14;
localparam [7:0] PPS_CTRL_OFFSET = 8'h20;
localparam [7:0] PPS_NEXT_SAMPLE_OFFSET = 8'h24;
localparam [7:0] PPS_NEXT_CYCLE_OFFSET = 8'h28;
localparam [7:0] PPS_PERIOD_OFFSET = 8'h2C;
localparam [7:0] PPS_WIDTH_OFFSET = 8'h30;
localparam [7:0] EVENT_CTRL_OFFSET = 8'h40;
localparam [7:0] EVENT_COUNT_OFFSET = 8'h44;
localparam [7:0] EVENT_SAMPLE_OFFSET = 8'h48;
localparam [7:0] EVENT_CYCLE_OFFSET = 8'h4C;
localparam [7:0] LATCH_BLOCK_OFFSET = 8'h60;
localparam [7:0] LATCH_POSITION_OFFSET = 8'h64;
localparam [7:0] LATCH_CTRL_OFFSET = 8'h68;
localparam [7:0] LATCH_STATUS_OFFSET = 8'h6C;

// REGISTER FIELDS
localparam integer TIME_STATUS_FRAME_ARMED_BIT = 0;
localparam integer TIME_STATUS_FRAME_MISSED_BIT = 1;
localparam integer TIME_STATUS_PPS_MISSED_BIT = 2;
localparam integer PPS_PERIOD_CYCLE_LSB = 26;  // 5 bits
localparam integer EVENT_CTRL_ENABLE_BIT = 0;
localparam integer EVENT_CTRL_FALLING_BIT = 1;
localparam integer EVENT_COUNT_DROPS_LSB = 16;  // 16 bits, saturating
localparam integer EVENT_CYCLE_COUNT_LSB = 16;  // count of the recorded event
localparam integer LATCH_CTRL_ARM_BIT = 0;
localparam integer LATCH_CTRL_CANCEL_BIT = 1;
localparam integer LATCH_STATUS_MISSED_BIT = 2;
localparam integer LATCH_STATUS_COUNT_LSB = 16;  // 16 bits, finished latches with records

// LATCH STATES
localparam integer LATCH_STATE_BITS = 2;
localparam [1:0] LATCH_IDLE = 2'd0;
localparam [1:0] LATCH_ARMED = 2'd1;
localparam [1:0] LATCH_CAPTURE = 2'd2;
localparam [1:0] LATCH_WRITE = 2'd3;

// MEASUREMENT RECORDS
localparam integer MEAS_RECORDS = 24;  // a latch, eight a band
localparam integer MEAS_RECORDS_PER_BAND = 8;
localparam integer MEAS_ENTRIES = 3;  // a record
localparam integer MEAS_RECORD_BITS = 5;
localparam integer ENTRY_BAND_LSB = 0;
localparam integer ENTRY_CHANNEL_LSB = 2;
localparam integer ENTRY_GENERATION_LSB = 7;
localparam integer ENTRY_VALID_BIT = 11;
localparam integer ENTRY_DATA_LSB = 16;  // capture word, CAPTURE_* fields

// CAPTURE STORE, ONE WORD A CHANNEL IN EACH BAND
localparam integer STORE_WIDTH = 256;
localparam integer STORE_DEPTH = 64;
localparam integer STORE_ADDR_BITS = 6;
localparam integer STORE_GENERATION_LSB = 128;  // 4 bits
localparam integer STORE_VALID_BIT = 132;
localparam integer STORE_USED_BITS = 133;
