// DC removal of one band, I and Q in consecutive cycles through one datapath.
module ml_fe_dc (
    clk,
    rst_n,
    dc_input_valid,
    dc_input_sample,
    dc_input_gap,
    dc_input_odd,
    dc_enable,
    dc_shift,
    dc_y_valid,
    dc_y_component,
    dc_y_odd,
    dc_y
);

  `include "ml_sizes.vh"
  `include "ml_fe.vh"

  input wire clk;
  input wire rst_n;
  input wire dc_input_valid;
  input wire [ML_SAMPLE_BITS-1:0] dc_input_sample;
  input wire dc_input_gap;
  input wire dc_input_odd;
  input wire dc_enable;
  input wire [FE_DC_SHIFT_BITS-1:0] dc_shift;
  output reg dc_y_valid;
  output reg dc_y_component;  // 0 I, 1 Q
  output reg dc_y_odd;
  output reg signed [FE_Y_BITS-1:0] dc_y;

  // CAPTURE
  reg [ML_SAMPLE_BITS-1:0] dc_sample_s1;
  reg dc_gap_s1;
  reg dc_odd_s1;
  reg dc_enable_s1;
  reg [FE_DC_SHIFT_BITS-1:0] dc_shift_s1;
  reg dc_first_s1;  // I in this cycle
  reg dc_second_s1;  // Q in this cycle

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dc_first_s1  <= 1'b0;
      dc_second_s1 <= 1'b0;
    end else begin
      dc_first_s1  <= dc_input_valid;
      dc_second_s1 <= dc_first_s1;
    end
  end

  always @(posedge clk) begin
    if (dc_input_valid) begin
      dc_sample_s1 <= dc_input_sample;
      dc_gap_s1 <= dc_input_gap;
      dc_odd_s1 <= dc_input_odd;
      dc_enable_s1 <= dc_enable;
      dc_shift_s1 <= dc_shift;
    end
  end

  // OUTPUT AND DIFFERENCE
  reg signed [FE_DC_BITS-1:0] dc_estimate_i;
  reg signed [FE_DC_BITS-1:0] dc_estimate_q;
  wire dc_component_s1;
  wire signed [ML_RF_BITS-1:0] dc_code_s1;
  wire signed [FE_LEVEL_BITS-1:0] dc_level_s1;
  wire signed [FE_DC_BITS-1:0] dc_estimate_s1;
  wire signed [FE_Y_BITS-1:0] dc_scaled_s1;
  wire signed [FE_Y_BITS-1:0] dc_removed_s1;
  wire signed [FE_DC_BITS-1:0] dc_target_s1;
  reg signed [FE_DC_BITS-1:0] dc_diff_s2;
  reg dc_update_s2;
  reg dc_component_s2;

  assign dc_component_s1 = dc_second_s1;
  assign dc_code_s1 = dc_component_s1 ? dc_sample_s1[ML_RF_BITS-1:0]
      : dc_sample_s1[ML_SAMPLE_BITS-1:ML_RF_BITS];
  assign dc_level_s1 = {dc_code_s1, 1'b1};
  assign dc_estimate_s1 = dc_component_s1 ? dc_estimate_q : dc_estimate_i;
  assign dc_scaled_s1 = {
    {(FE_Y_BITS - FE_LEVEL_BITS - FE_Y_SCALE_SHIFT) {dc_level_s1[FE_LEVEL_BITS-1]}},
    dc_level_s1,
    {FE_Y_SCALE_SHIFT{1'b0}}
  };
  assign dc_target_s1 = {
    {(FE_DC_BITS - FE_LEVEL_BITS - FE_DC_SCALE_SHIFT) {dc_level_s1[FE_LEVEL_BITS-1]}},
    dc_level_s1,
    {FE_DC_SCALE_SHIFT{1'b0}}
  };

  // The estimate never leaves the range of 4096x, so the 24-bit difference
  // cannot wrap and ten bits of dc >>> 8 give y exactly (|y| <= 480).
  assign dc_removed_s1 = dc_scaled_s1 - dc_estimate_s1[FE_DC_OUT_SHIFT+:FE_Y_BITS];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dc_y_valid   <= 1'b0;
      dc_update_s2 <= 1'b0;
    end else begin
      dc_y_valid   <= dc_first_s1 || dc_second_s1;
      dc_update_s2 <= (dc_first_s1 || dc_second_s1) && dc_enable_s1 && !dc_gap_s1;
    end
  end

  always @(posedge clk) begin
    dc_y_component <= dc_component_s1;
    dc_y_odd <= dc_odd_s1;
    dc_component_s2 <= dc_component_s1;
    dc_diff_s2 <= dc_target_s1 - dc_estimate_s1;
    if (dc_gap_s1) begin
      dc_y <= {FE_Y_BITS{1'b0}};
    end else if (dc_enable_s1) begin
      dc_y <= dc_removed_s1;
    end else begin
      dc_y <= dc_scaled_s1;
    end
  end

  // ESTIMATE UPDATE
  reg signed [FE_DC_BITS-1:0] dc_step_s3;
  reg dc_update_s3;
  reg dc_component_s3;
  wire signed [FE_DC_BITS-1:0] dc_shifted_s2;

  assign dc_shifted_s2 = dc_diff_s2 >>> dc_shift_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dc_update_s3 <= 1'b0;
    end else begin
      dc_update_s3 <= dc_update_s2;
    end
  end

  always @(posedge clk) begin
    dc_component_s3 <= dc_component_s2;
    dc_step_s3 <= dc_shifted_s2;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dc_estimate_i <= {FE_DC_BITS{1'b0}};
      dc_estimate_q <= {FE_DC_BITS{1'b0}};
    end else if (dc_update_s3) begin
      if (dc_component_s3) begin
        dc_estimate_q <= dc_estimate_q + dc_step_s3;
      end else begin
        dc_estimate_i <= dc_estimate_i + dc_step_s3;
      end
    end
  end

endmodule
