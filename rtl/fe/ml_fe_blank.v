// Pulse detection and hold of one band on the raw input codes.
module ml_fe_blank (
    clk,
    rst_n,
    blank_input_valid,
    blank_input_gap,
    blank_input_sample,
    blank_enable,
    blank_threshold,
    blank_hold,
    blank_input,
    blank_window
);

  `include "ml_sizes.vh"
  `include "ml_fe.vh"

  input wire clk;
  input wire rst_n;
  input wire blank_input_valid;
  input wire blank_input_gap;
  input wire [ML_SAMPLE_BITS-1:0] blank_input_sample;
  input wire blank_enable;
  input wire [FE_MAGNITUDE_BITS-1:0] blank_threshold;
  input wire [FE_HOLD_BITS-1:0] blank_hold;
  output wire blank_input;  // this input is blanked, with blank_input_valid
  output wire blank_window;  // an input of the last FE_HB_WINDOW is blanked

  localparam [FE_WINDOW_AGE_BITS-1:0] AGE_FULL = FE_HB_WINDOW[FE_WINDOW_AGE_BITS-1:0];
  localparam [FE_WINDOW_AGE_BITS-1:0] AGE_LAST = AGE_FULL - 1'b1;

  // MAGNITUDE
  // |2c + 1| is 2c + 1 for c >= 0 and 2(~c) + 1 below, so no adder is needed
  wire [ML_RF_BITS-1:0] code_i;
  wire [ML_RF_BITS-1:0] code_q;
  wire [ML_RF_BITS-1:0] level_i;
  wire [ML_RF_BITS-1:0] level_q;
  wire [FE_MAGNITUDE_BITS-1:0] magnitude;
  wire pulse;

  assign {code_i, code_q} = blank_input_sample;
  assign level_i = {code_i[ML_RF_BITS-1] ? ~code_i[ML_RF_BITS-2:0] : code_i[ML_RF_BITS-2:0], 1'b1};
  assign level_q = {code_q[ML_RF_BITS-1] ? ~code_q[ML_RF_BITS-2:0] : code_q[ML_RF_BITS-2:0], 1'b1};
  assign magnitude = {1'b0, level_i} + {1'b0, level_q};
  assign pulse = blank_enable && !blank_input_gap && magnitude >= blank_threshold;

  // HOLD AND WINDOW
  reg [FE_HOLD_BITS-1:0] blank_count;
  reg [FE_WINDOW_AGE_BITS-1:0] blank_age;  // inputs since the latest blanked one

  assign blank_input  = pulse || blank_count != {FE_HOLD_BITS{1'b0}};
  assign blank_window = blank_input || blank_age < AGE_LAST;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      blank_count <= {FE_HOLD_BITS{1'b0}};
      blank_age   <= AGE_FULL;
    end else if (blank_input_valid) begin
      if (pulse) begin
        blank_count <= blank_hold;
      end else if (blank_count != {FE_HOLD_BITS{1'b0}}) begin
        blank_count <= blank_count - 1'b1;
      end
      if (blank_input) begin
        blank_age <= {FE_WINDOW_AGE_BITS{1'b0}};
      end else if (blank_age != AGE_FULL) begin
        blank_age <= blank_age + 1'b1;
      end
    end
  end

endmodule
