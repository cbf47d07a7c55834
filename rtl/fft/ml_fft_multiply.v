// Complex twiddle product of one lane, three stages and a rounded output.
module ml_fft_multiply (
    clk,
    multiply_point_s6,
    multiply_twiddle_s6,
    multiply_result_s9
);

  `include "ml_fft.vh"

  input wire clk;
  input wire [FFT_POINT_BITS-1:0] multiply_point_s6;  // I in 15:0, Q in 31:16
  input wire [2*FFT_TWIDDLE_BITS-1:0] multiply_twiddle_s6;  // real in 15:0, imaginary in 31:16
  output wire [FFT_POINT_BITS-1:0] multiply_result_s9;

  localparam integer SAMPLE = FFT_SAMPLE_BITS;
  localparam integer TWIDDLE = FFT_TWIDDLE_BITS;
  localparam integer LOW = 8;  // twiddle bits of the unsigned partial product
  localparam integer HIGH_PRODUCT = 22;  // 2^14 times at most 64
  localparam integer LOW_PRODUCT = 23;  // 2^14 times at most 255
  localparam integer PRODUCT = 30;  // 2^14 times at most 2^14
  localparam integer SUM = PRODUCT + 1;
  localparam integer FRACTION = FFT_TWIDDLE_FRACTION_BITS;
  localparam integer PRODUCTS = 4;

  // OPERANDS
  // Products in order: I x real, Q x imaginary, I x imaginary, Q x real.
  wire [SAMPLE-1:0] point_i = multiply_point_s6[0+:SAMPLE];
  wire [SAMPLE-1:0] point_q = multiply_point_s6[SAMPLE+:SAMPLE];
  wire [TWIDDLE-1:0] twiddle_real = multiply_twiddle_s6[0+:TWIDDLE];
  wire [TWIDDLE-1:0] twiddle_imaginary = multiply_twiddle_s6[TWIDDLE+:TWIDDLE];
  wire [PRODUCTS*SAMPLE-1:0] data = {point_q, point_i, point_q, point_i};
  wire [PRODUCTS*TWIDDLE-1:0] twiddle = {
    twiddle_real, twiddle_imaginary, twiddle_imaginary, twiddle_real
  };

  wire [PRODUCTS*PRODUCT-1:0] product_s8;

  // PARTIAL PRODUCTS AND PRODUCTS
  // Each 16x16 product is split at twiddle bit 8 into a signed and an
  // unsigned half, so no stage holds a whole multiplier. Every width holds
  // its true value, so the sums are formed modulo their width.
  genvar index;
  generate
    for (index = 0; index < PRODUCTS; index = index + 1) begin : g_product
      wire [SAMPLE-1:0] value = data[index*SAMPLE+:SAMPLE];
      wire [TWIDDLE-1:0] factor = twiddle[index*TWIDDLE+:TWIDDLE];
      wire [HIGH_PRODUCT-1:0] value_high = {{HIGH_PRODUCT - SAMPLE{value[SAMPLE-1]}}, value};
      wire [HIGH_PRODUCT-1:0] factor_high = {
        {HIGH_PRODUCT - TWIDDLE + LOW{factor[TWIDDLE-1]}}, factor[TWIDDLE-1:LOW]
      };
      wire [LOW_PRODUCT-1:0] value_low = {{LOW_PRODUCT - SAMPLE{value[SAMPLE-1]}}, value};
      wire [LOW_PRODUCT-1:0] factor_low = {{LOW_PRODUCT - LOW{1'b0}}, factor[LOW-1:0]};

      reg [HIGH_PRODUCT-1:0] high_s7;
      reg [LOW_PRODUCT-1:0] low_s7;
      reg [PRODUCT-1:0] product_s8_reg;

      always @(posedge clk) begin
        high_s7 <= value_high * factor_high;
        low_s7  <= value_low * factor_low;
      end

      always @(posedge clk) begin
        product_s8_reg <= {high_s7, {LOW{1'b0}}} +
            {{PRODUCT - LOW_PRODUCT{low_s7[LOW_PRODUCT-1]}}, low_s7};
      end

      assign product_s8[index*PRODUCT+:PRODUCT] = product_s8_reg;
    end
  endgenerate

  // COMPLEX SUMS
  wire [SUM-1:0] real_real = {product_s8[1*PRODUCT-1], product_s8[0*PRODUCT+:PRODUCT]};
  wire [SUM-1:0] imaginary_imaginary = {product_s8[2*PRODUCT-1], product_s8[1*PRODUCT+:PRODUCT]};
  wire [SUM-1:0] real_imaginary = {product_s8[3*PRODUCT-1], product_s8[2*PRODUCT+:PRODUCT]};
  wire [SUM-1:0] imaginary_real = {product_s8[4*PRODUCT-1], product_s8[3*PRODUCT+:PRODUCT]};

  reg  [SUM-1:0] result_i_s9;
  reg  [SUM-1:0] result_q_s9;

  always @(posedge clk) begin
    result_i_s9 <= real_real - imaginary_imaginary;
    result_q_s9 <= real_imaginary + imaginary_real;
  end

  // ROUNDING
  // Results stay within 23,171, so 16 bits of the rounded sum are kept.
  localparam [SUM-1:0] HALF = 1 << (FRACTION - 1);

  wire [SUM-1:0] rounded_i = result_i_s9 + HALF;
  wire [SUM-1:0] rounded_q = result_q_s9 + HALF;

  assign multiply_result_s9 = {rounded_q[FRACTION+:SAMPLE], rounded_i[FRACTION+:SAMPLE]};

  wire unused_rounded = &{1'b0, rounded_i[SUM-1:FRACTION+SAMPLE], rounded_i[FRACTION-1:0],
                          rounded_q[SUM-1:FRACTION+SAMPLE], rounded_q[FRACTION-1:0]};

endmodule
