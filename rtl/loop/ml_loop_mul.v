// Pipelined 18x18 multiplier with the 48-bit product register of the loop processor.
module ml_loop_mul (
    clk,
    rst_n,
    loop_mul_issue,
    loop_mul_kind,
    loop_mul_a,
    loop_mul_b,
    loop_mul_busy,
    loop_mul_product
);

  `include "ml_loop.vh"

  input wire clk;
  input wire rst_n;
  input wire loop_mul_issue;
  input wire [MUL_KIND_BITS-1:0] loop_mul_kind;
  input wire [LOOP_MUL_BITS-1:0] loop_mul_a;
  input wire [LOOP_MUL_BITS-1:0] loop_mul_b;
  output wire loop_mul_busy;
  output wire [LOOP_PRODUCT_BITS-1:0] loop_mul_product;

  localparam integer OPERAND_BITS = LOOP_MUL_BITS;
  localparam integer HALF_BITS = OPERAND_BITS / 2;
  localparam integer PARTIAL_BITS = OPERAND_BITS + HALF_BITS;
  localparam integer FULL_BITS = 2 * OPERAND_BITS;
  localparam integer P_BITS = LOOP_PRODUCT_BITS;
  localparam integer P_HALF = P_BITS / 2;

  // OPERANDS
  reg                    loop_mul_valid_s1;
  reg [             1:0] loop_mul_kind_s1;
  reg [OPERAND_BITS-1:0] loop_mul_a_s1;
  reg [OPERAND_BITS-1:0] loop_mul_b_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loop_mul_valid_s1 <= 1'b0;
      loop_mul_kind_s1 <= MUL_SET;
      loop_mul_a_s1 <= {OPERAND_BITS{1'b0}};
      loop_mul_b_s1 <= {OPERAND_BITS{1'b0}};
    end else begin
      loop_mul_valid_s1 <= loop_mul_issue;
      if (loop_mul_issue) begin
        loop_mul_kind_s1 <= loop_mul_kind;
        loop_mul_a_s1 <= loop_mul_a;
        loop_mul_b_s1 <= loop_mul_b;
      end
    end
  end

  // PARTIAL PRODUCTS
  // The low half of b is taken unsigned and the high half signed.
  wire signed [PARTIAL_BITS-1:0] loop_mul_low = $signed(
      loop_mul_a_s1
  ) * $signed(
      {1'b0, loop_mul_b_s1[HALF_BITS-1:0]}
  );
  wire signed [PARTIAL_BITS-1:0] loop_mul_high = $signed(
      loop_mul_a_s1
  ) * $signed(
      loop_mul_b_s1[OPERAND_BITS-1:HALF_BITS]
  );

  reg loop_mul_valid_s2;
  reg [MUL_KIND_BITS-1:0] loop_mul_kind_s2;
  reg signed [PARTIAL_BITS-1:0] loop_mul_low_s2;
  reg signed [PARTIAL_BITS-1:0] loop_mul_high_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loop_mul_valid_s2 <= 1'b0;
      loop_mul_kind_s2  <= MUL_SET;
      loop_mul_low_s2   <= {PARTIAL_BITS{1'b0}};
      loop_mul_high_s2  <= {PARTIAL_BITS{1'b0}};
    end else begin
      loop_mul_valid_s2 <= loop_mul_valid_s1;
      if (loop_mul_valid_s1) begin
        loop_mul_kind_s2 <= loop_mul_kind_s1;
        loop_mul_low_s2  <= loop_mul_low;
        loop_mul_high_s2 <= loop_mul_high;
      end
    end
  end

  // PRODUCT
  wire signed [FULL_BITS-1:0] loop_mul_high_wide = {
    {(FULL_BITS - PARTIAL_BITS) {loop_mul_high_s2[PARTIAL_BITS-1]}}, loop_mul_high_s2
  };
  wire signed [FULL_BITS-1:0] loop_mul_low_wide = {
    {(FULL_BITS - PARTIAL_BITS) {loop_mul_low_s2[PARTIAL_BITS-1]}}, loop_mul_low_s2
  };
  wire signed [   FULL_BITS-1:0] loop_mul_full = (loop_mul_high_wide <<< HALF_BITS) +
      loop_mul_low_wide;

  reg loop_mul_valid_s3;
  reg [MUL_KIND_BITS-1:0] loop_mul_kind_s3;
  reg signed [FULL_BITS-1:0] loop_mul_full_s3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loop_mul_valid_s3 <= 1'b0;
      loop_mul_kind_s3  <= MUL_SET;
      loop_mul_full_s3  <= {FULL_BITS{1'b0}};
    end else begin
      loop_mul_valid_s3 <= loop_mul_valid_s2;
      if (loop_mul_valid_s2) begin
        loop_mul_kind_s3 <= loop_mul_kind_s2;
        loop_mul_full_s3 <= loop_mul_full;
      end
    end
  end

  // ACCUMULATE
  // The 48-bit add is split into two 24-bit halves in consecutive stages.
  // Each half reads its own half of P as left by the previous product, so a
  // chain of multiply-adds runs one a cycle.
  reg [P_HALF-1:0] loop_mul_p_low;
  reg [P_HALF-1:0] loop_mul_p_high;
  reg loop_mul_valid_s4;
  reg [MUL_KIND_BITS-1:0] loop_mul_kind_s4;
  reg loop_mul_carry_s4;
  reg [P_HALF-1:0] loop_mul_addend_high_s4;

  wire loop_mul_subtract = loop_mul_kind_s3 == MUL_SUBTRACT;
  wire [P_BITS-1:0] loop_mul_extended = {
    {(P_BITS - FULL_BITS) {loop_mul_full_s3[FULL_BITS-1]}}, loop_mul_full_s3
  };
  wire [P_BITS-1:0] loop_mul_addend = loop_mul_subtract ? ~loop_mul_extended : loop_mul_extended;
  wire [P_HALF-1:0] loop_mul_base_low = loop_mul_kind_s3 == MUL_SET ? {P_HALF{1'b0}} :
      loop_mul_p_low;
  wire [  P_HALF:0] loop_mul_sum_low = {1'b0, loop_mul_base_low} +
      {1'b0, loop_mul_addend[P_HALF-1:0]} + {{P_HALF{1'b0}}, loop_mul_subtract};
  wire [P_HALF-1:0] loop_mul_base_high = loop_mul_kind_s4 == MUL_SET ? {P_HALF{1'b0}} :
      loop_mul_p_high;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loop_mul_p_low <= {P_HALF{1'b0}};
      loop_mul_p_high <= {P_HALF{1'b0}};
      loop_mul_valid_s4 <= 1'b0;
      loop_mul_kind_s4 <= MUL_SET;
      loop_mul_carry_s4 <= 1'b0;
      loop_mul_addend_high_s4 <= {P_HALF{1'b0}};
    end else begin
      loop_mul_valid_s4 <= loop_mul_valid_s3;
      if (loop_mul_valid_s3) begin
        loop_mul_p_low <= loop_mul_sum_low[P_HALF-1:0];
        loop_mul_kind_s4 <= loop_mul_kind_s3;
        loop_mul_carry_s4 <= loop_mul_sum_low[P_HALF];
        loop_mul_addend_high_s4 <= loop_mul_addend[P_BITS-1:P_HALF];
      end
      if (loop_mul_valid_s4) begin
        loop_mul_p_high <= loop_mul_base_high + loop_mul_addend_high_s4 +
            {{(P_HALF - 1) {1'b0}}, loop_mul_carry_s4};
      end
    end
  end

  assign loop_mul_busy = loop_mul_valid_s1 || loop_mul_valid_s2 || loop_mul_valid_s3 ||
      loop_mul_valid_s4;
  assign loop_mul_product = {loop_mul_p_high, loop_mul_p_low};

endmodule
