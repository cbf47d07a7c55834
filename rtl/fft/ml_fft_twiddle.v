// Twiddles of lanes 1 to 3, four stages from the butterfly count.
module ml_fft_twiddle (
    clk,
    rst_n,
    twiddle_clear,
    twiddle_step_s2,
    twiddle_pass,
    twiddle_inverse,
    twiddle_value_s6
);

  `include "ml_fft.vh"

  input wire clk;
  input wire rst_n;
  input wire twiddle_clear;  // first cycle of a pass
  input wire twiddle_step_s2;  // a butterfly is at stage 2
  input wire [FFT_PASS_BITS-1:0] twiddle_pass;
  input wire twiddle_inverse;
  output wire [(FFT_WORD_POINTS-1)*2*FFT_TWIDDLE_BITS-1:0] twiddle_value_s6;  // lane m at 32(m-1), real in the low half

  localparam integer LANES = FFT_WORD_POINTS - 1;
  localparam integer INDEX = FFT_TWIDDLE_INDEX_BITS;
  localparam integer COUNT = FFT_ADDRESS_BITS;
  localparam integer QUARTER_BITS = FFT_TWIDDLE_QUARTER_BITS;
  localparam [QUARTER_BITS-1:0] OCTANT = 10'd512;
  localparam integer TABLE = FFT_TWIDDLE_MAGNITUDE_BITS;
  localparam integer TWIDDLE = FFT_TWIDDLE_BITS;

  // BUTTERFLY COUNT
  reg [COUNT-1:0] twiddle_butterfly;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      twiddle_butterfly <= {COUNT{1'b0}};
    end else if (twiddle_clear) begin
      twiddle_butterfly <= {COUNT{1'b0}};
    end else if (twiddle_step_s2) begin
      twiddle_butterfly <= twiddle_butterfly + 1'b1;
    end
  end

  // EXPONENTS
  // The exponent step r 4^s is the butterfly count shifted up by 2s, because
  // r is the count modulo the stride 4^(5-s).
  reg [COUNT-1:0] step;

  always @(*) begin
    case (twiddle_pass)
      3'd0: step = twiddle_butterfly;
      3'd1: step = {twiddle_butterfly[7:0], 2'b00};
      3'd2: step = {twiddle_butterfly[5:0], 4'b0000};
      3'd3: step = {twiddle_butterfly[3:0], 6'b000000};
      3'd4: step = {twiddle_butterfly[1:0], 8'b00000000};
      default: step = {COUNT{1'b0}};
    endcase
  end

  reg [COUNT-1:0] twiddle_step_s3;
  reg [INDEX-1:0] twiddle_triple_s3;

  always @(posedge clk) begin
    twiddle_step_s3   <= step;
    twiddle_triple_s3 <= {2'b00, step} + {1'b0, step, 1'b0};
  end

  wire [3*INDEX-1:0] exponent_s3 = {
    twiddle_triple_s3, {1'b0, twiddle_step_s3, 1'b0}, {2'b00, twiddle_step_s3}
  };

  // LANES
  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      wire [INDEX-1:0] exponent = exponent_s3[lane*INDEX+:INDEX];
      wire [QUARTER_BITS-1:0] offset = exponent[QUARTER_BITS-1:0];
      wire upper = offset > OCTANT;

      // Octant fold
      reg [QUARTER_BITS-1:0] index_s4;
      reg [1:0] quadrant_s4;
      reg swap_s4;

      always @(posedge clk) begin
        index_s4    <= upper ? -offset : offset;
        quadrant_s4 <= exponent[INDEX-1:QUARTER_BITS];
        swap_s4     <= upper;
      end

      // Table
      wire [2*TABLE-1:0] rom_value;

      ml_fft_twiddle_rom u_rom (
          .rom_index(index_s4),
          .rom_value(rom_value)
      );

      reg [2*TABLE-1:0] value_s5;
      reg [1:0] quadrant_s5;
      reg swap_s5;

      always @(posedge clk) begin
        value_s5    <= rom_value;
        quadrant_s5 <= quadrant_s4;
        swap_s5     <= swap_s4;
      end

      // Quadrant and direction signs
      // cos(e) is the table's sin past the octant, and each quadrant turns
      // (cos, sin) by 90 degrees. The forward twiddle is cos - j sin.
      wire [TABLE-1:0] table_cos = value_s5[TABLE+:TABLE];
      wire [TABLE-1:0] table_sin = value_s5[0+:TABLE];
      wire [TABLE-1:0] octant_cos = swap_s5 ? table_sin : table_cos;
      wire [TABLE-1:0] octant_sin = swap_s5 ? table_cos : table_sin;
      wire [TWIDDLE-1:0] real_magnitude = {1'b0, quadrant_s5[0] ? octant_sin : octant_cos};
      wire [TWIDDLE-1:0] imaginary_magnitude = {1'b0, quadrant_s5[0] ? octant_cos : octant_sin};
      wire real_negative = quadrant_s5[1] ^ quadrant_s5[0];
      wire imaginary_negative = quadrant_s5[1] ^ ~twiddle_inverse;

      reg [2*TWIDDLE-1:0] value_s6;

      always @(posedge clk) begin
        value_s6 <= {
          imaginary_negative ? -imaginary_magnitude : imaginary_magnitude,
          real_negative ? -real_magnitude : real_magnitude
        };
      end

      assign twiddle_value_s6[lane*2*TWIDDLE+:2*TWIDDLE] = value_s6;
    end
  endgenerate

endmodule
