// Fetch, control store, S2 instruction register and register file of the loop processor.
module ml_loop_fetch (
    clk,
    rst_n,
    loop_start,
    loop_entry,
    loop_prog_size,
    loop_hold,
    loop_stop,
    loop_redirect,
    loop_redirect_unheld,
    loop_redirect_target,
    loop_host_cs_enable,
    loop_host_cs_write,
    loop_host_cs_address,
    loop_host_cs_write_data,
    loop_cs_read_data,
    loop_dest_s5,
    loop_result_s5,
    loop_ir_s2,
    loop_pc_s2,
    loop_valid_s2,
    loop_bad_address_s2,
    loop_rf_a,
    loop_rf_b
);

  `include "ml_loop.vh"

  input wire clk;
  input wire rst_n;
  input wire loop_start;
  input wire [MODE_ROUTINE_BITS-1:0] loop_entry;
  input wire [LOOP_PC_BITS:0] loop_prog_size;
  input wire loop_hold;
  input wire loop_stop;
  input wire loop_redirect;
  input wire loop_redirect_unheld;
  input wire [LOOP_PC_BITS-1:0] loop_redirect_target;
  input wire loop_host_cs_enable;
  input wire loop_host_cs_write;
  input wire [LOOP_PC_BITS-1:0] loop_host_cs_address;
  input wire [LOOP_WORD_BITS-1:0] loop_host_cs_write_data;
  output wire [LOOP_WORD_BITS-1:0] loop_cs_read_data;
  input wire [LOOP_REG_BITS-1:0] loop_dest_s5;
  input wire [LOOP_WORD_BITS-1:0] loop_result_s5;
  output reg [LOOP_WORD_BITS-1:0] loop_ir_s2;
  output reg [LOOP_PC_BITS-1:0] loop_pc_s2;
  output reg loop_valid_s2;
  output reg loop_bad_address_s2;
  output wire [LOOP_WORD_BITS-1:0] loop_rf_a;
  output wire [LOOP_WORD_BITS-1:0] loop_rf_b;

  localparam integer W = LOOP_WORD_BITS;
  localparam integer PC_BITS = LOOP_PC_BITS;
  localparam integer R_BITS = LOOP_REG_BITS;
  localparam [R_BITS-1:0] R_ZERO = {R_BITS{1'b0}};

  wire [LOOP_RAM_WIDTH-1:0] loop_cs_word;

  // FETCH
  // The control store reads the word after S1, or the branch target, in
  // every fetch cycle, held or not, to keep the hold out of its address and
  // enable. The word read in a held cycle is dropped, and the S1 word is kept
  // in loop_ir_s1_held until the hold ends.
  reg loop_fetch_active;
  reg [PC_BITS-1:0] loop_pc_s1;
  reg loop_valid_s1;
  reg loop_held_s1;
  reg [W-1:0] loop_ir_s1_held;

  wire loop_fetch_enable = loop_start || (loop_fetch_active && !loop_stop);
  wire [PC_BITS-1:0] loop_entry_pc = {{(PC_BITS - MODE_ROUTINE_BITS) {1'b0}}, loop_entry};
  wire [PC_BITS-1:0] loop_pc_next = loop_pc_s1 + 1'b1;
  wire [PC_BITS-1:0] loop_fetch_pc = loop_start ? loop_entry_pc :
      loop_redirect ? loop_redirect_target : loop_hold ? loop_pc_s1 : loop_pc_next;
  wire [PC_BITS-1:0] loop_read_pc = loop_start ? loop_entry_pc :
      loop_redirect_unheld ? loop_redirect_target : loop_pc_next;
  wire [W-1:0] loop_ir_s1 = loop_held_s1 ? loop_ir_s1_held : loop_cs_word[W-1:0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loop_fetch_active <= 1'b0;
      loop_pc_s1 <= {PC_BITS{1'b0}};
      loop_valid_s1 <= 1'b0;
      loop_held_s1 <= 1'b0;
      loop_ir_s1_held <= {W{1'b0}};
    end else begin
      loop_fetch_active <= loop_fetch_enable;
      loop_valid_s1 <= loop_fetch_enable;
      loop_held_s1 <= loop_hold && !loop_start;
      if (loop_fetch_enable) begin
        loop_pc_s1 <= loop_fetch_pc;
      end
      if (loop_hold) begin
        loop_ir_s1_held <= loop_ir_s1;
      end
    end
  end

  ml_ram_sp #(
      .WIDTH(LOOP_RAM_WIDTH),
      .DEPTH(LOOP_CS_WORDS)
  ) u_control_store (
      .clk           (clk),
      .ram_enable    (loop_start || loop_fetch_active || loop_host_cs_enable),
      .ram_write     (loop_host_cs_enable && loop_host_cs_write),
      .ram_address   (loop_host_cs_enable ? loop_host_cs_address : loop_read_pc),
      .ram_write_data({{(LOOP_RAM_WIDTH - W) {1'b0}}, loop_host_cs_write_data}),
      .ram_read_data (loop_cs_word)
  );

  assign loop_cs_read_data = loop_cs_word[W-1:0];

  wire unused_cs_bits = |loop_cs_word[LOOP_RAM_WIDTH-1:W];

  // S2 INSTRUCTION
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loop_ir_s2 <= {W{1'b0}};
      loop_pc_s2 <= {PC_BITS{1'b0}};
      loop_valid_s2 <= 1'b0;
      loop_bad_address_s2 <= 1'b0;
    end else if (loop_stop || loop_redirect) begin
      loop_valid_s2 <= 1'b0;
    end else if (!loop_hold) begin
      loop_ir_s2 <= loop_ir_s1;
      loop_pc_s2 <= loop_pc_s1;
      loop_valid_s2 <= loop_valid_s1;
      loop_bad_address_s2 <= {1'b0, loop_pc_s1} >= loop_prog_size;
    end
  end

  // REGISTER FILE
  // Two copies give two read ports. Both are read with the S1 word in every
  // cycle. The core keeps the operands of a held S2 instruction itself.
  wire [LOOP_REGFILE_WIDTH-1:0] loop_rf_word_a;
  wire [LOOP_REGFILE_WIDTH-1:0] loop_rf_word_b;

  wire [R_BITS-1:0] loop_rf_read_rs = loop_ir_s1[INS_RS_LSB+:R_BITS];
  wire [R_BITS-1:0] loop_rf_read_rt = loop_ir_s1[INS_RT_LSB+:R_BITS];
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
      .ram_read_data    (loop_rf_word_a)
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
      .ram_read_data    (loop_rf_word_b)
  );

  assign loop_rf_a = loop_rf_word_a[W-1:0];
  assign loop_rf_b = loop_rf_word_b[W-1:0];

  wire unused_rf_bits = |{
    loop_rf_word_a[LOOP_REGFILE_WIDTH-1:W], loop_rf_word_b[LOOP_REGFILE_WIDTH-1:W]
  };

endmodule
