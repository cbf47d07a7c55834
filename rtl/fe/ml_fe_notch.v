// Two adaptive complex notch sections of one band on one shared multiplier pair.
module ml_fe_notch (
    clk,
    rst_n,
    notch_phase,
    notch_y_valid,
    notch_y_component,
    notch_y_odd,
    notch_y,
    notch_marked,
    notch_enable,
    notch_rate,
    notch_start,
    notch_out_valid,
    notch_out_component,
    notch_out_odd,
    notch_out,
    notch_theta,
    notch_depth
);

  `include "ml_sizes.vh"
  `include "ml_fe.vh"

  localparam integer SECTIONS = FE_NOTCH_SECTIONS;
  localparam integer STATE_BITS = FE_NOTCH_STATE_BITS;
  localparam integer RESIDUAL_BITS = FE_NOTCH_RESIDUAL_BITS;
  localparam integer THETA_BITS = FE_NOTCH_THETA_BITS;
  localparam integer DEPTH_BITS = FE_NOTCH_DEPTH_BITS;
  localparam integer TRIG_BITS = FE_NOTCH_TRIG_BITS;
  localparam integer PRODUCT_BITS = FE_NOTCH_PRODUCT_BITS;
  localparam integer AMPLITUDE_BITS = STATE_BITS + 1;
  localparam integer DIRECTION_BITS = STATE_BITS + 2;

  input wire clk;
  input wire rst_n;
  input wire [ML_SLOT_PHASE_BITS-1:0] notch_phase;
  input wire notch_y_valid;
  input wire notch_y_component;  // 0 I, 1 Q
  input wire notch_y_odd;
  input signed [FE_Y_BITS-1:0] notch_y;
  input wire notch_marked;  // gap or blanked input of this slot
  input wire [SECTIONS-1:0] notch_enable;
  input wire [SECTIONS*FE_NOTCH_RATE_BITS-1:0] notch_rate;
  input wire [SECTIONS*FE_NOTCH_START_BITS-1:0] notch_start;
  output wire notch_out_valid;
  output wire notch_out_component;
  output wire notch_out_odd;
  output signed [FE_Y_BITS-1:0] notch_out;
  output wire [SECTIONS*THETA_BITS-1:0] notch_theta;
  output wire [SECTIONS*DEPTH_BITS-1:0] notch_depth;

  localparam signed [RESIDUAL_BITS-1:0] OUTPUT_MAX = FE_NOTCH_OUTPUT_MAX[RESIDUAL_BITS-1:0];
  localparam signed [RESIDUAL_BITS-1:0] OUTPUT_MIN = -OUTPUT_MAX;
  localparam [ML_SLOT_PHASE_BITS-1:0] PHASE_DIRECTION = FE_NOTCH_PHASE_DIRECTION[ML_SLOT_PHASE_BITS-1:0];
  localparam [ML_SLOT_PHASE_BITS-1:0] PHASE_THETA = FE_NOTCH_PHASE_THETA[ML_SLOT_PHASE_BITS-1:0];
  localparam [ML_SLOT_PHASE_BITS-1:0] PHASE_DEPTH = FE_NOTCH_PHASE_DEPTH[ML_SLOT_PHASE_BITS-1:0];
  localparam [ML_SLOT_PHASE_BITS-1:0] PHASE_TABLE0 = FE_NOTCH_PHASE_TABLE0[ML_SLOT_PHASE_BITS-1:0];
  localparam [ML_SLOT_PHASE_BITS-1:0] PHASE_TABLE1 = FE_NOTCH_PHASE_TABLE1[ML_SLOT_PHASE_BITS-1:0];
  localparam [ML_SLOT_PHASE_BITS-1:0] PHASE_MULTIPLY0 = FE_NOTCH_PHASE_MULTIPLY0[ML_SLOT_PHASE_BITS-1:0];
  localparam [ML_SLOT_PHASE_BITS-1:0] PHASE_MULTIPLY1 = FE_NOTCH_PHASE_MULTIPLY1[ML_SLOT_PHASE_BITS-1:0];

  // SHARED PIPELINE
  reg signed [AMPLITUDE_BITS-1:0] notch_difference;  // a - D
  reg [DEPTH_BITS-1:0] notch_amplitude;  // (|sI| + |sQ|) >> 1
  reg notch_up;
  reg notch_down;
  reg signed [TRIG_BITS-1:0] notch_cos;
  reg signed [TRIG_BITS-1:0] notch_sin;
  reg signed [PRODUCT_BITS-1:0] notch_product_first;
  reg signed [PRODUCT_BITS-1:0] notch_product_second;

  // Per-section values gathered for the shared steps
  wire [SECTIONS*STATE_BITS-1:0] section_state_i;
  wire [SECTIONS*STATE_BITS-1:0] section_state_q;
  wire [SECTIONS-1:0] section_sign_i;
  wire [SECTIONS-1:0] section_sign_q;
  wire [SECTIONS*THETA_BITS-1:0] section_theta;
  wire [SECTIONS*FE_Y_BITS-1:0] section_out;
  wire [SECTIONS-1:0] section_valid;
  wire [SECTIONS-1:0] section_component;
  wire [SECTIONS-1:0] section_odd;

  // SECTIONS
  genvar section;
  generate
    for (section = 0; section < SECTIONS; section = section + 1) begin : g_section
      localparam integer MULTIPLY_NUMBER =
          section == 0 ? FE_NOTCH_PHASE_MULTIPLY0 : FE_NOTCH_PHASE_MULTIPLY1;
      localparam integer STATE_I_NUMBER = (MULTIPLY_NUMBER + 1) % ML_SLOT_CYCLES;
      localparam integer STATE_Q_NUMBER = (MULTIPLY_NUMBER + 2) % ML_SLOT_CYCLES;
      localparam [ML_SLOT_PHASE_BITS-1:0] OFFSET = section;
      localparam [ML_SLOT_PHASE_BITS-1:0] PHASE_STATE_I = STATE_I_NUMBER[ML_SLOT_PHASE_BITS-1:0];
      localparam [ML_SLOT_PHASE_BITS-1:0] PHASE_STATE_Q = STATE_Q_NUMBER[ML_SLOT_PHASE_BITS-1:0];

      wire enable;
      wire [FE_NOTCH_RATE_BITS-1:0] rate;
      wire [FE_NOTCH_START_BITS-1:0] start;
      wire in_valid;
      wire in_component;
      wire in_odd;
      wire signed [FE_Y_BITS-1:0] in_y;
      reg signed [STATE_BITS-1:0] state_i;  // t, or s between its two updates
      reg signed [STATE_BITS-1:0] state_q;
      reg signed [RESIDUAL_BITS-1:0] residual;  // e of the last component
      reg residual_valid;
      reg residual_component;
      reg residual_odd;
      reg sign_i;
      reg [THETA_BITS-1:0] theta;
      reg [DEPTH_BITS-1:0] depth;
      wire signed [STATE_BITS-1:0] state_in;
      wire signed [RESIDUAL_BITS-1:0] residual_next;
      wire signed [STATE_BITS-1:0] state_sum;
      wire signed [STATE_BITS-1:0] state_i_next;
      wire signed [STATE_BITS-1:0] state_q_next;
      wire signed [RESIDUAL_BITS-1:0] state_scaled;
      wire [THETA_BITS-1:0] step;
      wire signed [PRODUCT_BITS:0] product_difference;
      wire signed [PRODUCT_BITS:0] product_sum;
      wire [FE_NOTCH_TRIG_SHIFT-1:0] difference_unused;
      wire [FE_NOTCH_TRIG_SHIFT-1:0] sum_unused;
      wire [PRODUCT_BITS-FE_NOTCH_TRIG_SHIFT-STATE_BITS:0] difference_high_unused;
      wire [PRODUCT_BITS-FE_NOTCH_TRIG_SHIFT-STATE_BITS:0] sum_high_unused;
      wire [AMPLITUDE_BITS-DEPTH_BITS-1:0] depth_step_unused;
      wire [RESIDUAL_BITS-FE_Y_BITS-1:0] out_limited_unused;

      assign enable = notch_enable[section];
      assign rate   = notch_rate[section*FE_NOTCH_RATE_BITS+:FE_NOTCH_RATE_BITS];
      assign start  = notch_start[section*FE_NOTCH_START_BITS+:FE_NOTCH_START_BITS];

      // Input of the section
      if (section == 0) begin : g_first
        assign in_valid = notch_y_valid;
        assign in_component = notch_y_component;
        assign in_odd = notch_y_odd;
        assign in_y = notch_y;
      end else begin : g_next
        assign in_valid = section_valid[section-1];
        assign in_component = section_component[section-1];
        assign in_odd = section_odd[section-1];
        assign in_y = section_out[(section-1)*FE_Y_BITS+:FE_Y_BITS];
      end

      // Residual e = x - (t >>> 5)
      assign state_in = in_component ? state_q : state_i;
      assign state_scaled = {
        {(RESIDUAL_BITS - STATE_BITS + FE_NOTCH_POLE_SHIFT) {state_in[STATE_BITS-1]}},
        state_in[STATE_BITS-1:FE_NOTCH_POLE_SHIFT]
      };
      assign residual_next = {{(RESIDUAL_BITS - FE_Y_BITS) {in_y[FE_Y_BITS-1]}}, in_y} -
          state_scaled;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          residual_valid <= 1'b0;
        end else begin
          residual_valid <= in_valid;
        end
      end

      always @(posedge clk) begin
        residual_component <= in_component;
        residual_odd <= in_odd;
        if (in_valid) begin
          residual <= residual_next;
        end
        if (in_valid && !in_component) begin
          sign_i <= residual_next[RESIDUAL_BITS-1];
        end
      end

      // Output, limited, and 0 for a marked input
      reg signed [RESIDUAL_BITS-1:0] out_limited;

      always @(*) begin
        if (notch_marked) begin
          out_limited = {RESIDUAL_BITS{1'b0}};
        end else if (residual > OUTPUT_MAX) begin
          out_limited = OUTPUT_MAX;
        end else if (residual < OUTPUT_MIN) begin
          out_limited = OUTPUT_MIN;
        end else begin
          out_limited = residual;
        end
      end

      assign {out_limited_unused, section_out[section*FE_Y_BITS+:FE_Y_BITS]} = out_limited;
      assign section_valid[section] = residual_valid;
      assign section_component[section] = residual_component;
      assign section_odd[section] = residual_odd;

      // State s = e + t, then t = w s
      assign state_sum = {{(STATE_BITS - RESIDUAL_BITS) {residual[RESIDUAL_BITS-1]}}, residual} +
          (residual_component ? state_q : state_i);
      assign {difference_high_unused, state_i_next, difference_unused} = product_difference;
      assign {sum_high_unused, state_q_next, sum_unused} = product_sum;
      assign product_difference = notch_product_first - notch_product_second;
      assign product_sum = notch_product_first + notch_product_second;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          state_i <= {STATE_BITS{1'b0}};
          state_q <= {STATE_BITS{1'b0}};
        end else if (!enable) begin
          state_i <= {STATE_BITS{1'b0}};
          state_q <= {STATE_BITS{1'b0}};
        end else begin
          if (residual_valid && !residual_component) begin
            state_i <= state_sum;
          end else if (notch_phase == PHASE_STATE_I) begin
            state_i <= state_i_next;
          end
          if (residual_valid && residual_component) begin
            state_q <= state_sum;
          end else if (notch_phase == PHASE_STATE_Q) begin
            state_q <= state_q_next;
          end
        end
      end

      // Frequency and depth
      wire signed [AMPLITUDE_BITS-1:0] depth_step;

      wire [DEPTH_BITS-1:0] depth_step_low;

      assign depth_step = notch_difference >>> FE_NOTCH_DEPTH_SHIFT;
      assign {depth_step_unused, depth_step_low} = depth_step;
      assign step = {{(THETA_BITS - 1) {1'b0}}, 1'b1} << rate;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          theta <= {THETA_BITS{1'b0}};
          depth <= {DEPTH_BITS{1'b0}};
        end else if (!enable) begin
          theta <= {start, {(THETA_BITS - FE_NOTCH_START_BITS) {1'b0}}};
          depth <= {DEPTH_BITS{1'b0}};
        end else if (!notch_marked) begin
          if (notch_phase == PHASE_THETA + OFFSET && notch_down) begin
            theta <= theta - step;
          end else if (notch_phase == PHASE_THETA + OFFSET && notch_up) begin
            theta <= theta + step;
          end
          if (notch_phase == PHASE_DEPTH + OFFSET) begin
            depth <= depth + depth_step_low;
          end
        end
      end

      assign section_state_i[section*STATE_BITS+:STATE_BITS] = state_i;
      assign section_state_q[section*STATE_BITS+:STATE_BITS] = state_q;
      assign section_sign_i[section] = sign_i;
      assign section_sign_q[section] = residual[RESIDUAL_BITS-1];
      assign section_theta[section*THETA_BITS+:THETA_BITS] = theta;
      assign notch_theta[section*THETA_BITS+:THETA_BITS] = theta;
      assign notch_depth[section*DEPTH_BITS+:DEPTH_BITS] = depth;
    end
  endgenerate

  // SECTION SELECT
  // Section 1 runs every shared step one phase after section 0, except the
  // table and products, which wait until section 0 has finished with them.
  wire select_direction;
  wire select_theta;
  wire select_table;
  wire select_multiply;
  wire signed [STATE_BITS-1:0] pick_state_i;
  wire signed [STATE_BITS-1:0] pick_state_q;
  wire pick_sign_i;
  wire pick_sign_q;
  wire [DEPTH_BITS-1:0] pick_depth;
  wire [THETA_BITS-1:0] pick_theta;
  wire signed [STATE_BITS-1:0] multiply_state_i;
  wire signed [STATE_BITS-1:0] multiply_state_q;

  assign select_direction = notch_phase != PHASE_DIRECTION;
  assign select_theta = notch_phase != PHASE_THETA;
  assign select_table = notch_phase == PHASE_TABLE1;
  assign select_multiply = notch_phase == PHASE_MULTIPLY1 || notch_phase == PHASE_MULTIPLY1 + 1'b1;

  assign pick_state_i = section_state_i[select_direction*STATE_BITS+:STATE_BITS];
  assign pick_state_q = section_state_q[select_direction*STATE_BITS+:STATE_BITS];
  assign pick_sign_i = section_sign_i[select_direction];
  assign pick_sign_q = section_sign_q[select_direction];
  assign pick_depth = notch_depth[select_theta*DEPTH_BITS+:DEPTH_BITS];
  assign pick_theta = section_theta[select_table*THETA_BITS+:THETA_BITS];
  assign multiply_state_i = section_state_i[select_multiply*STATE_BITS+:STATE_BITS];
  assign multiply_state_q = section_state_q[select_multiply*STATE_BITS+:STATE_BITS];

  // DIRECTION AND AMPLITUDE
  // g = sgn(eI) sQ - sgn(eQ) sI and |sI| + |sQ|, each as one add of
  // complemented operands with the increments on the carry in
  wire [DIRECTION_BITS-1:0] wide_i;
  wire [DIRECTION_BITS-1:0] wide_q;
  wire [DIRECTION_BITS-1:0] direction_first;
  wire [DIRECTION_BITS-1:0] direction_second;
  wire [DIRECTION_BITS-1:0] direction;
  wire negative_i;
  wire negative_q;
  wire [AMPLITUDE_BITS-1:0] magnitude_i;
  wire [AMPLITUDE_BITS-1:0] magnitude_q;
  wire signed [AMPLITUDE_BITS-1:0] half_amplitude;
  wire [DEPTH_BITS-1:0] half_amplitude_next;
  wire amplitude_unused;
  wire signed [AMPLITUDE_BITS-1:0] depth_wide;

  assign wide_i = {{2{pick_state_i[STATE_BITS-1]}}, pick_state_i};
  assign wide_q = {{2{pick_state_q[STATE_BITS-1]}}, pick_state_q};
  assign direction_first = pick_sign_i ? ~wide_q : wide_q;
  assign direction_second = pick_sign_q ? wide_i : ~wide_i;
  assign direction = direction_first + direction_second + {{(DIRECTION_BITS - 1) {1'b0}}, pick_sign_i}
      + {{(DIRECTION_BITS - 1) {1'b0}}, !pick_sign_q};
  assign negative_i = pick_state_i[STATE_BITS-1];
  assign negative_q = pick_state_q[STATE_BITS-1];
  assign magnitude_i = negative_i ? ~{1'b1, pick_state_i} : {1'b0, pick_state_i};
  assign magnitude_q = negative_q ? ~{1'b1, pick_state_q} : {1'b0, pick_state_q};
  assign {half_amplitude_next, amplitude_unused} = magnitude_i + magnitude_q +
      {{(AMPLITUDE_BITS - 1) {1'b0}}, negative_i} + {{(AMPLITUDE_BITS - 1) {1'b0}}, negative_q};
  assign half_amplitude = {1'b0, notch_amplitude};
  assign depth_wide = {1'b0, pick_depth};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      notch_up   <= 1'b0;
      notch_down <= 1'b0;
    end else begin
      notch_up   <= direction[DIRECTION_BITS-1];
      notch_down <= !direction[DIRECTION_BITS-1] && direction != {DIRECTION_BITS{1'b0}};
    end
  end

  always @(posedge clk) begin
    notch_amplitude  <= half_amplitude_next;
    notch_difference <= half_amplitude - depth_wide;
  end

  // ZERO FROM THE TABLE
  wire [FE_NOTCH_TABLE_BITS-1:0] table_index;
  wire [FE_NOTCH_TABLE_BITS-1:0] table_mirror;
  wire [TRIG_BITS-2:0] table_value;
  wire [TRIG_BITS-2:0] table_mirror_value;
  wire [1:0] quadrant;
  wire [THETA_BITS-FE_NOTCH_TABLE_BITS-3:0] theta_unused;
  wire signed [TRIG_BITS-1:0] value_plain;
  wire signed [TRIG_BITS-1:0] value_mirror;
  reg signed [TRIG_BITS-1:0] zero_cos;
  reg signed [TRIG_BITS-1:0] zero_sin;

  assign {quadrant, table_index, theta_unused} = pick_theta;
  assign table_mirror = ~table_index;
  assign value_plain = {1'b0, table_value};
  assign value_mirror = {1'b0, table_mirror_value};

  ml_fe_notch_table u_table (
      .table_index(table_index),
      .table_value(table_value)
  );

  ml_fe_notch_table u_table_mirror (
      .table_index(table_mirror),
      .table_value(table_mirror_value)
  );

  always @(*) begin
    case (quadrant)
      2'd0: begin
        zero_cos = value_mirror;
        zero_sin = value_plain;
      end
      2'd1: begin
        zero_cos = -value_plain;
        zero_sin = value_mirror;
      end
      2'd2: begin
        zero_cos = -value_mirror;
        zero_sin = -value_plain;
      end
      default: begin
        zero_cos = value_plain;
        zero_sin = -value_mirror;
      end
    endcase
  end

  always @(posedge clk) begin
    if (notch_phase == PHASE_TABLE0 || notch_phase == PHASE_TABLE1) begin
      notch_cos <= zero_cos;
      notch_sin <= zero_sin;
    end
  end

  // PRODUCTS
  // The first cycle forms C sI and S sQ for tI, the second C sQ and S sI for
  // tQ. The sum and difference are taken by the section in the next cycle.
  wire multiply_second;
  wire signed [STATE_BITS-1:0] operand_first;
  wire signed [STATE_BITS-1:0] operand_second;

  assign multiply_second = notch_phase == PHASE_MULTIPLY0 + 1'b1 ||
      notch_phase == PHASE_MULTIPLY1 + 1'b1;
  assign operand_first = multiply_second ? multiply_state_q : multiply_state_i;
  assign operand_second = multiply_second ? multiply_state_i : multiply_state_q;

  always @(posedge clk) begin
    notch_product_first  <= notch_cos * operand_first;
    notch_product_second <= notch_sin * operand_second;
  end

  // OUTPUT
  assign notch_out_valid = section_valid[SECTIONS-1];
  assign notch_out_component = section_component[SECTIONS-1];
  assign notch_out_odd = section_odd[SECTIONS-1];
  assign notch_out = section_out[(SECTIONS-1)*FE_Y_BITS+:FE_Y_BITS];

endmodule
