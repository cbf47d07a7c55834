// One complex correlator: replica select, product and 27-bit accumulators.
module ml_corr_lane #(
    parameter integer LANE = 0,
    parameter integer SUBCARRIER = 0
) (
    clk,
    lane_load_valid,
    lane_load_index,
    lane_load_data,
    lane_clear,
    lane_gate,
    lane_modulation,
    lane_base_s3,
    lane_window_s4,
    lane_tmboc_s4,
    lane_in_phase_s5,
    lane_quadrature_s5,
    lane_accumulate_s5,
    lane_valid_s6,
    lane_dump_s6,
    lane_acc_i,
    lane_acc_q,
    lane_sum_i,
    lane_sum_q
);

  `include "ml_sizes.vh"
  `include "ml_ctx.vh"
  `include "ml_engine.vh"
  `include "ml_profile.vh"

  input wire clk;
  input wire lane_load_valid;
  input wire [ML_CTX_INDEX_BITS-1:0] lane_load_index;
  input wire [ML_CTX_WORD_BITS-1:0] lane_load_data;
  input wire lane_clear;
  input wire [CFG_GATE_BITS-1:0] lane_gate;
  input wire [2*MODULATION_BITS-1:0] lane_modulation;  // data arm, then pilot arm
  input wire [BASE_BITS-1:0] lane_base_s3;
  input wire [ML_WINDOW_BITS-1:0] lane_window_s4;
  input wire [ML_WINDOW_CHIPS-1:0] lane_tmboc_s4;
  input wire [WIPE_BITS-1:0] lane_in_phase_s5;
  input wire [WIPE_BITS-1:0] lane_quadrature_s5;
  input wire lane_accumulate_s5;
  input wire lane_valid_s6;
  input wire lane_dump_s6;
  output wire [ML_ACC_BITS-1:0] lane_acc_i;
  output wire [ML_ACC_BITS-1:0] lane_acc_q;
  output wire [ML_ACC_BITS-1:0] lane_sum_i;
  output wire [ML_ACC_BITS-1:0] lane_sum_q;

  localparam integer POSITION_BITS = 12;  // 1/256 chip, covers f + d + o
  localparam integer CHIP_BITS = POSITION_BITS - 8;
  localparam integer ENTRY_BITS = 3;
  localparam integer REF_BITS = 3;
  localparam integer LEVEL_BITS = 6;
  localparam integer PRODUCT_BITS = 8;
  localparam integer FRACTION_BITS = 8;
  localparam [3:0] CORR_WORD = WORD_ACC0 + LANE[3:1];
  localparam signed [CHIP_BITS-1:0] POINT_BIAS = 2;  // entry of chip -2
  localparam signed [CHIP_BITS:0] EDGE_BIAS = 1;  // entry of the chip before edge -1
  localparam integer CORR_LSB = (LANE % 2) * 2 * ML_ACC_BITS;

  // CORRELATOR SETTINGS
  reg signed [ML_OFFSET_BITS-1:0] lane_offset;
  reg                             lane_arm;
  reg                             lane_gated;
  reg                             lane_boc11_only;

  always @(posedge clk) begin
    if (lane_load_valid && lane_load_index == WORD_CORR) begin
      lane_offset     <= lane_load_data[LANE*CORR_FIELD_BITS+CORR_OFFSET_LSB+:ML_OFFSET_BITS];
      lane_arm        <= lane_load_data[LANE*CORR_FIELD_BITS+CORR_ARM_BIT];
      lane_gated      <= lane_load_data[LANE*CORR_FIELD_BITS+CORR_KIND_BIT];
      lane_boc11_only <= lane_load_data[LANE*CORR_FIELD_BITS+CORR_BOC11_BIT];
    end
  end

  // STAGE 3: POSITION AND GATE
  wire signed [POSITION_BITS-1:0] position =
      {{(POSITION_BITS - BASE_BITS) {lane_base_s3[BASE_BITS-1]}}, lane_base_s3} +
      {{(POSITION_BITS - ML_OFFSET_BITS) {lane_offset[ML_OFFSET_BITS-1]}}, lane_offset};
  wire signed [CHIP_BITS-1:0] chip = position[POSITION_BITS-1:FRACTION_BITS];
  wire [FRACTION_BITS-1:0] fraction = position[FRACTION_BITS-1:0];
  wire signed [CHIP_BITS:0] edge_raw = {chip[CHIP_BITS-1], chip} +
      {{CHIP_BITS{1'b0}}, position[FRACTION_BITS-1]};

  reg signed [CHIP_BITS-1:0] point_chip;
  reg signed [CHIP_BITS:0] edge_chip;

  always @(*) begin
    if (chip < -2) begin
      point_chip = -2;
    end else if (chip > 2) begin
      point_chip = 2;
    end else begin
      point_chip = chip;
    end
    if (edge_raw < -1) begin
      edge_chip = -1;
    end else if (edge_raw > 2) begin
      edge_chip = 2;
    end else begin
      edge_chip = edge_raw;
    end
  end

  // t = p - 256 e splits into a whole part and the fraction of p.
  wire signed [CHIP_BITS:0] gate_whole = chip - edge_chip;
  wire [FRACTION_BITS:0] gate_sum = {1'b0, fraction} + {1'b0, lane_gate};
  wire in_gate = (gate_whole == 0 && fraction < lane_gate) ||
                 (gate_whole == -1 && gate_sum[FRACTION_BITS]);

  wire [CHIP_BITS-1:0] point_entry = point_chip + POINT_BIAS;
  wire [CHIP_BITS:0] edge_entry = edge_chip + EDGE_BIAS;

  reg [ENTRY_BITS-1:0] lane_point_entry_s4;
  reg [ENTRY_BITS-1:0] lane_edge_entry_s4;
  reg lane_in_gate_s4;

  always @(posedge clk) begin
    lane_point_entry_s4 <= point_entry[ENTRY_BITS-1:0];
    lane_edge_entry_s4  <= edge_entry[ENTRY_BITS-1:0];
    lane_in_gate_s4     <= in_gate;
  end

  wire unused_entries = &{1'b0, point_entry[CHIP_BITS-1:ENTRY_BITS],
                          edge_entry[CHIP_BITS:ENTRY_BITS]};

  // STAGE 4: REFERENCE AND SUBCARRIER
  function signed [REF_BITS-1:0] reference;
    input [ML_WINDOW_BITS-1:0] window;
    input [ENTRY_BITS-1:0] entry;
    input arm;
    reg [1:0] code;
    begin
      code = window[entry*ML_WINDOW_ENTRY_BITS+arm*2+:2];
      case (code)
        REF_PLUS:  reference = 3'sd1;
        REF_MINUS: reference = -3'sd1;
        default:   reference = 3'sd0;
      endcase
    end
  endfunction

  wire signed [REF_BITS-1:0] point_ref = reference(lane_window_s4, lane_point_entry_s4, lane_arm);
  wire signed [REF_BITS-1:0] after_ref = reference(
      lane_window_s4, lane_edge_entry_s4 + 1'b1, lane_arm
  );
  wire signed [REF_BITS-1:0] before_ref = reference(lane_window_s4, lane_edge_entry_s4, lane_arm);
  wire signed [REF_BITS-1:0] edge_ref = lane_in_gate_s4 ? after_ref - before_ref : 3'sd0;
  wire signed [REF_BITS-1:0] replica = lane_gated ? edge_ref : point_ref;
  wire subcarrier_minus;

  reg signed [REF_BITS-1:0] lane_replica_s5;
  reg lane_minus_s5;

  always @(posedge clk) begin
    lane_replica_s5 <= replica;
    lane_minus_s5   <= subcarrier_minus;
  end

  // The BOC(6,1) sign is the parity of floor(3q / 64), the twelfth of the
  // chip that q falls in. The 3q sum has this stage to itself, and the sign
  // is applied to the reference in the next one.
  generate
    if (SUBCARRIER != 0) begin : g_subcarrier
      localparam integer TRIPLE_BITS = FRACTION_BITS + 2;
      localparam integer TWELFTH_BIT = 6;
      reg [FRACTION_BITS-1:0] lane_fraction_s4;

      always @(posedge clk) begin
        lane_fraction_s4 <= fraction;
      end

      wire [MODULATION_BITS-1:0] modulation =
          lane_modulation[lane_arm*MODULATION_BITS+:MODULATION_BITS];
      wire [TRIPLE_BITS-1:0] triple = {2'b00, lane_fraction_s4} + {1'b0, lane_fraction_s4, 1'b0};
      wire boc11_minus = lane_fraction_s4[FRACTION_BITS-1];
      wire boc61_minus = triple[TWELFTH_BIT];
      wire tmboc_slot = lane_tmboc_s4[lane_point_entry_s4] && !lane_boc11_only;

      assign subcarrier_minus = !lane_gated && (
          (modulation == MOD_BOC11 && boc11_minus) ||
          (modulation == MOD_TMBOC && (tmboc_slot ? boc61_minus : boc11_minus)));

      wire unused_triple = &{1'b0, triple[TRIPLE_BITS-1:TWELFTH_BIT+1], triple[TWELFTH_BIT-1:0]};
    end else begin : g_no_subcarrier
      assign subcarrier_minus = 1'b0;

      wire unused_subcarrier = &{1'b0, lane_modulation, lane_tmboc_s4, lane_boc11_only};
    end
  endgenerate

  // STAGE 5: PRODUCTS
  function signed [PRODUCT_BITS-1:0] scale;
    input signed [LEVEL_BITS-1:0] level;
    input signed [REF_BITS-1:0] factor;
    reg signed [PRODUCT_BITS-1:0] wide;
    begin
      wide = {{(PRODUCT_BITS - LEVEL_BITS) {level[LEVEL_BITS-1]}}, level};
      case (factor)
        3'sd1:   scale = wide;
        3'sd2:   scale = wide <<< 1;
        -3'sd1:  scale = -wide;
        -3'sd2:  scale = -(wide <<< 1);
        default: scale = {PRODUCT_BITS{1'b0}};
      endcase
    end
  endfunction

  wire signed [REF_BITS-1:0] factor = lane_minus_s5 ? -lane_replica_s5 : lane_replica_s5;

  reg signed [PRODUCT_BITS-1:0] lane_product_i_s6;
  reg signed [PRODUCT_BITS-1:0] lane_product_q_s6;

  // Marked and idle samples carry a zero product.
  always @(posedge clk) begin
    if (lane_accumulate_s5) begin
      lane_product_i_s6 <= scale(lane_in_phase_s5, factor);
      lane_product_q_s6 <= scale(lane_quadrature_s5, factor);
    end else begin
      lane_product_i_s6 <= {PRODUCT_BITS{1'b0}};
      lane_product_q_s6 <= {PRODUCT_BITS{1'b0}};
    end
  end

  // STAGE 6: ACCUMULATE
  reg [ML_ACC_BITS-1:0] lane_acc_i_q;
  reg [ML_ACC_BITS-1:0] lane_acc_q_q;

  wire [ML_ACC_BITS-1:0] sum_i = lane_acc_i_q +
      {{(ML_ACC_BITS - PRODUCT_BITS) {lane_product_i_s6[PRODUCT_BITS-1]}}, lane_product_i_s6};
  wire [ML_ACC_BITS-1:0] sum_q = lane_acc_q_q +
      {{(ML_ACC_BITS - PRODUCT_BITS) {lane_product_q_s6[PRODUCT_BITS-1]}}, lane_product_q_s6};

  always @(posedge clk) begin
    if (lane_load_valid && lane_load_index == CORR_WORD) begin
      if (lane_clear) begin
        lane_acc_i_q <= {ML_ACC_BITS{1'b0}};
        lane_acc_q_q <= {ML_ACC_BITS{1'b0}};
      end else begin
        lane_acc_i_q <= lane_load_data[CORR_LSB+:ML_ACC_BITS];
        lane_acc_q_q <= lane_load_data[CORR_LSB+ML_ACC_BITS+:ML_ACC_BITS];
      end
    end else if (lane_valid_s6) begin
      if (lane_dump_s6) begin
        lane_acc_i_q <= {ML_ACC_BITS{1'b0}};
        lane_acc_q_q <= {ML_ACC_BITS{1'b0}};
      end else begin
        lane_acc_i_q <= sum_i;
        lane_acc_q_q <= sum_q;
      end
    end
  end

  assign lane_acc_i = lane_acc_i_q;
  assign lane_acc_q = lane_acc_q_q;
  assign lane_sum_i = sum_i;
  assign lane_sum_q = sum_q;

endmodule
