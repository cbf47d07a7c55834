// Radix-2^2 butterfly and block shift over two stages.
module ml_fft_butterfly (
    clk,
    butterfly_first_i_s4,
    butterfly_first_q_s4,
    butterfly_other_s4,
    butterfly_inverse,
    butterfly_shift,
    butterfly_result_s6
);

  `include "ml_fft.vh"

  input wire clk;
  input wire [FFT_SAMPLE_BITS:0] butterfly_first_i_s4;  // lane 0 with the rounding constant
  input wire [FFT_SAMPLE_BITS:0] butterfly_first_q_s4;
  input wire [(FFT_WORD_POINTS-1)*FFT_POINT_BITS-1:0] butterfly_other_s4;  // lanes 1 to 3
  input wire butterfly_inverse;
  input wire [FFT_SHIFT_BITS-1:0] butterfly_shift;
  output wire [FFT_WORD_BITS-1:0] butterfly_result_s6;

  localparam integer SAMPLE = FFT_SAMPLE_BITS;
  localparam integer FIRST = SAMPLE + 1;
  localparam integer HALF = SAMPLE + 2;  // a0 + rounding, plus a2
  localparam integer PAIR = SAMPLE + 1;
  localparam integer FULL = SAMPLE + 3;

  wire signed [ FIRST-1:0] a0_i = butterfly_first_i_s4;
  wire signed [ FIRST-1:0] a0_q = butterfly_first_q_s4;
  wire signed [SAMPLE-1:0] a1_i = butterfly_other_s4[0*SAMPLE+:SAMPLE];
  wire signed [SAMPLE-1:0] a1_q = butterfly_other_s4[1*SAMPLE+:SAMPLE];
  wire signed [SAMPLE-1:0] a2_i = butterfly_other_s4[2*SAMPLE+:SAMPLE];
  wire signed [SAMPLE-1:0] a2_q = butterfly_other_s4[3*SAMPLE+:SAMPLE];
  wire signed [SAMPLE-1:0] a3_i = butterfly_other_s4[4*SAMPLE+:SAMPLE];
  wire signed [SAMPLE-1:0] a3_q = butterfly_other_s4[5*SAMPLE+:SAMPLE];

  // FIRST RADIX-2 STAGE
  // The inverse takes a3 - a1, which turns -j into +j in the second stage.
  wire signed [SAMPLE-1:0] minuend_i = butterfly_inverse ? a3_i : a1_i;
  wire signed [SAMPLE-1:0] minuend_q = butterfly_inverse ? a3_q : a1_q;
  wire signed [SAMPLE-1:0] subtrahend_i = butterfly_inverse ? a1_i : a3_i;
  wire signed [SAMPLE-1:0] subtrahend_q = butterfly_inverse ? a1_q : a3_q;

  reg signed  [  HALF-1:0] sum02_i_s5;
  reg signed  [  HALF-1:0] sum02_q_s5;
  reg signed  [  HALF-1:0] difference02_i_s5;
  reg signed  [  HALF-1:0] difference02_q_s5;
  reg signed  [  PAIR-1:0] sum13_i_s5;
  reg signed  [  PAIR-1:0] sum13_q_s5;
  reg signed  [  PAIR-1:0] difference13_i_s5;
  reg signed  [  PAIR-1:0] difference13_q_s5;

  always @(posedge clk) begin
    sum02_i_s5 <= {a0_i[FIRST-1], a0_i} + {{2{a2_i[SAMPLE-1]}}, a2_i};
    sum02_q_s5 <= {a0_q[FIRST-1], a0_q} + {{2{a2_q[SAMPLE-1]}}, a2_q};
    difference02_i_s5 <= {a0_i[FIRST-1], a0_i} - {{2{a2_i[SAMPLE-1]}}, a2_i};
    difference02_q_s5 <= {a0_q[FIRST-1], a0_q} - {{2{a2_q[SAMPLE-1]}}, a2_q};
    sum13_i_s5 <= {a1_i[SAMPLE-1], a1_i} + {a3_i[SAMPLE-1], a3_i};
    sum13_q_s5 <= {a1_q[SAMPLE-1], a1_q} + {a3_q[SAMPLE-1], a3_q};
    difference13_i_s5 <= {minuend_i[SAMPLE-1], minuend_i} - {subtrahend_i[SAMPLE-1], subtrahend_i};
    difference13_q_s5 <= {minuend_q[SAMPLE-1], minuend_q} - {subtrahend_q[SAMPLE-1], subtrahend_q};
  end

  // SECOND RADIX-2 STAGE
  wire signed [FULL-1:0] half02_i = {sum02_i_s5[HALF-1], sum02_i_s5};
  wire signed [FULL-1:0] half02_q = {sum02_q_s5[HALF-1], sum02_q_s5};
  wire signed [FULL-1:0] cross02_i = {difference02_i_s5[HALF-1], difference02_i_s5};
  wire signed [FULL-1:0] cross02_q = {difference02_q_s5[HALF-1], difference02_q_s5};
  wire signed [FULL-1:0] half13_i = {{2{sum13_i_s5[PAIR-1]}}, sum13_i_s5};
  wire signed [FULL-1:0] half13_q = {{2{sum13_q_s5[PAIR-1]}}, sum13_q_s5};
  wire signed [FULL-1:0] cross13_i = {{2{difference13_i_s5[PAIR-1]}}, difference13_i_s5};
  wire signed [FULL-1:0] cross13_q = {{2{difference13_q_s5[PAIR-1]}}, difference13_q_s5};

  wire signed [FULL-1:0] y0_i = half02_i + half13_i;
  wire signed [FULL-1:0] y0_q = half02_q + half13_q;
  wire signed [FULL-1:0] y1_i = cross02_i + cross13_q;
  wire signed [FULL-1:0] y1_q = cross02_q - cross13_i;
  wire signed [FULL-1:0] y2_i = half02_i - half13_i;
  wire signed [FULL-1:0] y2_q = half02_q - half13_q;
  wire signed [FULL-1:0] y3_i = cross02_i - cross13_q;
  wire signed [FULL-1:0] y3_q = cross02_q + cross13_i;

  // BLOCK SHIFT
  // The shift rule keeps every shifted value within 16 bits, so the top bits
  // are dropped without a check.
  wire [8*FULL-1:0] outputs = {y3_q, y3_i, y2_q, y2_i, y1_q, y1_i, y0_q, y0_i};

  genvar component;
  generate
    for (component = 0; component < 8; component = component + 1) begin : g_scale
      wire [  FULL-1:0] value = outputs[component*FULL+:FULL];
      reg  [SAMPLE-1:0] scaled;
      reg  [SAMPLE-1:0] scaled_s6;

      always @(*) begin
        case (butterfly_shift)
          2'd0: scaled = value[SAMPLE-1:0];
          2'd1: scaled = value[SAMPLE:1];
          2'd2: scaled = value[SAMPLE+1:2];
          default: scaled = value[SAMPLE+2:3];
        endcase
      end

      always @(posedge clk) begin
        scaled_s6 <= scaled;
      end

      assign butterfly_result_s6[component*SAMPLE+:SAMPLE] = scaled_s6;
    end
  endgenerate

endmodule
