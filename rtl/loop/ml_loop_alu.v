// Integer unit of the loop processor execute stage.
module ml_loop_alu (
    loop_alu_function,
    loop_alu_a,
    loop_alu_b,
    loop_alu_field,
    loop_alu_result
);

  `include "ml_loop.vh"

  input wire [ALU_FUNCTION_BITS-1:0] loop_alu_function;
  input wire [LOOP_WORD_BITS-1:0] loop_alu_a;
  input wire [LOOP_WORD_BITS-1:0] loop_alu_b;
  input wire [INS_IMM11_BITS-1:0] loop_alu_field;
  output reg [LOOP_WORD_BITS-1:0] loop_alu_result;

  localparam integer WORD_BITS = LOOP_WORD_BITS;
  localparam [WORD_BITS-1:0] MOST_POSITIVE = {1'b0, {(WORD_BITS - 1) {1'b1}}};

  wire [WORD_BITS:0] loop_alu_sum = {loop_alu_a[WORD_BITS-1], loop_alu_a} +
      {loop_alu_b[WORD_BITS-1], loop_alu_b};
  wire [WORD_BITS:0] loop_alu_difference = {loop_alu_a[WORD_BITS-1], loop_alu_a} -
      {loop_alu_b[WORD_BITS-1], loop_alu_b};
  wire loop_alu_less = loop_alu_difference[WORD_BITS];
  wire loop_alu_less_unsigned = loop_alu_a < loop_alu_b;
  wire [LOOP_SHIFT_BITS-1:0] loop_alu_shift = loop_alu_b[4:0];
  wire [WORD_BITS-1:0] loop_alu_negated = {WORD_BITS{1'b0}} - loop_alu_a;

  // FIELD EXTRACT
  // The field starts at bit p of {b, a} and is n bits long, n = 0 standing
  // for 32, so the sign bit sits at n - 1 modulo 32.
  wire [INS_EXT_FIELD_BITS-1:0] loop_ext_position = loop_alu_field[INS_EXT_POS_LSB+:5];
  wire [INS_EXT_FIELD_BITS-1:0] loop_ext_length = loop_alu_field[INS_EXT_LEN_LSB+:5];
  wire loop_ext_signed = loop_alu_field[INS_EXT_SIGNED_BIT];
  wire [2*WORD_BITS-1:0] loop_ext_shifted = {loop_alu_b, loop_alu_a} >> loop_ext_position;
  wire [WORD_BITS-1:0] loop_ext_mask = loop_ext_length == 5'd0 ? {WORD_BITS{1'b1}} :
      ~({WORD_BITS{1'b1}} << loop_ext_length);
  wire [INS_EXT_FIELD_BITS-1:0] loop_ext_sign_index = loop_ext_length - 1'b1;
  wire loop_ext_sign = loop_ext_signed && loop_ext_shifted[{1'b0, loop_ext_sign_index}];
  wire [WORD_BITS-1:0] loop_ext_value = (loop_ext_shifted[WORD_BITS-1:0] & loop_ext_mask) |
      ({WORD_BITS{loop_ext_sign}} & ~loop_ext_mask);

  wire unused_alu_bits = ^{loop_alu_sum[WORD_BITS], loop_ext_shifted[2*WORD_BITS-1:WORD_BITS]};

  // FUNCTIONS
  always @(*) begin
    case (loop_alu_function)
      ALU_ADD: loop_alu_result = loop_alu_sum[WORD_BITS-1:0];
      ALU_SUB: loop_alu_result = loop_alu_difference[WORD_BITS-1:0];
      ALU_AND: loop_alu_result = loop_alu_a & loop_alu_b;
      ALU_OR: loop_alu_result = loop_alu_a | loop_alu_b;
      ALU_XOR: loop_alu_result = loop_alu_a ^ loop_alu_b;
      ALU_SLL: loop_alu_result = loop_alu_a << loop_alu_shift;
      ALU_SRL: loop_alu_result = loop_alu_a >> loop_alu_shift;
      ALU_SRA: loop_alu_result = $signed(loop_alu_a) >>> loop_alu_shift;
      ALU_SLT: loop_alu_result = {{(WORD_BITS - 1) {1'b0}}, loop_alu_less};
      ALU_SLTU: loop_alu_result = {{(WORD_BITS - 1) {1'b0}}, loop_alu_less_unsigned};
      ALU_MIN: loop_alu_result = loop_alu_less ? loop_alu_a : loop_alu_b;
      ALU_MAX: loop_alu_result = loop_alu_less ? loop_alu_b : loop_alu_a;
      ALU_ABS:
      loop_alu_result = !loop_alu_a[WORD_BITS-1] ? loop_alu_a :
          loop_alu_negated[WORD_BITS-1] ? MOST_POSITIVE : loop_alu_negated;
      ALU_EXT: loop_alu_result = loop_ext_value;
      default: loop_alu_result = loop_alu_b;
    endcase
  end

endmodule
