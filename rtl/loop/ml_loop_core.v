// Instruction pipeline of the loop processor: fetch, decode, execute and write-back.
module ml_loop_core (
    clk,
    rst_n,
    loop_start,
    loop_entry,
    loop_abort,
    loop_prog_size,
    loop_serve_band,
    loop_serve_channel,
    loop_serve_generation,
    loop_effblock,
    loop_epoch,
    loop_mode_word,
    loop_cycles,
    loop_end_event,
    loop_halt_event,
    loop_halt_cause,
    loop_halt_pc,
    loop_refusal_event,
    loop_host_cs_enable,
    loop_host_cs_write,
    loop_host_cs_address,
    loop_host_cs_write_data,
    loop_cs_read_data,
    loop_dram_request,
    loop_dram_write,
    loop_dram_address,
    loop_dram_write_data,
    loop_dram_grant,
    loop_dram_read_data,
    loop_mb_read,
    loop_mb_row,
    loop_mb_lane,
    loop_mb_grant,
    loop_mb_word,
    loop_mul_issue,
    loop_mul_kind,
    loop_mul_a,
    loop_mul_b,
    loop_mul_busy,
    loop_mul_product,
    loop_cordic_start,
    loop_cordic_kind,
    loop_cordic_x,
    loop_cordic_y,
    loop_cordic_z_write,
    loop_cordic_busy,
    loop_cordic_cx,
    loop_cordic_cy,
    loop_cordic_cz,
    loop_cmd_valid,
    loop_cmd_ready,
    loop_cmd_data,
    loop_job_valid,
    loop_job_ready,
    loop_job_data,
    soft_valid,
    soft_ready,
    soft_data,
    loop_record_valid,
    loop_record_beat,
    loop_record_data,
    loop_record_ready
);

  `include "ml_sizes.vh"
  `include "ml_cmd.vh"
  `include "ml_record.vh"
  `include "ml_loop.vh"

  input wire clk;
  input wire rst_n;
  input wire loop_start;
  input wire [MODE_ROUTINE_BITS-1:0] loop_entry;
  input wire loop_abort;
  input wire [LOOP_PC_BITS:0] loop_prog_size;
  input wire [ML_BAND_BITS-1:0] loop_serve_band;
  input wire [ML_CHANNEL_BITS-1:0] loop_serve_channel;
  input wire [ML_GENERATION_BITS-1:0] loop_serve_generation;
  input wire [ML_BLOCK_TAG_BITS-1:0] loop_effblock;
  input wire [ML_EPOCH_BITS-1:0] loop_epoch;
  input wire [LOOP_WORD_BITS-1:0] loop_mode_word;
  input wire [LOOP_CYCLE_BITS-1:0] loop_cycles;
  output wire loop_end_event;
  output wire loop_halt_event;
  output wire [LOOP_HALT_CAUSE_BITS-1:0] loop_halt_cause;
  output wire [LOOP_PC_BITS-1:0] loop_halt_pc;
  output wire loop_refusal_event;
  input wire loop_host_cs_enable;
  input wire loop_host_cs_write;
  input wire [LOOP_PC_BITS-1:0] loop_host_cs_address;
  input wire [LOOP_WORD_BITS-1:0] loop_host_cs_write_data;
  output wire [LOOP_WORD_BITS-1:0] loop_cs_read_data;
  output wire loop_dram_request;
  output wire loop_dram_write;
  output wire [LOOP_DATA_ADDR_BITS-1:0] loop_dram_address;
  output wire [LOOP_WORD_BITS-1:0] loop_dram_write_data;
  input wire loop_dram_grant;
  input wire [LOOP_WORD_BITS-1:0] loop_dram_read_data;
  output wire loop_mb_read;
  output wire [ML_CHANNEL_BITS+ML_RECORD_BEAT_BITS-1:0] loop_mb_row;
  output wire [LOOP_LANE_BITS-1:0] loop_mb_lane;
  input wire loop_mb_grant;
  input wire [LOOP_WORD_BITS-1:0] loop_mb_word;
  output wire loop_mul_issue;
  output wire [MUL_KIND_BITS-1:0] loop_mul_kind;
  output wire [LOOP_MUL_BITS-1:0] loop_mul_a;
  output wire [LOOP_MUL_BITS-1:0] loop_mul_b;
  input wire loop_mul_busy;
  input wire [LOOP_PRODUCT_BITS-1:0] loop_mul_product;
  output wire loop_cordic_start;
  output wire [CORDIC_KIND_BITS-1:0] loop_cordic_kind;
  output wire [LOOP_WORD_BITS-1:0] loop_cordic_x;
  output wire [LOOP_WORD_BITS-1:0] loop_cordic_y;
  output wire loop_cordic_z_write;
  input wire loop_cordic_busy;
  input wire [LOOP_WORD_BITS-1:0] loop_cordic_cx;
  input wire [LOOP_WORD_BITS-1:0] loop_cordic_cy;
  input wire [LOOP_WORD_BITS-1:0] loop_cordic_cz;
  output wire [ML_BANDS-1:0] loop_cmd_valid;
  input wire [ML_BANDS-1:0] loop_cmd_ready;
  output wire [ML_BANDS*CMD_BITS-1:0] loop_cmd_data;
  output wire loop_job_valid;
  input wire loop_job_ready;
  output wire [ML_ACQ_JOB_BITS-1:0] loop_job_data;
  output wire soft_valid;
  input wire soft_ready;
  output wire [SOFT_BITS-1:0] soft_data;
  output wire loop_record_valid;
  output wire [ML_RECORD_BEAT_BITS-1:0] loop_record_beat;
  output wire [ML_BEAT_BITS-1:0] loop_record_data;
  input wire loop_record_ready;

  localparam integer W = LOOP_WORD_BITS;
  localparam integer PC_BITS = LOOP_PC_BITS;
  localparam integer R_BITS = LOOP_REG_BITS;
  localparam integer JOB_WORDS = ML_ACQ_JOB_WORDS;
  localparam [R_BITS-1:0] R_ZERO = {R_BITS{1'b0}};

  // BRANCH KINDS
  localparam [3:0] BR_NONE = 4'd0;
  localparam [3:0] BR_EQ = 4'd1;
  localparam [3:0] BR_NE = 4'd2;
  localparam [3:0] BR_LT = 4'd3;
  localparam [3:0] BR_GE = 4'd4;
  localparam [3:0] BR_ALWAYS = 4'd5;
  localparam [3:0] BR_REGISTER = 4'd6;
  localparam [3:0] BR_ACCEPTED = 4'd7;
  localparam [3:0] BR_REFUSED = 4'd8;

  // UNIT KINDS
  localparam [2:0] UNIT_NONE = 3'd0;
  localparam [2:0] UNIT_CMD = 3'd1;
  localparam [2:0] UNIT_NCO = 3'd2;
  localparam [2:0] UNIT_JOB = 3'd3;
  localparam [2:0] UNIT_SOFT = 3'd4;
  localparam [2:0] UNIT_REC = 3'd5;

  // MEMORY KINDS
  localparam [2:0] MEM_NONE = 3'd0;
  localparam [2:0] MEM_LOAD = 3'd1;
  localparam [2:0] MEM_STORE = 3'd2;
  localparam [2:0] MEM_LOAD_CHANNEL = 3'd3;
  localparam [2:0] MEM_STORE_CHANNEL = 3'd4;
  localparam [2:0] MEM_DUMP = 3'd5;

  wire loop_hold;
  wire loop_exec;
  wire loop_stop;
  wire loop_redirect;
  wire [PC_BITS-1:0] loop_redirect_target;
  wire [LOOP_RAM_WIDTH-1:0] loop_cs_word;

  // FETCH
  // A held pipeline fetches the word in S1 again, because the control store
  // output is only valid in the cycle after a read.
  reg loop_fetch_active;
  reg [PC_BITS-1:0] loop_pc_s1;
  reg loop_valid_s1;

  wire loop_fetch_enable = loop_start || (loop_fetch_active && !loop_stop);
  wire [    PC_BITS-1:0] loop_fetch_pc = loop_start ?
      {{(PC_BITS - MODE_ROUTINE_BITS) {1'b0}}, loop_entry} :
      loop_redirect ? loop_redirect_target : loop_hold ? loop_pc_s1 : loop_pc_s1 + 1'b1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loop_fetch_active <= 1'b0;
      loop_pc_s1 <= {PC_BITS{1'b0}};
      loop_valid_s1 <= 1'b0;
    end else begin
      loop_fetch_active <= loop_fetch_enable;
      loop_valid_s1 <= loop_fetch_enable;
      if (loop_fetch_enable) begin
        loop_pc_s1 <= loop_fetch_pc;
      end
    end
  end

  ml_ram_sp #(
      .WIDTH(LOOP_RAM_WIDTH),
      .DEPTH(LOOP_CS_WORDS)
  ) u_control_store (
      .clk           (clk),
      .ram_enable    (loop_fetch_enable || loop_host_cs_enable),
      .ram_write     (loop_host_cs_enable && loop_host_cs_write),
      .ram_address   (loop_host_cs_enable ? loop_host_cs_address : loop_fetch_pc),
      .ram_write_data({{(LOOP_RAM_WIDTH - W) {1'b0}}, loop_host_cs_write_data}),
      .ram_read_data (loop_cs_word)
  );

  assign loop_cs_read_data = loop_cs_word[W-1:0];

  wire               unused_cs_bits = |loop_cs_word[LOOP_RAM_WIDTH-1:W];

  // S2 INSTRUCTION
  reg  [      W-1:0] loop_ir_s2;
  reg  [PC_BITS-1:0] loop_pc_s2;
  reg                loop_valid_s2;
  reg                loop_bad_address_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loop_ir_s2 <= {W{1'b0}};
      loop_pc_s2 <= {PC_BITS{1'b0}};
      loop_valid_s2 <= 1'b0;
      loop_bad_address_s2 <= 1'b0;
    end else if (loop_stop || loop_redirect) begin
      loop_valid_s2 <= 1'b0;
    end else if (!loop_hold) begin
      loop_ir_s2 <= loop_cs_word[W-1:0];
      loop_pc_s2 <= loop_pc_s1;
      loop_valid_s2 <= loop_valid_s1;
      loop_bad_address_s2 <= {1'b0, loop_pc_s1} >= loop_prog_size;
    end
  end

  // REGISTER FILE
  // Two copies give two read ports. Both are read with the S1 word, or with
  // the S2 word while the pipeline holds.
  reg [R_BITS-1:0] loop_dest_s5;
  reg [W-1:0] loop_result_s5;
  wire [LOOP_REGFILE_WIDTH-1:0] loop_rf_a;
  wire [LOOP_REGFILE_WIDTH-1:0] loop_rf_b;

  wire [R_BITS-1:0] loop_rf_read_rs = loop_hold ? loop_ir_s2[INS_RS_LSB+:R_BITS] :
      loop_cs_word[INS_RS_LSB+:R_BITS];
  wire [R_BITS-1:0] loop_rf_read_rt = loop_hold ? loop_ir_s2[INS_RT_LSB+:R_BITS] :
      loop_cs_word[INS_RT_LSB+:R_BITS];
  wire loop_rf_write = loop_dest_s5 != R_ZERO;

  ml_ram_1r1w #(
      .WIDTH(LOOP_REGFILE_WIDTH),
      .DEPTH(LOOP_REGS)
  ) u_registers_a (
      .clk              (clk),
      .ram_write_enable (loop_rf_write),
      .ram_write_address(loop_dest_s5),
      .ram_write_data   ({{(LOOP_REGFILE_WIDTH - W) {1'b0}}, loop_result_s5}),
      .ram_read_enable  (1'b1),
      .ram_read_address (loop_rf_read_rs),
      .ram_read_data    (loop_rf_a)
  );

  ml_ram_1r1w #(
      .WIDTH(LOOP_REGFILE_WIDTH),
      .DEPTH(LOOP_REGS)
  ) u_registers_b (
      .clk              (clk),
      .ram_write_enable (loop_rf_write),
      .ram_write_address(loop_dest_s5),
      .ram_write_data   ({{(LOOP_REGFILE_WIDTH - W) {1'b0}}, loop_result_s5}),
      .ram_read_enable  (1'b1),
      .ram_read_address (loop_rf_read_rt),
      .ram_read_data    (loop_rf_b)
  );

  wire unused_rf_bits = |{loop_rf_a[LOOP_REGFILE_WIDTH-1:W], loop_rf_b[LOOP_REGFILE_WIDTH-1:W]};

  // DECODE
  wire [5:0] loop_op_s2 = loop_ir_s2[INS_OP_LSB+:6];
  wire [R_BITS-1:0] loop_rd_s2 = loop_ir_s2[INS_RD_LSB+:R_BITS];
  wire [R_BITS-1:0] loop_rs_s2 = loop_ir_s2[INS_RS_LSB+:R_BITS];
  wire [R_BITS-1:0] loop_rt_s2 = loop_ir_s2[INS_RT_LSB+:R_BITS];
  wire [INS_IMM16_BITS-1:0] loop_imm16_s2 = loop_ir_s2[INS_IMM16_BITS-1:0];
  wire [W-1:0] loop_imm_signed_s2 = {
    {(W - INS_IMM16_BITS) {loop_imm16_s2[INS_IMM16_BITS-1]}}, loop_imm16_s2
  };
  wire [W-1:0] loop_imm_unsigned_s2 = {{(W - INS_IMM16_BITS) {1'b0}}, loop_imm16_s2};
  wire [W-1:0] loop_imm_shift_s2 = {{(W - 5) {1'b0}}, loop_imm16_s2[4:0]};
  wire [W-1:0] loop_link_s2 = {{(W - PC_BITS) {1'b0}}, loop_pc_s2 + 1'b1};

  reg [3:0] loop_function_d;
  reg loop_use_imm_d;
  reg [W-1:0] loop_imm_d;
  reg loop_writes_d;
  reg loop_uses_rs_d;
  reg loop_uses_rt_d;
  reg [2:0] loop_mem_d;
  reg loop_mfs_d;
  reg loop_mts_d;
  reg loop_mfp_d;
  reg loop_mul_d;
  reg [1:0] loop_mul_kind_d;
  reg loop_cordic_d;
  reg [1:0] loop_cordic_kind_d;
  reg [2:0] loop_unit_d;
  reg [3:0] loop_branch_d;
  reg loop_end_d;
  reg loop_illegal_d;

  always @(*) begin
    loop_function_d = ALU_PASS;
    loop_use_imm_d = 1'b0;
    loop_imm_d = {W{1'b0}};
    loop_writes_d = 1'b0;
    loop_uses_rs_d = 1'b0;
    loop_uses_rt_d = 1'b0;
    loop_mem_d = MEM_NONE;
    loop_mfs_d = 1'b0;
    loop_mts_d = 1'b0;
    loop_mfp_d = 1'b0;
    loop_mul_d = 1'b0;
    loop_mul_kind_d = MUL_SET;
    loop_cordic_d = 1'b0;
    loop_cordic_kind_d = CORDIC_VECTOR;
    loop_unit_d = UNIT_NONE;
    loop_branch_d = BR_NONE;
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
        loop_mem_d = MEM_LOAD;
      end
      OP_ST: begin
        loop_uses_rs_d = 1'b1;
        loop_uses_rt_d = 1'b1;
        loop_mem_d = MEM_STORE;
      end
      OP_LDC: begin
        loop_writes_d = 1'b1;
        loop_mem_d = MEM_LOAD_CHANNEL;
      end
      OP_STC: begin
        loop_uses_rt_d = 1'b1;
        loop_mem_d = MEM_STORE_CHANNEL;
      end
      OP_DRD: begin
        loop_writes_d = 1'b1;
        loop_mem_d = MEM_DUMP;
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
        loop_unit_d = loop_op_s2 == OP_CMD ? UNIT_CMD : loop_op_s2 == OP_NCO ? UNIT_NCO : UNIT_REC;
      end
      OP_JOB:  loop_unit_d = UNIT_JOB;
      OP_SOFT: begin
        loop_uses_rs_d = 1'b1;
        loop_unit_d = UNIT_SOFT;
      end
      OP_JAL: begin
        loop_writes_d = 1'b1;
        loop_use_imm_d = 1'b1;
        loop_imm_d = loop_link_s2;
        loop_branch_d = BR_ALWAYS;
      end
      OP_JR: begin
        loop_uses_rs_d = 1'b1;
        loop_branch_d  = BR_REGISTER;
      end
      OP_END:  loop_end_d = 1'b1;
      OP_BEQ, OP_BNE, OP_BLT, OP_BGE: begin
        loop_uses_rs_d = 1'b1;
        loop_uses_rt_d = 1'b1;
        loop_branch_d = loop_op_s2 == OP_BEQ ? BR_EQ : loop_op_s2 == OP_BNE ? BR_NE :
            loop_op_s2 == OP_BLT ? BR_LT : BR_GE;
      end
      OP_JMP:  loop_branch_d = BR_ALWAYS;
      OP_BA:   loop_branch_d = BR_ACCEPTED;
      OP_BNA:  loop_branch_d = BR_REFUSED;
      default: loop_illegal_d = 1'b1;
    endcase

    // A word fetched beyond the program is never executed for what it holds.
    if (loop_bad_address_s2) begin
      loop_writes_d = 1'b0;
      loop_uses_rs_d = 1'b0;
      loop_uses_rt_d = 1'b0;
      loop_mem_d = MEM_NONE;
      loop_mfs_d = 1'b0;
      loop_mts_d = 1'b0;
      loop_mfp_d = 1'b0;
      loop_mul_d = 1'b0;
      loop_cordic_d = 1'b0;
      loop_unit_d = UNIT_NONE;
      loop_branch_d = BR_NONE;
      loop_end_d = 1'b0;
      loop_illegal_d = 1'b0;
    end
  end

  // FORWARDING INTO S3
  reg [R_BITS-1:0] loop_dest_s4;
  reg              loop_load_s4;
  reg [     W-1:0] loop_result_s4;
  reg [R_BITS-1:0] loop_dest_s6;
  reg [     W-1:0] loop_result_s6;

  function automatic [W-1:0] forward_s2;
    input [R_BITS-1:0] index;
    input [W-1:0] file_value;
    begin
      if (index == R_ZERO) begin
        forward_s2 = {W{1'b0}};
      end else if (index == loop_dest_s4 && !loop_load_s4) begin
        forward_s2 = loop_result_s4;
      end else if (index == loop_dest_s5) begin
        forward_s2 = loop_result_s5;
      end else if (index == loop_dest_s6) begin
        forward_s2 = loop_result_s6;
      end else begin
        forward_s2 = file_value;
      end
    end
  endfunction

  wire [W-1:0] loop_a_next = forward_s2(loop_rs_s2, loop_rf_a[W-1:0]);
  wire [W-1:0] loop_b_next = forward_s2(loop_rt_s2, loop_rf_b[W-1:0]);

  // S3 REGISTERS
  reg loop_valid_s3;
  reg [PC_BITS-1:0] loop_pc_s3;
  reg [R_BITS-1:0] loop_rs_s3;
  reg [R_BITS-1:0] loop_rt_s3;
  reg [R_BITS-1:0] loop_dest_s3;
  reg [W-1:0] loop_a_s3;
  reg [W-1:0] loop_b_s3;
  reg [INS_IMM11_BITS-1:0] loop_imm11_s3;
  reg [3:0] loop_function_s3;
  reg loop_use_imm_s3;
  reg [W-1:0] loop_imm_s3;
  reg loop_uses_rs_s3;
  reg loop_uses_rt_s3;
  reg [2:0] loop_mem_s3;
  reg loop_mfs_s3;
  reg loop_mts_s3;
  reg loop_mfp_s3;
  reg loop_mul_s3;
  reg [1:0] loop_mul_kind_s3;
  reg loop_cordic_s3;
  reg [1:0] loop_cordic_kind_s3;
  reg [2:0] loop_unit_s3;
  reg [3:0] loop_branch_s3;
  reg loop_end_s3;
  reg loop_illegal_s3;
  reg loop_bad_address_s3;
  reg loop_accepted;

  // EXECUTE OPERANDS
  // S4 and S5 are looked at again in S3, for a result that was not ready
  // when the operand was taken and for the recapture during a hold.
  wire [W-1:0] loop_ex_a = loop_rs_s3 == R_ZERO ? {W{1'b0}} :
      (loop_rs_s3 == loop_dest_s4 && !loop_load_s4) ? loop_result_s4 :
      loop_rs_s3 == loop_dest_s5 ? loop_result_s5 : loop_a_s3;
  wire [W-1:0] loop_ex_b = loop_rt_s3 == R_ZERO ? {W{1'b0}} :
      (loop_rt_s3 == loop_dest_s4 && !loop_load_s4) ? loop_result_s4 :
      loop_rt_s3 == loop_dest_s5 ? loop_result_s5 : loop_b_s3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loop_valid_s3 <= 1'b0;
      loop_pc_s3 <= {PC_BITS{1'b0}};
      loop_rs_s3 <= R_ZERO;
      loop_rt_s3 <= R_ZERO;
      loop_dest_s3 <= R_ZERO;
      loop_a_s3 <= {W{1'b0}};
      loop_b_s3 <= {W{1'b0}};
      loop_imm11_s3 <= {INS_IMM11_BITS{1'b0}};
      loop_function_s3 <= ALU_PASS;
      loop_use_imm_s3 <= 1'b0;
      loop_imm_s3 <= {W{1'b0}};
      loop_uses_rs_s3 <= 1'b0;
      loop_uses_rt_s3 <= 1'b0;
      loop_mem_s3 <= MEM_NONE;
      loop_mfs_s3 <= 1'b0;
      loop_mts_s3 <= 1'b0;
      loop_mfp_s3 <= 1'b0;
      loop_mul_s3 <= 1'b0;
      loop_mul_kind_s3 <= MUL_SET;
      loop_cordic_s3 <= 1'b0;
      loop_cordic_kind_s3 <= CORDIC_VECTOR;
      loop_unit_s3 <= UNIT_NONE;
      loop_branch_s3 <= BR_NONE;
      loop_end_s3 <= 1'b0;
      loop_illegal_s3 <= 1'b0;
      loop_bad_address_s3 <= 1'b0;
    end else if (loop_stop || loop_redirect) begin
      loop_valid_s3 <= 1'b0;
    end else if (loop_hold) begin
      loop_a_s3 <= loop_ex_a;
      loop_b_s3 <= loop_ex_b;
    end else begin
      loop_valid_s3 <= loop_valid_s2;
      loop_pc_s3 <= loop_pc_s2;
      loop_rs_s3 <= loop_rs_s2;
      loop_rt_s3 <= loop_rt_s2;
      loop_dest_s3 <= loop_writes_d ? loop_rd_s2 : R_ZERO;
      loop_a_s3 <= loop_a_next;
      loop_b_s3 <= loop_b_next;
      loop_imm11_s3 <= loop_ir_s2[INS_IMM11_BITS-1:0];
      loop_function_s3 <= loop_function_d;
      loop_use_imm_s3 <= loop_use_imm_d;
      loop_imm_s3 <= loop_imm_d;
      loop_uses_rs_s3 <= loop_uses_rs_d;
      loop_uses_rt_s3 <= loop_uses_rt_d;
      loop_mem_s3 <= loop_mem_d;
      loop_mfs_s3 <= loop_mfs_d;
      loop_mts_s3 <= loop_mts_d;
      loop_mfp_s3 <= loop_mfp_d;
      loop_mul_s3 <= loop_mul_d;
      loop_mul_kind_s3 <= loop_mul_kind_d;
      loop_cordic_s3 <= loop_cordic_d;
      loop_cordic_kind_s3 <= loop_cordic_kind_d;
      loop_unit_s3 <= loop_unit_d;
      loop_branch_s3 <= loop_branch_d;
      loop_end_s3 <= loop_end_d;
      loop_illegal_s3 <= loop_illegal_d;
      loop_bad_address_s3 <= loop_bad_address_s2;
    end
  end

  // HOLD
  reg [1:0] loop_record_left;

  wire loop_dram_kind_s3 = loop_mem_s3 == MEM_LOAD || loop_mem_s3 == MEM_STORE ||
      loop_mem_s3 == MEM_LOAD_CHANNEL || loop_mem_s3 == MEM_STORE_CHANNEL;
  wire loop_sr_cordic_s3 = loop_imm11_s3[4:0] == SR_CX || loop_imm11_s3[4:0] == SR_CY ||
      loop_imm11_s3[4:0] == SR_CZ;
  wire loop_load_use = loop_load_s4 && loop_dest_s4 != R_ZERO &&
      ((loop_uses_rs_s3 && loop_rs_s3 == loop_dest_s4) ||
       (loop_uses_rt_s3 && loop_rt_s3 == loop_dest_s4));
  wire loop_memory_wait = loop_dram_kind_s3 && !loop_dram_grant;
  wire loop_dump_wait = loop_mem_s3 == MEM_DUMP && !loop_mb_grant;
  wire loop_product_wait = loop_mfp_s3 && loop_mul_busy;
  // Only a read of a CORDIC result or a write of CZ waits; mts to CX or CY is ignored.
  wire loop_cordic_wait = loop_cordic_busy && (loop_cordic_s3 ||
      (loop_mfs_s3 && loop_sr_cordic_s3) || (loop_mts_s3 && loop_imm11_s3[4:0] == SR_CZ));
  wire loop_record_wait = loop_unit_s3 == UNIT_REC && loop_record_left != 2'd0;

  assign loop_hold = loop_valid_s3 && (loop_load_use || loop_memory_wait || loop_dump_wait ||
      loop_product_wait || loop_cordic_wait || loop_record_wait);
  assign loop_exec = loop_valid_s3 && !loop_hold && !loop_abort;

  // ARITHMETIC
  wire [W-1:0] loop_alu_result;

  ml_loop_alu u_alu (
      .loop_alu_function(loop_function_s3),
      .loop_alu_a       (loop_ex_a),
      .loop_alu_b       (loop_use_imm_s3 ? loop_imm_s3 : loop_ex_b),
      .loop_alu_field   (loop_imm11_s3),
      .loop_alu_result  (loop_alu_result)
  );

  // SPECIAL REGISTERS
  reg [W-1:0] loop_aux;
  reg [W*JOB_WORDS-1:0] loop_job_words;
  reg [W-1:0] loop_special;

  wire [4:0] loop_sr_s3 = loop_imm11_s3[4:0];

  always @(*) begin
    case (loop_sr_s3)
      SR_CHANNEL:
      loop_special = {
        {(W - 12) {1'b0}}, loop_serve_generation, 1'b0, loop_serve_band, loop_serve_channel
      };
      SR_EFFBLOCK: loop_special = {{(W - 16) {1'b0}}, loop_effblock};
      SR_EPOCH: loop_special = {{(W - 16) {1'b0}}, loop_epoch};
      SR_CX: loop_special = loop_cordic_cx;
      SR_CY: loop_special = loop_cordic_cy;
      SR_CZ: loop_special = loop_cordic_cz;
      SR_AUX: loop_special = loop_aux;
      SR_CYCLES: loop_special = {{(W - 16) {1'b0}}, loop_cycles};
      SR_JOB0: loop_special = loop_job_words[0*W+:W];
      SR_JOB0 + 5'd1: loop_special = loop_job_words[1*W+:W];
      SR_JOB0 + 5'd2: loop_special = loop_job_words[2*W+:W];
      SR_JOB0 + 5'd3: loop_special = loop_job_words[3*W+:W];
      SR_JOB0 + 5'd4: loop_special = loop_job_words[4*W+:W];
      SR_JOB0 + 5'd5: loop_special = loop_job_words[5*W+:W];
      SR_MODE: loop_special = loop_mode_word;
      SR_FLAGS: loop_special = {{(W - 1) {1'b0}}, loop_accepted};
      default: loop_special = {W{1'b0}};
    endcase
  end

  wire loop_mts_exec = loop_exec && loop_mts_s3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loop_aux <= {W{1'b0}};
    end else if (loop_mts_exec && loop_sr_s3 == SR_AUX) begin
      loop_aux <= loop_ex_a;
    end
  end

  genvar job;
  generate
    for (job = 0; job < JOB_WORDS; job = job + 1) begin : g_job
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          loop_job_words[W*job+:W] <= {W{1'b0}};
        end else if (loop_mts_exec && loop_sr_s3 == SR_JOB0 + job) begin
          loop_job_words[W*job+:W] <= loop_ex_a;
        end
      end
    end
  endgenerate

  // PRODUCT READ
  wire [63:0] loop_product_extended = {
    {16{loop_mul_product[LOOP_PRODUCT_BITS-1]}}, loop_mul_product
  };
  wire [63:0] loop_product_shifted = $signed(loop_product_extended) >>> loop_imm11_s3[5:0];

  wire unused_product_bits = |loop_product_shifted[63:W];

  // RESULT
  wire [W-1:0] loop_result = loop_mfs_s3 ? loop_special :
      loop_mfp_s3 ? loop_product_shifted[W-1:0] : loop_alu_result;

  // BRANCHES
  wire [W:0] loop_compare = {loop_ex_a[W-1], loop_ex_a} - {loop_ex_b[W-1], loop_ex_b};
  wire loop_equal = loop_ex_a == loop_ex_b;
  wire loop_less = loop_compare[W];
  reg loop_taken;

  always @(*) begin
    case (loop_branch_s3)
      BR_EQ: loop_taken = loop_equal;
      BR_NE: loop_taken = !loop_equal;
      BR_LT: loop_taken = loop_less;
      BR_GE: loop_taken = !loop_less;
      BR_ALWAYS, BR_REGISTER: loop_taken = 1'b1;
      BR_ACCEPTED: loop_taken = loop_accepted;
      BR_REFUSED: loop_taken = !loop_accepted;
      default: loop_taken = 1'b0;
    endcase
  end

  wire unused_compare_bits = ^loop_compare[W-1:0];

  assign loop_redirect = loop_exec && loop_taken;
  assign loop_redirect_target = loop_branch_s3 == BR_REGISTER ? loop_ex_a[PC_BITS-1:0] :
      loop_imm11_s3;

  // ROUTINE END AND HALT
  wire loop_halt_exec = loop_exec && (loop_illegal_s3 || loop_bad_address_s3);

  assign loop_end_event = loop_exec && loop_end_s3;
  assign loop_halt_event = loop_halt_exec;
  assign loop_halt_cause = loop_bad_address_s3 ? LOOP_HALT_ADDRESS : LOOP_HALT_OPCODE;
  assign loop_halt_pc = loop_pc_s3;
  assign loop_stop = loop_end_event || loop_halt_exec || loop_abort;

  // DATA RAM AND MAILBOX
  wire loop_channel_access = loop_mem_s3 == MEM_LOAD_CHANNEL || loop_mem_s3 == MEM_STORE_CHANNEL;

  assign loop_dram_request = loop_exec && loop_dram_kind_s3;
  assign loop_dram_write = loop_mem_s3 == MEM_STORE || loop_mem_s3 == MEM_STORE_CHANNEL;
  assign loop_dram_address = loop_channel_access ?
      {loop_serve_band, loop_serve_channel, loop_imm11_s3[3:0]} :
      loop_ex_a[LOOP_DATA_ADDR_BITS-1:0] + loop_imm11_s3;
  assign loop_dram_write_data = loop_ex_b;

  assign loop_mb_read = loop_exec && loop_mem_s3 == MEM_DUMP;
  assign loop_mb_row = {loop_serve_channel, loop_imm11_s3[3:2]};
  assign loop_mb_lane = loop_imm11_s3[1:0];

  // MULTIPLIER AND CORDIC
  assign loop_mul_issue = loop_exec && loop_mul_s3;
  assign loop_mul_kind = loop_mul_kind_s3;
  assign loop_mul_a = loop_ex_a[LOOP_MUL_BITS-1:0];
  assign loop_mul_b = loop_ex_b[LOOP_MUL_BITS-1:0];
  assign loop_cordic_start = loop_exec && loop_cordic_s3;
  assign loop_cordic_kind = loop_cordic_kind_s3;
  assign loop_cordic_x = loop_ex_a;
  assign loop_cordic_y = loop_ex_b;
  assign loop_cordic_z_write = loop_mts_exec && loop_sr_s3 == SR_CZ;

  // UNIT INSTRUCTIONS
  // Each transfer is offered only in a cycle in which its receiver is
  // ready, so no instruction ever waits on another unit.
  wire loop_unit_exec = loop_exec && loop_unit_s3 != UNIT_NONE;
  reg  loop_unit_ready;

  always @(*) begin
    case (loop_unit_s3)
      UNIT_CMD, UNIT_NCO: loop_unit_ready = loop_cmd_ready[loop_serve_band];
      UNIT_JOB: loop_unit_ready = loop_job_ready;
      UNIT_SOFT: loop_unit_ready = soft_ready;
      UNIT_REC: loop_unit_ready = loop_record_ready;
      default: loop_unit_ready = 1'b0;
    endcase
  end

  wire loop_unit_send = loop_unit_exec && loop_unit_ready;
  wire loop_command_send = loop_unit_send && (loop_unit_s3 == UNIT_CMD || loop_unit_s3 == UNIT_NCO);
  wire loop_nco = loop_unit_s3 == UNIT_NCO;

  assign loop_refusal_event = loop_unit_exec && !loop_unit_ready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loop_accepted <= 1'b0;
    end else if (loop_start) begin
      loop_accepted <= 1'b0;
    end else if (loop_unit_exec) begin
      loop_accepted <= loop_unit_ready;
    end
  end

  // COMMAND WORD
  reg [CMD_BITS-1:0] loop_command;

  always @(*) begin
    loop_command = {CMD_BITS{1'b0}};
    loop_command[CMD_ARG0_LSB+:W] = loop_ex_a;
    loop_command[CMD_ARG1_LSB+:W] = loop_ex_b;
    loop_command[CMD_DATA_LSB+:W] = loop_nco ? {{(W - 16) {1'b0}}, loop_effblock} : loop_aux;
    loop_command[CMD_LANE_LSB+:CMD_LANE_BITS] = loop_nco ? {CMD_LANE_BITS{1'b0}} :
        loop_imm11_s3[INS_CMD_LANE_LSB+:CMD_LANE_BITS];
    loop_command[CMD_CHANNEL_LSB+:ML_CHANNEL_BITS] = loop_serve_channel;
    loop_command[CMD_OP_LSB+:CMD_OP_BITS] = loop_nco ? CMD_NCO :
        loop_imm11_s3[INS_CMD_OP_LSB+:CMD_OP_BITS];
    loop_command[CMD_GENERATION_LSB+:ML_GENERATION_BITS] = loop_serve_generation;
    loop_command[CMD_SOURCE_BIT] = 1'b1;
  end

  genvar band;
  generate
    for (band = 0; band < ML_BANDS; band = band + 1) begin : g_command
      assign loop_cmd_valid[band] = loop_command_send && loop_serve_band == band;
      assign loop_cmd_data[CMD_BITS*band+:CMD_BITS] = loop_command;
    end
  endgenerate

  // JOB AND SOFT VALUE
  assign loop_job_valid = loop_unit_send && loop_unit_s3 == UNIT_JOB;
  assign loop_job_data = loop_job_words;

  assign soft_valid = loop_unit_send && loop_unit_s3 == UNIT_SOFT;
  assign soft_data = {
    {(SOFT_BITS - SOFT_KIND_LSB - 2) {1'b0}},
    loop_imm11_s3[1:0],
    loop_serve_band,
    loop_serve_channel,
    loop_serve_generation,
    loop_epoch,
    loop_ex_a[15:0]
  };

  // STATUS RECORD
  // Beat 0 leaves in the executing cycle and the zero beats 1 to 3 follow.
  reg [ML_BEAT_BITS-1:0] loop_record_head;
  wire loop_record_send = loop_unit_send && loop_unit_s3 == UNIT_REC;

  always @(*) begin
    loop_record_head = {ML_BEAT_BITS{1'b0}};
    loop_record_head[REC_TYPE_LSB+:REC_TYPE_BITS] = REC_LOOP_STATUS;
    loop_record_head[REC_BAND_LSB+:ML_BAND_BITS] = loop_serve_band;
    loop_record_head[REC_CHANNEL_LSB+:ML_CHANNEL_BITS] = loop_serve_channel;
    loop_record_head[REC_GENERATION_LSB+:ML_GENERATION_BITS] = loop_serve_generation;
    loop_record_head[LREC_STATUS_LSB+:8] = loop_ex_a[7:0];
    loop_record_head[LREC_LOCK_LSB+:8] = loop_ex_a[15:8];
    loop_record_head[LREC_CN0_LSB+:16] = loop_ex_a[31:16];
    loop_record_head[LREC_FREQ_LSB+:W] = loop_ex_b;
    loop_record_head[LREC_CODE_LSB+:W] = loop_aux;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loop_record_left <= 2'd0;
    end else if (loop_record_send) begin
      loop_record_left <= LOOP_RECORD_GAP[1:0];
    end else if (loop_record_left != 2'd0) begin
      loop_record_left <= loop_record_left - 1'b1;
    end
  end

  assign loop_record_valid = loop_record_send || loop_record_left != 2'd0;
  assign loop_record_beat  = loop_record_send ? 2'd0 : 2'd3 - (loop_record_left - 1'b1);
  assign loop_record_data  = loop_record_send ? loop_record_head : {ML_BEAT_BITS{1'b0}};

  // S4 AND S5
  reg loop_dump_s4;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loop_dest_s4   <= R_ZERO;
      loop_load_s4   <= 1'b0;
      loop_dump_s4   <= 1'b0;
      loop_result_s4 <= {W{1'b0}};
      loop_dest_s5   <= R_ZERO;
      loop_result_s5 <= {W{1'b0}};
      loop_dest_s6   <= R_ZERO;
      loop_result_s6 <= {W{1'b0}};
    end else begin
      loop_dest_s4 <= loop_exec ? loop_dest_s3 : R_ZERO;
      loop_load_s4 <= loop_exec && (loop_mem_s3 == MEM_LOAD || loop_mem_s3 == MEM_LOAD_CHANNEL ||
                                    loop_mem_s3 == MEM_DUMP);
      loop_dump_s4 <= loop_mem_s3 == MEM_DUMP;
      loop_result_s4 <= loop_result;
      loop_dest_s5 <= loop_dest_s4;
      loop_result_s5 <= !loop_load_s4 ? loop_result_s4 :
          loop_dump_s4 ? loop_mb_word : loop_dram_read_data;
      loop_dest_s6 <= loop_dest_s5;
      loop_result_s6 <= loop_result_s5;
    end
  end

endmodule
