// Instruction decode of the loop processor and its S3 control register.
module ml_loop_decode (
    clk,
    rst_n,
    loop_hold,
    loop_stop,
    loop_redirect,
    loop_ir_s2,
    loop_pc_s2,
    loop_bad_address_s2,
    loop_function_s3,
    loop_use_imm_s3,
    loop_imm_s3,
    loop_uses_rs_s3,
    loop_uses_rt_s3,
    loop_dram_s3,
    loop_store_s3,
    loop_channel_s3,
    loop_dump_s3,
    loop_load_s3,
    loop_mfs_s3,
    loop_mts_s3,
    loop_mfp_s3,
    loop_mul_s3,
    loop_mul_kind_s3,
    loop_cordic_s3,
    loop_cordic_kind_s3,
    loop_unit_s3,
    loop_command_s3,
    loop_nco_s3,
    loop_job_s3,
    loop_soft_s3,
    loop_rec_s3,
    loop_branch_eq_s3,
    loop_branch_ne_s3,
    loop_branch_lt_s3,
    loop_branch_ge_s3,
    loop_jump_s3,
    loop_jump_register_s3,
    loop_branch_accepted_s3,
    loop_branch_refused_s3,
    loop_end_s3,
    loop_illegal_s3,
    loop_dest_s3,
    loop_bad_address_s3
);

  `include "ml_loop.vh"

  input wire clk;
  input wire rst_n;
  input wire loop_hold;
  input wire loop_stop;
  input wire loop_redirect;
  input wire [LOOP_WORD_BITS-1:0] loop_ir_s2;
  input wire [LOOP_PC_BITS-1:0] loop_pc_s2;
  input wire loop_bad_address_s2;
  output reg [ALU_FUNCTION_BITS-1:0] loop_function_s3;
  output reg loop_use_imm_s3;
  output reg [LOOP_WORD_BITS-1:0] loop_imm_s3;
  output reg loop_uses_rs_s3;
  output reg loop_uses_rt_s3;
  output reg loop_dram_s3;
  output reg loop_store_s3;
  output reg loop_channel_s3;
  output reg loop_dump_s3;
  output reg loop_load_s3;
  output reg loop_mfs_s3;
  output reg loop_mts_s3;
  output reg loop_mfp_s3;
  output reg loop_mul_s3;
  output reg [MUL_KIND_BITS-1:0] loop_mul_kind_s3;
  output reg loop_cordic_s3;
  output reg [CORDIC_KIND_BITS-1:0] loop_cordic_kind_s3;
  output reg loop_unit_s3;
  output reg loop_command_s3;
  output reg loop_nco_s3;
  output reg loop_job_s3;
  output reg loop_soft_s3;
  output reg loop_rec_s3;
  output reg loop_branch_eq_s3;
  output reg loop_branch_ne_s3;
  output reg loop_branch_lt_s3;
  output reg loop_branch_ge_s3;
  output reg loop_jump_s3;
  output reg loop_jump_register_s3;
  output reg loop_branch_accepted_s3;
  output reg loop_branch_refused_s3;
  output reg loop_end_s3;
  output reg loop_illegal_s3;
  output reg [LOOP_REG_BITS-1:0] loop_dest_s3;
  output reg loop_bad_address_s3;

  localparam integer W = LOOP_WORD_BITS;
  localparam integer PC_BITS = LOOP_PC_BITS;

  // BRANCH KINDS
  localparam integer BRANCH_KIND_BITS = 4;
  localparam [BRANCH_KIND_BITS-1:0] BR_NONE = 4'd0;
  localparam [BRANCH_KIND_BITS-1:0] BR_EQ = 4'd1;
  localparam [BRANCH_KIND_BITS-1:0] BR_NE = 4'd2;
  localparam [BRANCH_KIND_BITS-1:0] BR_LT = 4'd3;
  localparam [BRANCH_KIND_BITS-1:0] BR_GE = 4'd4;
  localparam [BRANCH_KIND_BITS-1:0] BR_ALWAYS = 4'd5;
  localparam [BRANCH_KIND_BITS-1:0] BR_REGISTER = 4'd6;
  localparam [BRANCH_KIND_BITS-1:0] BR_ACCEPTED = 4'd7;
  localparam [BRANCH_KIND_BITS-1:0] BR_REFUSED = 4'd8;

  // UNIT KINDS
  localparam integer UNIT_KIND_BITS = 3;
  localparam [UNIT_KIND_BITS-1:0] UNIT_NONE = 3'd0;
  localparam [UNIT_KIND_BITS-1:0] UNIT_CMD = 3'd1;
  localparam [UNIT_KIND_BITS-1:0] UNIT_NCO = 3'd2;
  localparam [UNIT_KIND_BITS-1:0] UNIT_JOB = 3'd3;
  localparam [UNIT_KIND_BITS-1:0] UNIT_SOFT = 3'd4;
  localparam [UNIT_KIND_BITS-1:0] UNIT_REC = 3'd5;

  // MEMORY KINDS
  localparam integer MEMORY_KIND_BITS = 3;
  localparam [MEMORY_KIND_BITS-1:0] MEM_NONE = 3'd0;
  localparam [MEMORY_KIND_BITS-1:0] MEM_LOAD = 3'd1;
  localparam [MEMORY_KIND_BITS-1:0] MEM_STORE = 3'd2;
  localparam [MEMORY_KIND_BITS-1:0] MEM_LOAD_CHANNEL = 3'd3;
  localparam [MEMORY_KIND_BITS-1:0] MEM_STORE_CHANNEL = 3'd4;
  localparam [MEMORY_KIND_BITS-1:0] MEM_DUMP = 3'd5;

  // DECODED CONTROLS
  reg [ALU_FUNCTION_BITS-1:0] loop_function_d;
  reg loop_use_imm_d;
  reg [W-1:0] loop_imm_d;
  reg loop_writes_d;
  reg loop_uses_rs_d;
  reg loop_uses_rt_d;
  reg loop_mfs_d;
  reg loop_mts_d;
  reg loop_mfp_d;
  reg loop_mul_d;
  reg [MUL_KIND_BITS-1:0] loop_mul_kind_d;
  reg loop_cordic_d;
  reg [CORDIC_KIND_BITS-1:0] loop_cordic_kind_d;
  reg loop_end_d;
  reg loop_illegal_d;
  wire loop_dram_d;
  wire loop_store_d;
  wire loop_channel_d;
  wire loop_dump_d;
  wire loop_load_d;
  wire loop_unit_d;
  wire loop_command_d;
  wire loop_nco_d;
  wire loop_job_d;
  wire loop_soft_d;
  wire loop_rec_d;
  wire loop_branch_eq_d;
  wire loop_branch_ne_d;
  wire loop_branch_lt_d;
  wire loop_branch_ge_d;
  wire loop_jump_d;
  wire loop_jump_register_d;
  wire loop_branch_accepted_d;
  wire loop_branch_refused_d;

  // FIELDS
  wire [INS_OP_BITS-1:0] loop_op_s2 = loop_ir_s2[INS_OP_LSB+:6];
  wire [LOOP_REG_BITS-1:0] loop_rd_s2 = loop_ir_s2[INS_RD_LSB+:LOOP_REG_BITS];
  wire [INS_IMM16_BITS-1:0] loop_imm16_s2 = loop_ir_s2[INS_IMM16_BITS-1:0];
  wire [W-1:0] loop_imm_signed_s2 = {
    {(W - INS_IMM16_BITS) {loop_imm16_s2[INS_IMM16_BITS-1]}}, loop_imm16_s2
  };
  wire [W-1:0] loop_imm_unsigned_s2 = {{(W - INS_IMM16_BITS) {1'b0}}, loop_imm16_s2};
  wire [W-1:0] loop_imm_shift_s2 = {{(W - 5) {1'b0}}, loop_imm16_s2[4:0]};
  wire [W-1:0] loop_link_s2 = {{(W - PC_BITS) {1'b0}}, loop_pc_s2 + 1'b1};

  reg [MEMORY_KIND_BITS-1:0] memory_kind;
  reg [UNIT_KIND_BITS-1:0] unit_kind;
  reg [BRANCH_KIND_BITS-1:0] branch_kind;

  always @(*) begin
    loop_function_d = ALU_PASS;
    loop_use_imm_d = 1'b0;
    loop_imm_d = {W{1'b0}};
    loop_writes_d = 1'b0;
    loop_uses_rs_d = 1'b0;
    loop_uses_rt_d = 1'b0;
    memory_kind = MEM_NONE;
    loop_mfs_d = 1'b0;
    loop_mts_d = 1'b0;
    loop_mfp_d = 1'b0;
    loop_mul_d = 1'b0;
    loop_mul_kind_d = MUL_SET;
    loop_cordic_d = 1'b0;
    loop_cordic_kind_d = CORDIC_VECTOR;
    unit_kind = UNIT_NONE;
    branch_kind = BR_NONE;
    loop_end_d = 1'b0;
    loop_illegal_d = 1'b0;
    case (loop_op_s2)
      OP_NOP:  ;
      OP_ADD, OP_SUB, OP_AND, OP_OR, OP_XOR, OP_SLL, OP_SRL, OP_SRA, OP_SLT, OP_SLTU, OP_MIN,
      OP_MAX: begin
        loop_writes_d   = 1'b1;
        loop_uses_rs_d  = 1'b1;
        loop_uses_rt_d  = 1'b1;
        // The functions are numbered like these opcodes, one lower.
        loop_function_d = loop_op_s2[3:0] - OP_ADD[3:0] + ALU_ADD;
      end
      OP_ABS: begin
        loop_writes_d   = 1'b1;
        loop_uses_rs_d  = 1'b1;
        loop_function_d = ALU_ABS;
      end
      OP_ADDI, OP_SLTI: begin
        loop_writes_d = 1'b1;
        loop_uses_rs_d = 1'b1;
        loop_use_imm_d = 1'b1;
        loop_imm_d = loop_imm_signed_s2;
        loop_function_d = loop_op_s2 == OP_ADDI ? ALU_ADD : ALU_SLT;
      end
      OP_ANDI, OP_ORI, OP_XORI: begin
        loop_writes_d = 1'b1;
        loop_uses_rs_d = 1'b1;
        loop_use_imm_d = 1'b1;
        loop_imm_d = loop_imm_unsigned_s2;
        loop_function_d = loop_op_s2 == OP_ANDI ? ALU_AND : loop_op_s2 == OP_ORI ? ALU_OR : ALU_XOR;
      end
      OP_LUI: begin
        loop_writes_d = 1'b1;
        loop_use_imm_d = 1'b1;
        loop_imm_d = {loop_imm16_s2, {(W - INS_IMM16_BITS) {1'b0}}};
      end
      OP_SLLI, OP_SRLI, OP_SRAI: begin
        loop_writes_d = 1'b1;
        loop_uses_rs_d = 1'b1;
        loop_use_imm_d = 1'b1;
        loop_imm_d = loop_imm_shift_s2;
        loop_function_d = loop_op_s2 == OP_SLLI ? ALU_SLL : loop_op_s2 == OP_SRLI ? ALU_SRL : ALU_SRA;
      end
      OP_EXT: begin
        loop_writes_d   = 1'b1;
        loop_uses_rs_d  = 1'b1;
        loop_uses_rt_d  = 1'b1;
        loop_function_d = ALU_EXT;
      end
      OP_LD: begin
        loop_writes_d = 1'b1;
        loop_uses_rs_d = 1'b1;
        memory_kind = MEM_LOAD;
      end
      OP_ST: begin
        loop_uses_rs_d = 1'b1;
        loop_uses_rt_d = 1'b1;
        memory_kind = MEM_STORE;
      end
      OP_LDC: begin
        loop_writes_d = 1'b1;
        memory_kind   = MEM_LOAD_CHANNEL;
      end
      OP_STC: begin
        loop_uses_rt_d = 1'b1;
        memory_kind = MEM_STORE_CHANNEL;
      end
      OP_DRD: begin
        loop_writes_d = 1'b1;
        memory_kind   = MEM_DUMP;
      end
      OP_MFS: begin
        loop_writes_d = 1'b1;
        loop_mfs_d = 1'b1;
      end
      OP_MTS: begin
        loop_uses_rs_d = 1'b1;
        loop_mts_d = 1'b1;
      end
      OP_MUL, OP_MAC, OP_MSU: begin
        loop_uses_rs_d = 1'b1;
        loop_uses_rt_d = 1'b1;
        loop_mul_d = 1'b1;
        loop_mul_kind_d = loop_op_s2 == OP_MUL ? MUL_SET :
            loop_op_s2 == OP_MAC ? MUL_ADD : MUL_SUBTRACT;
      end
      OP_MFP: begin
        loop_writes_d = 1'b1;
        loop_mfp_d = 1'b1;
      end
      OP_VEC, OP_ROT, OP_DIV: begin
        loop_uses_rs_d = 1'b1;
        loop_uses_rt_d = 1'b1;
        loop_cordic_d = 1'b1;
        loop_cordic_kind_d = loop_op_s2 == OP_VEC ? CORDIC_VECTOR :
            loop_op_s2 == OP_ROT ? CORDIC_ROTATE : CORDIC_DIVIDE;
      end
      OP_CMD, OP_NCO, OP_REC: begin
        loop_uses_rs_d = 1'b1;
        loop_uses_rt_d = 1'b1;
        unit_kind = loop_op_s2 == OP_CMD ? UNIT_CMD : loop_op_s2 == OP_NCO ? UNIT_NCO : UNIT_REC;
      end
      OP_JOB:  unit_kind = UNIT_JOB;
      OP_SOFT: begin
        loop_uses_rs_d = 1'b1;
        unit_kind = UNIT_SOFT;
      end
      OP_JAL: begin
        loop_writes_d = 1'b1;
        loop_use_imm_d = 1'b1;
        loop_imm_d = loop_link_s2;
        branch_kind = BR_ALWAYS;
      end
      OP_JR: begin
        loop_uses_rs_d = 1'b1;
        branch_kind = BR_REGISTER;
      end
      OP_END:  loop_end_d = 1'b1;
      OP_BEQ, OP_BNE, OP_BLT, OP_BGE: begin
        loop_uses_rs_d = 1'b1;
        loop_uses_rt_d = 1'b1;
        branch_kind = loop_op_s2 == OP_BEQ ? BR_EQ : loop_op_s2 == OP_BNE ? BR_NE :
            loop_op_s2 == OP_BLT ? BR_LT : BR_GE;
      end
      OP_JMP:  branch_kind = BR_ALWAYS;
      OP_BA:   branch_kind = BR_ACCEPTED;
      OP_BNA:  branch_kind = BR_REFUSED;
      default: loop_illegal_d = 1'b1;
    endcase

    // A word fetched beyond the program is never executed for what it holds.
    if (loop_bad_address_s2) begin
      loop_writes_d = 1'b0;
      loop_uses_rs_d = 1'b0;
      loop_uses_rt_d = 1'b0;
      memory_kind = MEM_NONE;
      loop_mfs_d = 1'b0;
      loop_mts_d = 1'b0;
      loop_mfp_d = 1'b0;
      loop_mul_d = 1'b0;
      loop_cordic_d = 1'b0;
      unit_kind = UNIT_NONE;
      branch_kind = BR_NONE;
      loop_end_d = 1'b0;
      loop_illegal_d = 1'b0;
    end
  end

  // KINDS TO CONTROLS
  assign loop_dram_d = memory_kind == MEM_LOAD || memory_kind == MEM_STORE ||
      memory_kind == MEM_LOAD_CHANNEL || memory_kind == MEM_STORE_CHANNEL;
  assign loop_store_d = memory_kind == MEM_STORE || memory_kind == MEM_STORE_CHANNEL;
  assign loop_channel_d = memory_kind == MEM_LOAD_CHANNEL || memory_kind == MEM_STORE_CHANNEL;
  assign loop_dump_d = memory_kind == MEM_DUMP;
  assign loop_load_d = memory_kind == MEM_LOAD || memory_kind == MEM_LOAD_CHANNEL ||
      memory_kind == MEM_DUMP;

  assign loop_unit_d = unit_kind != UNIT_NONE;
  assign loop_command_d = unit_kind == UNIT_CMD || unit_kind == UNIT_NCO;
  assign loop_nco_d = unit_kind == UNIT_NCO;
  assign loop_job_d = unit_kind == UNIT_JOB;
  assign loop_soft_d = unit_kind == UNIT_SOFT;
  assign loop_rec_d = unit_kind == UNIT_REC;

  assign loop_branch_eq_d = branch_kind == BR_EQ;
  assign loop_branch_ne_d = branch_kind == BR_NE;
  assign loop_branch_lt_d = branch_kind == BR_LT;
  assign loop_branch_ge_d = branch_kind == BR_GE;
  assign loop_jump_d = branch_kind == BR_ALWAYS || branch_kind == BR_REGISTER;
  assign loop_jump_register_d = branch_kind == BR_REGISTER;
  assign loop_branch_accepted_d = branch_kind == BR_ACCEPTED;
  assign loop_branch_refused_d = branch_kind == BR_REFUSED;

  // S3 CONTROLS
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loop_function_s3 <= ALU_PASS;
      loop_use_imm_s3 <= 1'b0;
      loop_imm_s3 <= {W{1'b0}};
      loop_uses_rs_s3 <= 1'b0;
      loop_uses_rt_s3 <= 1'b0;
      loop_dram_s3 <= 1'b0;
      loop_store_s3 <= 1'b0;
      loop_channel_s3 <= 1'b0;
      loop_dump_s3 <= 1'b0;
      loop_load_s3 <= 1'b0;
      loop_mfs_s3 <= 1'b0;
      loop_mts_s3 <= 1'b0;
      loop_mfp_s3 <= 1'b0;
      loop_mul_s3 <= 1'b0;
      loop_mul_kind_s3 <= MUL_SET;
      loop_cordic_s3 <= 1'b0;
      loop_cordic_kind_s3 <= CORDIC_VECTOR;
      loop_unit_s3 <= 1'b0;
      loop_command_s3 <= 1'b0;
      loop_nco_s3 <= 1'b0;
      loop_job_s3 <= 1'b0;
      loop_soft_s3 <= 1'b0;
      loop_rec_s3 <= 1'b0;
      loop_branch_eq_s3 <= 1'b0;
      loop_branch_ne_s3 <= 1'b0;
      loop_branch_lt_s3 <= 1'b0;
      loop_branch_ge_s3 <= 1'b0;
      loop_jump_s3 <= 1'b0;
      loop_jump_register_s3 <= 1'b0;
      loop_branch_accepted_s3 <= 1'b0;
      loop_branch_refused_s3 <= 1'b0;
      loop_end_s3 <= 1'b0;
      loop_illegal_s3 <= 1'b0;
      loop_dest_s3 <= {LOOP_REG_BITS{1'b0}};
      loop_bad_address_s3 <= 1'b0;
    end else if (!loop_stop && !loop_redirect && !loop_hold) begin
      loop_function_s3 <= loop_function_d;
      loop_use_imm_s3 <= loop_use_imm_d;
      loop_imm_s3 <= loop_imm_d;
      loop_uses_rs_s3 <= loop_uses_rs_d;
      loop_uses_rt_s3 <= loop_uses_rt_d;
      loop_dram_s3 <= loop_dram_d;
      loop_store_s3 <= loop_store_d;
      loop_channel_s3 <= loop_channel_d;
      loop_dump_s3 <= loop_dump_d;
      loop_load_s3 <= loop_load_d;
      loop_mfs_s3 <= loop_mfs_d;
      loop_mts_s3 <= loop_mts_d;
      loop_mfp_s3 <= loop_mfp_d;
      loop_mul_s3 <= loop_mul_d;
      loop_mul_kind_s3 <= loop_mul_kind_d;
      loop_cordic_s3 <= loop_cordic_d;
      loop_cordic_kind_s3 <= loop_cordic_kind_d;
      loop_unit_s3 <= loop_unit_d;
      loop_command_s3 <= loop_command_d;
      loop_nco_s3 <= loop_nco_d;
      loop_job_s3 <= loop_job_d;
      loop_soft_s3 <= loop_soft_d;
      loop_rec_s3 <= loop_rec_d;
      loop_branch_eq_s3 <= loop_branch_eq_d;
      loop_branch_ne_s3 <= loop_branch_ne_d;
      loop_branch_lt_s3 <= loop_branch_lt_d;
      loop_branch_ge_s3 <= loop_branch_ge_d;
      loop_jump_s3 <= loop_jump_d;
      loop_jump_register_s3 <= loop_jump_register_d;
      loop_branch_accepted_s3 <= loop_branch_accepted_d;
      loop_branch_refused_s3 <= loop_branch_refused_d;
      loop_end_s3 <= loop_end_d;
      loop_illegal_s3 <= loop_illegal_d;
      loop_dest_s3 <= loop_writes_d ? loop_rd_s2 : {LOOP_REG_BITS{1'b0}};
      loop_bad_address_s3 <= loop_bad_address_s2;
    end
  end

  wire unused_ir_bits = ^loop_ir_s2[INS_RS_LSB+LOOP_REG_BITS-1:INS_IMM16_BITS];

endmodule
