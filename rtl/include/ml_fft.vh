// Acquisition transform sizes, timing and arithmetic

// POINTS AND PORT WORDS
localparam integer FFT_POINTS = 4096;
localparam integer FFT_POINT_INDEX_BITS = 12;
localparam integer FFT_SAMPLE_BITS = 16;  // I or Q, signed
localparam integer FFT_POINT_BITS = 32;  // I in 15:0, Q in 31:16
localparam integer FFT_WORD_POINTS = 4;  // points 4a to 4a+3 on the load and read ports
localparam integer FFT_WORD_BITS = 128;
localparam integer FFT_LANE_BITS = 2;  // lane or bank of a point within a word
localparam integer FFT_ADDRESS_BITS = 10;

// PASSES AND BLOCK FLOATING POINT
localparam integer FFT_PASSES = 6;
localparam integer FFT_PASS_BITS = 3;
localparam integer FFT_BUTTERFLIES = 1024;  // per pass
localparam integer FFT_SHIFT_BITS = 2;
localparam integer FFT_PEAK_LOW_BITS = 12;  // a peak below 2^12 gives shift 0
localparam integer FFT_EXPONENT_BITS = 6;

// TWIDDLES
localparam integer FFT_TWIDDLE_BITS = 16;  // signed, 16384 stands for 1.0
localparam integer FFT_TWIDDLE_FRACTION_BITS = 14;
localparam integer FFT_TWIDDLE_INDEX_BITS = 12;
localparam integer FFT_TWIDDLE_QUARTER_BITS = 10;  // index within a quarter wave
localparam integer FFT_TWIDDLE_MAGNITUDE_BITS = 15;  // unsigned cos or sin, up to 16384

// TIMING
localparam integer FFT_READ_LATENCY = 4;  // fft_read_address to fft_read_data
localparam integer FFT_PASS_CYCLES = 1034;  // 1,024 reads and the pipeline drain
localparam integer FFT_CYCLES = 6204;  // fft_start to fft_done
