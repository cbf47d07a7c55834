// Gain, rounding, limiting and marking of one band's tracking samples.
module ml_fe_requant (
    clk,
    rst_n,
    rq_z_valid,
    rq_z_component,
    rq_z,
    rq_gain,
    rq_mark,
    rq_blank,
    rq_index,
    track_valid,
    track_sample,
    track_index
);

  `include "ml_sizes.vh"
  `include "ml_regs.vh"
  `include "ml_fe.vh"

  input wire clk;
  input wire rst_n;
  input wire rq_z_valid;
  input wire rq_z_component;  // 0 I, 1 Q
  input signed [FE_Z_BITS-1:0] rq_z;
  input wire [FE_GAIN_BITS-1:0] rq_gain;
  input wire rq_mark;  // an input of the pair was a gap
  input wire rq_blank;  // an input of the half-band window was blanked
  input wire [ML_INDEX_BITS-1:0] rq_index;
  output reg track_valid;
  output reg [ML_SAMPLE_BITS-1:0] track_sample;
  output reg [ML_INDEX_BITS-1:0] track_index;

  localparam integer FE_PART_BITS = FE_Z_BITS + FE_GAIN_NIBBLE_BITS;
  localparam signed [FE_SCALED_BITS-1:0] FE_SCALED_MAX = ML_TRACK_LEVEL_MAX[FE_SCALED_BITS-1:0];
  localparam signed [FE_SCALED_BITS-1:0] FE_SCALED_MIN = -FE_SCALED_MAX;
  localparam signed [FE_PRODUCT_BITS-1:0] FE_PRODUCT_ROUND = FE_GAIN_ROUND[FE_PRODUCT_BITS-1:0];
  localparam [ML_SAMPLE_PART_BITS-1:0] FE_LEVEL_MAX = FE_SCALED_MAX[ML_SAMPLE_PART_BITS-1:0];
  localparam [ML_SAMPLE_PART_BITS-1:0] FE_LEVEL_MIN = FE_SCALED_MIN[ML_SAMPLE_PART_BITS-1:0];
  localparam [ML_SAMPLE_BITS-1:0] FE_GAP_CODE = {
    ML_SAMPLE_MARK_I[ML_SAMPLE_PART_BITS-1:0], ML_SAMPLE_MARK_Q_GAP[ML_SAMPLE_PART_BITS-1:0]
  };
  localparam [ML_SAMPLE_BITS-1:0] FE_BLANK_CODE = {
    ML_SAMPLE_MARK_I[ML_SAMPLE_PART_BITS-1:0], ML_SAMPLE_MARK_Q_BLANK[ML_SAMPLE_PART_BITS-1:0]
  };

  // PARTIAL PRODUCTS
  reg signed [FE_PART_BITS-1:0] rq_low_s1;
  reg signed [FE_PART_BITS-1:0] rq_high_s1;
  reg rq_valid_s1;
  reg rq_component_s1;
  wire signed [FE_PART_BITS-1:0] rq_z_wide;
  wire signed [FE_PART_BITS-1:0] rq_gain_low;
  wire signed [FE_PART_BITS-1:0] rq_gain_high;

  assign rq_z_wide = {{FE_GAIN_NIBBLE_BITS{rq_z[FE_Z_BITS-1]}}, rq_z};
  assign rq_gain_low = {
    {(FE_PART_BITS - FE_GAIN_NIBBLE_BITS) {1'b0}}, rq_gain[FE_GAIN_NIBBLE_BITS-1:0]
  };
  assign rq_gain_high = {
    {(FE_PART_BITS - FE_GAIN_NIBBLE_BITS) {1'b0}}, rq_gain[FE_GAIN_BITS-1:FE_GAIN_NIBBLE_BITS]
  };

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rq_valid_s1 <= 1'b0;
    end else begin
      rq_valid_s1 <= rq_z_valid;
    end
  end

  always @(posedge clk) begin
    rq_component_s1 <= rq_z_component;
    rq_low_s1 <= rq_z_wide * rq_gain_low;
    rq_high_s1 <= rq_z_wide * rq_gain_high;
  end

  // SUM AND ROUND
  reg signed [FE_SCALED_BITS-1:0] rq_scaled_s2;
  reg rq_valid_s2;
  reg rq_component_s2;
  wire signed [FE_PRODUCT_BITS-1:0] rq_low_wide_s1;
  wire signed [FE_PRODUCT_BITS-1:0] rq_high_wide_s1;
  wire signed [FE_SCALED_BITS-1:0] rq_rounded_s1;
  wire [FE_GAIN_SHIFT-1:0] rq_fraction_unused;

  assign rq_low_wide_s1 = {{FE_GAIN_NIBBLE_BITS{rq_low_s1[FE_PART_BITS-1]}}, rq_low_s1};
  assign rq_high_wide_s1 = {rq_high_s1, {FE_GAIN_NIBBLE_BITS{1'b0}}};
  assign {rq_rounded_s1, rq_fraction_unused} = rq_low_wide_s1 + rq_high_wide_s1 + FE_PRODUCT_ROUND;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rq_valid_s2 <= 1'b0;
    end else begin
      rq_valid_s2 <= rq_valid_s1;
    end
  end

  always @(posedge clk) begin
    rq_component_s2 <= rq_component_s1;
    rq_scaled_s2 <= rq_rounded_s1;
  end

  // LIMIT AND MARK
  reg [ML_SAMPLE_PART_BITS-1:0] rq_level_i_s3;
  reg [ML_SAMPLE_PART_BITS-1:0] rq_limited_s2;

  always @(*) begin
    if (rq_scaled_s2 > FE_SCALED_MAX) begin
      rq_limited_s2 = FE_LEVEL_MAX;
    end else if (rq_scaled_s2 < FE_SCALED_MIN) begin
      rq_limited_s2 = FE_LEVEL_MIN;
    end else begin
      rq_limited_s2 = rq_scaled_s2[ML_SAMPLE_PART_BITS-1:0];
    end
  end

  always @(posedge clk) begin
    if (rq_valid_s2 && !rq_component_s2) begin
      rq_level_i_s3 <= rq_limited_s2;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      track_valid <= 1'b0;
    end else begin
      track_valid <= rq_valid_s2 && rq_component_s2;
    end
  end

  always @(posedge clk) begin
    if (rq_valid_s2 && rq_component_s2) begin
      if (rq_mark) begin
        track_sample <= FE_GAP_CODE;
      end else if (rq_blank) begin
        track_sample <= FE_BLANK_CODE;
      end else begin
        track_sample <= {rq_level_i_s3, rq_limited_s2};
      end
      track_index <= rq_index;
    end
  end

endmodule
