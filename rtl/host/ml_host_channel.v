// Channel windows, turned into scheduler commands and lane reads.
module ml_host_channel (
    clk,
    rst_n,
    host_access_valid_s2,
    host_access_write_s2,
    host_select_channel_s2,
    host_access_address_s2,
    host_access_data_s2,
    regs_cmd_arguments,
    channel_done,
    channel_error,
    channel_read_data,
    host_cmd_valid,
    host_cmd_ready,
    host_cmd_data,
    host_result_valid,
    host_result_data,
    status_channel,
    status_word
);

  `include "ml_sizes.vh"
  `include "ml_regs.vh"
  `include "ml_cmd.vh"
  `include "ml_ctx.vh"

  input wire clk;
  input wire rst_n;

  input wire host_access_valid_s2;
  input wire host_access_write_s2;
  input wire host_select_channel_s2;
  input wire [ML_AXIL_ADDR_BITS-1:0] host_access_address_s2;
  input wire [ML_AXIL_DATA_BITS-1:0] host_access_data_s2;
  input wire [CMD_ARGUMENT_BITS-1:0] regs_cmd_arguments;

  output reg channel_done;
  output reg channel_error;
  output reg [ML_AXIL_DATA_BITS-1:0] channel_read_data;

  output reg [ML_BANDS-1:0] host_cmd_valid;
  input wire [ML_BANDS-1:0] host_cmd_ready;
  output wire [ML_BANDS*CMD_BITS-1:0] host_cmd_data;
  input wire [ML_BANDS-1:0] host_result_valid;
  input wire [ML_BANDS*RESULT_BITS-1:0] host_result_data;
  output wire [ML_BANDS*ML_CHANNEL_BITS-1:0] status_channel;
  input wire [ML_BANDS*ML_AXIL_DATA_BITS-1:0] status_word;

  localparam integer PENDING_BITS = 4;

  localparam [1:0] CHANNEL_IDLE = 2'd0;
  localparam [1:0] CHANNEL_COMMAND = 2'd1;
  localparam [1:0] CHANNEL_RESULT = 2'd2;
  localparam [1:0] CHANNEL_STATUS = 2'd3;

  // DECODE
  wire                       unused_page_bit;
  wire [                1:0] access_band;
  wire [ML_CHANNEL_BITS-1:0] access_channel;
  wire [                7:0] access_offset;
  wire [  CMD_LANE_BITS-1:0] access_lane;
  wire                       access_hit;
  wire                       access_is_lane;
  wire                       access_is_status;
  reg                        access_is_command;
  reg  [    CMD_OP_BITS-1:0] access_op;
  wire                       access_error;

  assign unused_page_bit = host_access_address_s2[15];
  assign access_band = host_access_address_s2[14:13];
  assign access_channel = host_access_address_s2[12:8];
  assign access_offset = host_access_address_s2[7:0];
  assign access_lane = access_offset[7:2];
  assign access_hit = host_access_valid_s2 && host_select_channel_s2;
  assign access_is_lane = access_lane < CTX_LANES[CMD_LANE_BITS-1:0];
  assign access_is_status = access_offset == CH_STATUS_OFFSET;

  always @(*) begin
    access_is_command = 1'b1;
    case (access_offset)
      CH_ENABLE_OFFSET: access_op = CMD_ENABLE;
      CH_DISABLE_OFFSET: access_op = CMD_DISABLE;
      CH_PARK_OFFSET: access_op = CMD_PARK;
      CH_INIT_OFFSET: access_op = CMD_INIT;
      CH_SLEW_OFFSET: access_op = CMD_SLEW;
      CH_START_OFFSET: access_op = CMD_START;
      CH_NCO_OFFSET: access_op = CMD_NCO;
      CH_CL_PHASE_OFFSET: access_op = CMD_CL_PHASE;
      CH_OVERLAY_OFFSET: access_op = CMD_OVERLAY;
      default: begin
        access_is_command = 1'b0;
        access_op = host_access_write_s2 ? CMD_WRITE : CMD_READ;
      end
    endcase
  end

  assign access_error = access_band >= ML_BANDS[1:0] ||
      access_channel >= ML_CHANNELS[ML_CHANNEL_BITS-1:0] ||
      !(access_is_lane || access_is_status || access_is_command) ||
      (host_access_write_s2 && access_is_lane &&
       access_lane >= CTX_CONFIG_LANES[CMD_LANE_BITS-1:0] &&
       access_lane != CTX_LANE_WEIL[CMD_LANE_BITS-1:0]);

  // COMMAND WORD
  // The written data travels in argument 2, which only INIT takes from
  // CMD_ARG2. Arguments 0 and 1 always carry CMD_ARG0 and CMD_ARG1.
  reg  [CMD_BITS-1:0] command_word;
  wire [        31:0] command_arg2;

  assign command_arg2 = (access_op == CMD_INIT) ? regs_cmd_arguments[64+:32] : host_access_data_s2;

  // STATE
  reg  [               1:0] channel_state;
  reg  [               1:0] channel_band;
  reg                       channel_is_read;
  reg  [      CMD_BITS-1:0] channel_command;
  reg  [  PENDING_BITS-1:0] channel_skip;
  reg  [3*PENDING_BITS-1:0] channel_pending;

  wire                      command_taken;
  wire                      result_here;
  wire [  PENDING_BITS-1:0] band_pending;

  assign command_taken = |(host_cmd_valid & host_cmd_ready);
  assign result_here   = host_result_valid[channel_band];
  assign band_pending  = channel_pending[channel_band*PENDING_BITS+:PENDING_BITS];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      channel_state <= CHANNEL_IDLE;
      channel_band <= 2'd0;
      channel_is_read <= 1'b0;
      channel_skip <= {PENDING_BITS{1'b0}};
      host_cmd_valid <= 3'd0;
      channel_done <= 1'b0;
      channel_error <= 1'b0;
      channel_read_data <= 32'd0;
    end else begin
      channel_done <= 1'b0;
      channel_error <= 1'b0;
      channel_read_data <= 32'd0;
      case (channel_state)
        CHANNEL_IDLE: begin
          if (access_hit) begin
            channel_band <= access_band;
            channel_is_read <= !host_access_write_s2;
            if (access_error) begin
              channel_done  <= 1'b1;
              channel_error <= 1'b1;
            end else if (access_is_status && host_access_write_s2) begin
              channel_done <= 1'b1;
            end else if (access_is_status) begin
              channel_state <= CHANNEL_STATUS;
            end else if (access_is_command && !host_access_write_s2) begin
              channel_done <= 1'b1;
            end else begin
              channel_state <= CHANNEL_COMMAND;
              host_cmd_valid[access_band] <= 1'b1;
            end
          end
        end
        CHANNEL_COMMAND: begin
          if (command_taken) begin
            host_cmd_valid <= 3'd0;
            if (channel_is_read) begin
              channel_state <= CHANNEL_RESULT;
              channel_skip  <= band_pending - {{(PENDING_BITS - 1) {1'b0}}, result_here};
            end else begin
              channel_state <= CHANNEL_IDLE;
              channel_done  <= 1'b1;
            end
          end
        end
        CHANNEL_RESULT: begin
          if (result_here) begin
            if (channel_skip == {PENDING_BITS{1'b0}}) begin
              channel_state <= CHANNEL_IDLE;
              channel_done <= 1'b1;
              channel_read_data <= host_result_data[channel_band*RESULT_BITS+RESULT_DATA_LSB+:32];
            end else begin
              channel_skip <= channel_skip - 1'b1;
            end
          end
        end
        default: begin
          // The status word follows status_channel by one cycle, and the
          // address has been stable since the cycle before this one.
          channel_state <= CHANNEL_IDLE;
          channel_done <= 1'b1;
          channel_read_data <= status_word[channel_band*32+:32];
        end
      endcase
    end
  end

  // The command word is data and needs no reset.
  always @(posedge clk) begin
    if (channel_state == CHANNEL_IDLE && access_hit) begin
      channel_command <= command_word;
    end
  end

  always @(*) begin
    command_word = {CMD_BITS{1'b0}};
    command_word[CMD_ARG0_LSB+:32] = regs_cmd_arguments[0+:32];
    command_word[CMD_ARG1_LSB+:32] = regs_cmd_arguments[32+:32];
    command_word[CMD_ARG2_LSB+:32] = command_arg2;
    command_word[CMD_LANE_LSB+:CMD_LANE_BITS] = access_is_lane ? access_lane :
        {CMD_LANE_BITS{1'b0}};
    command_word[CMD_CHANNEL_LSB+:ML_CHANNEL_BITS] = access_channel;
    command_word[CMD_OP_LSB+:CMD_OP_BITS] = access_op;
    command_word[CMD_GENERATION_LSB+:ML_GENERATION_BITS] = {ML_GENERATION_BITS{1'b0}};
    command_word[CMD_SOURCE_BIT] = 1'b0;
  end

  assign host_cmd_data  = {ML_BANDS{channel_command}};
  assign status_channel = {ML_BANDS{access_channel}};

  // RESULTS IN FLIGHT
  // Every host command returns one result in order, so a read waits for the
  // results of the commands queued ahead of it.
  always @(posedge clk or negedge rst_n) begin : pending_count
    integer band;
    if (!rst_n) begin
      channel_pending <= {(3 * PENDING_BITS) {1'b0}};
    end else begin
      for (band = 0; band < ML_BANDS; band = band + 1) begin
        channel_pending[band*PENDING_BITS+:PENDING_BITS] <=
            channel_pending[band*PENDING_BITS+:PENDING_BITS] +
            {{(PENDING_BITS - 1) {1'b0}}, host_cmd_valid[band] & host_cmd_ready[band]} -
            {{(PENDING_BITS - 1) {1'b0}}, host_result_valid[band]};
      end
    end
  end

endmodule
