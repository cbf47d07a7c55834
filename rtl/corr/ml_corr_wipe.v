// Carrier wipe-off, dither and replica base of stage 2.
module ml_corr_wipe (
    corr_sample_s2,
    corr_dither_shift,
    nco_quadrant_s2,
    nco_fraction_s2,
    nco_dither_s2,
    wiped_i_s2,
    wiped_q_s2,
    base_s2
);

  `include "ml_sizes.vh"
  `include "ml_ctx.vh"
  `include "ml_engine.vh"

  input wire [ML_SAMPLE_BITS-1:0] corr_sample_s2;
  input wire [CFG_DITHER_BITS-1:0] corr_dither_shift;
  input wire [QUADRANT_BITS-1:0] nco_quadrant_s2;
  input wire [REPLICA_TOP_BITS-1:0] nco_fraction_s2;
  input wire [REPLICA_TOP_BITS-1:0] nco_dither_s2;
  output wire [WIPE_BITS-1:0] wiped_i_s2;
  output wire [WIPE_BITS-1:0] wiped_q_s2;
  output wire [BASE_BITS-1:0] base_s2;

  // CARRIER WIPE-OFF
  function signed [WIPE_BITS-1:0] rotate_term;
    input [ML_SAMPLE_PART_BITS-1:0] level;
    input double;
    input negative;
    reg signed [WIPE_BITS-1:0] wide;
    begin
      wide = double ? {level[ML_SAMPLE_PART_BITS-1], level, 1'b0} :
          {{2{level[ML_SAMPLE_PART_BITS-1]}}, level};
      rotate_term = negative ? -wide : wide;
    end
  endfunction

  wire [ML_SAMPLE_PART_BITS-1:0] sample_i_s2 = corr_sample_s2[ML_SAMPLE_BITS-1-:ML_SAMPLE_PART_BITS];
  wire [ML_SAMPLE_PART_BITS-1:0] sample_q_s2 = corr_sample_s2[ML_SAMPLE_PART_BITS-1:0];

  // C is 2 or -2 when the two low quadrant bits agree and S is 2 or -2 otherwise.
  wire cosine_double = nco_quadrant_s2[1] ~^ nco_quadrant_s2[0];
  wire cosine_negative = nco_quadrant_s2[2] ^ nco_quadrant_s2[1];
  wire sine_negative = nco_quadrant_s2[2];

  assign wiped_i_s2 = rotate_term(
      sample_i_s2, cosine_double, cosine_negative
  ) + rotate_term(
      sample_q_s2, !cosine_double, sine_negative
  );
  assign wiped_q_s2 = rotate_term(
      sample_q_s2, cosine_double, cosine_negative
  ) + rotate_term(
      sample_i_s2, !cosine_double, !sine_negative
  );

  // DITHER AND REPLICA BASE
  reg [REPLICA_TOP_BITS-1:0] dither_steps;
  reg [REPLICA_TOP_BITS-1:0] dither_offset;

  always @(*) begin
    dither_steps  = nco_dither_s2 >> (DITHER_TOP_SHIFT - corr_dither_shift);
    dither_offset = (8'd1 << (corr_dither_shift - 1'b1)) - 1'b1;
    if (corr_dither_shift == 4'd0 || corr_dither_shift > DITHER_SHIFT_LIMIT) begin
      dither_steps  = {REPLICA_TOP_BITS{1'b0}};
      dither_offset = {REPLICA_TOP_BITS{1'b0}};
    end
  end

  wire [BASE_BITS-1:0] dither = {1'b0, dither_steps, 1'b0} - {2'b00, dither_offset};

  assign base_s2 = {2'b00, nco_fraction_s2} + dither;

endmodule
