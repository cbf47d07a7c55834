// Data RAM of the loop processor with its port arbiter and acquisition result writer.
module ml_loop_dram (
    clk,
    rst_n,
    acq_loop_valid,
    acq_loop_data,
    loop_host_request,
    loop_host_write,
    loop_host_address,
    loop_host_write_data,
    loop_host_grant,
    loop_user_request,
    loop_user_write,
    loop_user_address,
    loop_user_write_data,
    loop_user_grant,
    loop_dram_read_data
);

  `include "ml_sizes.vh"
  `include "ml_record.vh"
  `include "ml_loop.vh"

  input wire clk;
  input wire rst_n;
  input wire acq_loop_valid;
  input wire [ML_ACQ_RESULT_BITS-1:0] acq_loop_data;
  input wire loop_host_request;
  input wire loop_host_write;
  input wire [LOOP_DATA_ADDR_BITS-1:0] loop_host_address;
  input wire [LOOP_WORD_BITS-1:0] loop_host_write_data;
  output wire loop_host_grant;
  input wire loop_user_request;
  input wire loop_user_write;
  input wire [LOOP_DATA_ADDR_BITS-1:0] loop_user_address;
  input wire [LOOP_WORD_BITS-1:0] loop_user_write_data;
  output wire loop_user_grant;
  output wire [LOOP_WORD_BITS-1:0] loop_dram_read_data;

  localparam integer ADDR_BITS = LOOP_DATA_ADDR_BITS;
  localparam integer WORD_BITS = LOOP_WORD_BITS;
  localparam integer PAD_BITS = LOOP_RAM_WIDTH - WORD_BITS;
  localparam integer COUNT_BITS = 3;
  localparam integer SLOT_BITS = 4;

  reg  [ML_ACQ_RESULT_BITS-1:0] loop_acq_result;
  reg  [         SLOT_BITS-1:0] loop_acq_slot;
  reg  [        COUNT_BITS-1:0] loop_acq_word;
  reg                           loop_acq_writing;

  wire                          loop_ram_enable;
  wire                          loop_ram_write;
  wire [         ADDR_BITS-1:0] loop_ram_address;
  wire [         WORD_BITS-1:0] loop_ram_write_data;
  wire [    LOOP_RAM_WIDTH-1:0] loop_ram_read_data;

  // ACQUISITION RESULTS
  // Five words go to the job's slot, one a cycle, ahead of every other user.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loop_acq_result <= {ML_ACQ_RESULT_BITS{1'b0}};
      loop_acq_slot <= {SLOT_BITS{1'b0}};
      loop_acq_word <= {COUNT_BITS{1'b0}};
      loop_acq_writing <= 1'b0;
    end else if (acq_loop_valid) begin
      loop_acq_result <= acq_loop_data;
      loop_acq_slot <= acq_loop_data[ACQ_JOB_LSB+:SLOT_BITS];
      loop_acq_word <= {COUNT_BITS{1'b0}};
      loop_acq_writing <= 1'b1;
    end else if (loop_acq_writing) begin
      loop_acq_result <= {{WORD_BITS{1'b0}}, loop_acq_result[ML_ACQ_RESULT_BITS-1:WORD_BITS]};
      loop_acq_word <= loop_acq_word + 1'b1;
      loop_acq_writing <= loop_acq_word != LOOP_ACQ_WORDS[COUNT_BITS-1:0] - 1'b1;
    end
  end

  // ARBITER
  assign loop_host_grant = !loop_acq_writing;
  assign loop_user_grant = !loop_acq_writing && !loop_host_request;

  assign loop_ram_enable = loop_acq_writing || loop_host_request || loop_user_request;
  assign loop_ram_write = loop_acq_writing ? 1'b1 :
      loop_host_request ? loop_host_write : loop_user_write;
  assign loop_ram_address = loop_acq_writing ?
      LOOP_ACQ_BASE | {{(ADDR_BITS - SLOT_BITS - COUNT_BITS) {1'b0}}, loop_acq_slot, loop_acq_word} :
      loop_host_request ? loop_host_address : loop_user_address;
  assign loop_ram_write_data = loop_acq_writing ? loop_acq_result[WORD_BITS-1:0] :
      loop_host_request ? loop_host_write_data : loop_user_write_data;

  ml_ram_sp #(
      .WIDTH(LOOP_RAM_WIDTH),
      .DEPTH(LOOP_DATA_WORDS)
  ) u_data (
      .clk           (clk),
      .ram_enable    (loop_ram_enable),
      .ram_write     (loop_ram_write),
      .ram_address   (loop_ram_address),
      .ram_write_data({{PAD_BITS{1'b0}}, loop_ram_write_data}),
      .ram_read_data (loop_ram_read_data)
  );

  assign loop_dram_read_data = loop_ram_read_data[WORD_BITS-1:0];

  wire unused_dram_bits = |loop_ram_read_data[LOOP_RAM_WIDTH-1:WORD_BITS];

endmodule
