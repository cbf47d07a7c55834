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
localparam integer FE_CYCLE_MAC_FIRST = 3;  // first MAC step of I, newest odd input in place
localparam integer FE_TRACK_LATENCY = 10;  // track_valid after the odd fe_input_valid
