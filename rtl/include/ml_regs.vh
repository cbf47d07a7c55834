// Register map, byte offsets on the AXI4-Lite port

// GLOBAL PAGE
localparam [15:0] REG_ID = 16'h0000;
localparam [15:0] REG_VERSION = 16'h0004;
localparam [15:0] REG_CTRL = 16'h0008;  // bit 0 commit
localparam [15:0] REG_STATUS = 16'h000C;  // bit 0 commit pending, bit 1 stream running
localparam [15:0] REG_BLOCK = 16'h0010;
localparam [15:0] REG_IRQ_STATUS = 16'h0014;
localparam [15:0] REG_IRQ_ENABLE = 16'h0018;
localparam [15:0] REG_FE_START = 16'h0020;
localparam [15:0] REG_FE_GAPS = 16'h0024;
localparam [15:0] REG_FE_SLIPS = 16'h0028;
localparam [15:0] REG_FE_RESTARTS = 16'h002C;
localparam [15:0] REG_OVERRUNS = 16'h0030;  // + 4 x band
localparam [15:0] REG_CMD_STATUS = 16'h0040;  // + 4 x band
localparam [15:0] REG_CMD_REJECTS = 16'h0050;  // + 4 x band
localparam [15:0] REG_CMD_ARG0 = 16'h0060;
localparam [15:0] REG_CMD_ARG1 = 16'h0064;
localparam [15:0] REG_CMD_ARG2 = 16'h0068;
localparam [15:0] REG_DUMP_DROPS = 16'h0070;
localparam [15:0] REG_STALE_DROPS = 16'h0074;

localparam [31:0] ML_ID_VALUE = 32'h4D47_4E53;
localparam [31:0] ML_VERSION_VALUE = 32'h0001_0000;

// CTRL AND STATUS BITS
localparam integer CTRL_COMMIT_BIT = 0;
localparam integer STATUS_COMMIT_BIT = 0;
localparam integer STATUS_RUNNING_BIT = 1;

// COMMAND STATUS REGISTER FIELDS
localparam integer CMDST_STATUS_LSB = 0;  // 3 bits
localparam integer CMDST_OP_LSB = 4;  // 4 bits
localparam integer CMDST_CHANNEL_LSB = 8;  // 5 bits
localparam integer CMDST_SOURCE_BIT = 13;
localparam integer CMDST_COUNT_LSB = 16;  // 16 bits, executed commands

// FRONT-END PAGE, SHADOWED
localparam [15:0] REG_FE_BASE = 16'h0100;  // + 16 x band
localparam integer FE_BAND_STRIDE = 16;
localparam [15:0] REG_FE_CTRL_OFFSET = 16'h0000;
localparam [15:0] REG_FE_GAIN_OFFSET = 16'h0004;
localparam integer FE_DC_ENABLE_BIT = 0;
localparam integer FE_DC_SHIFT_LSB = 4;  // 4 bits
localparam integer FE_GAIN_BITS = 8;
localparam integer FE_DC_SHIFT_RESET = 10;
localparam integer FE_GAIN_RESET = 64;

// PROFILE PAGE, SHADOWED
localparam [15:0] REG_PROFILE_BASE = 16'h0200;  // + 64 x profile + 4 x register
localparam integer PROFILE_STRIDE = 64;

// RING PAGE
localparam [15:0] REG_RING_BASE = 16'h0400;  // + 32 x ring
localparam integer RING_STRIDE = 32;
localparam [15:0] RING_ADDR_OFFSET = 16'h0000;
localparam [15:0] RING_SIZE_OFFSET = 16'h0004;
localparam [15:0] RING_WRITE_OFFSET = 16'h0008;
localparam [15:0] RING_READ_OFFSET = 16'h000C;
localparam [15:0] RING_CTRL_OFFSET = 16'h0010;
localparam [15:0] RING_STATUS_OFFSET = 16'h0014;
localparam [15:0] RING_DROPS_OFFSET = 16'h0018;
localparam [15:0] RING_MARK_OFFSET = 16'h001C;
localparam integer RING_ENABLE_BIT = 0;
localparam integer RING_HALTED_BIT = 0;
localparam integer RING_ERROR_BIT = 1;
localparam integer RING_RESP_LSB = 2;  // 2 bits
localparam integer RING_SIZE_MIN = 2;
localparam integer RING_BASE_BITS = 26;  // ring base address in records
localparam integer HOST_QUEUES = 7;  // three dump intakes, measurement, acquisition, loop, symbol
localparam integer STALE_SOURCES = 2;  // loop processor and symbol path
localparam integer RING_DROP_INTAKES = 2;  // intakes counted in one ring's R_DROPS

// UNIT PAGES, SERVED BY THE UNITS OVER THE UNIT REGISTER BUS
localparam [15:0] REG_FE_UNIT_BASE = 16'h0300;  // + 64 x band
localparam integer FE_UNIT_STRIDE = 64;
localparam [15:0] REG_LOOP_BASE = 16'h0600;
localparam [15:0] REG_SYMBOL_BASE = 16'h0700;
localparam [15:0] REG_ACQ_BASE = 16'h0800;
localparam [15:0] REG_TIME_BASE = 16'h0900;
localparam [15:0] REG_TABLE_BASE = 16'h0A00;  // served by the L1 band
localparam [15:0] TABLE_INDEX_OFFSET = 16'h0000;
localparam [15:0] TABLE_DATA_OFFSET = 16'h0004;
localparam [15:0] TABLE_STATUS_OFFSET = 16'h0008;
localparam integer TABLE_WORDS = 512;  // 32-bit words, 16,384 bits
localparam integer TABLE_INDEX_BITS = 9;
localparam integer TABLE_BUSY_BIT = 0;

// CHANNEL WINDOWS
localparam [15:0] REG_CHANNEL_BASE = 16'h8000;
localparam integer CHANNEL_BAND_STRIDE = 32'h2000;
localparam integer CHANNEL_STRIDE = 32'h0100;
localparam [7:0] CH_LANE_OFFSET = 8'h00;  // lanes 0 to 40, 4 bytes each
localparam [7:0] CH_STATUS_OFFSET = 8'hC0;
localparam [7:0] CH_ENABLE_OFFSET = 8'hC4;
localparam [7:0] CH_DISABLE_OFFSET = 8'hC8;
localparam [7:0] CH_PARK_OFFSET = 8'hCC;
localparam [7:0] CH_INIT_OFFSET = 8'hD0;
localparam [7:0] CH_SLEW_OFFSET = 8'hD4;
localparam [7:0] CH_START_OFFSET = 8'hD8;
localparam [7:0] CH_NCO_OFFSET = 8'hDC;
localparam [7:0] CH_CL_PHASE_OFFSET = 8'hE0;
localparam [7:0] CH_OVERLAY_OFFSET = 8'hE4;

// CHANNEL STATUS FIELDS
localparam integer CHST_STATE_LSB = 0;  // 3 bits
localparam integer CHST_GENERATION_LSB = 4;  // 4 bits
localparam integer CHST_PENDING_BIT = 8;
localparam integer CHST_DISABLE_PENDING_BIT = 9;

// INTERRUPT BITS
localparam integer IRQ_RING_MARK_LSB = 0;  // + ring
localparam integer IRQ_RING_ERROR_LSB = 3;  // + ring
localparam integer IRQ_RING_DROP_LSB = 6;  // + ring
localparam integer IRQ_OVERRUN_LSB = 9;  // + band
localparam integer IRQ_REJECT_LSB = 12;  // + band
localparam integer IRQ_COMMIT_BIT = 15;
localparam integer IRQ_DUMP_DROP_BIT = 16;
localparam integer IRQ_STREAM_BIT = 17;
localparam integer IRQ_LOOP_LSB = 18;  // 3 bits, defined with the loop page
localparam integer IRQ_ACQ_LSB = 21;  // 2 bits, defined with the acquisition page
localparam integer IRQ_SYMBOL_LSB = 23;  // 2 bits, defined with the symbol page
localparam integer IRQ_TIME_LSB = 25;  // 2 bits, defined with the time page
localparam integer IRQ_FE_LSB = 27;  // 3 bits, band b, defined with the front-end unit page
localparam integer IRQ_ENTRY_LATE_BIT = 30;  // a CL or overlay entry of any band reported late
localparam integer IRQ_BITS = 31;
