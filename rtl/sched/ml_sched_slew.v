// Slew engine control of one band: ownership and write-back of the result.
module ml_sched_slew (
    input  wire       clk,
    input  wire       rst_n,
    input  wire       sched_cmd_slew_begin,
    input  wire [4:0] sched_cmd_channel,
    input  wire       sched_cmd_inflight,
    input  wire       sched_seq_window,
    input  wire       slew_start,
    input  wire       slew_done,
    output wire [1:0] sched_slew_state,
    output wire       slew_store_request,
    output wire [3:0] slew_store_index,
    output wire       sched_slew_ctx_write,
    output wire [7:0] sched_slew_ctx_address,
    output wire       sched_slew_finish,
    output wire [4:0] sched_slew_channel
);

  `include "ml_sizes.vh"
  `include "ml_ctx.vh"
  `include "ml_sched.vh"

  localparam [ML_CTX_INDEX_BITS-1:0] FIRST_DYNAMIC = CTX_FIRST_DYNAMIC[ML_CTX_INDEX_BITS-1:0];
  localparam [ML_CTX_INDEX_BITS-1:0] STORE_LAST = SEQ_STORE_WORDS[ML_CTX_INDEX_BITS-1:0] - 1'b1;

  reg [SLEWC_STATE_BITS-1:0] sched_slew_state_r;
  reg [ML_CHANNEL_BITS-1:0] sched_slew_channel_r;
  reg [ML_CTX_ADDR_BITS-1:0] sched_slew_base;
  reg [ML_CTX_INDEX_BITS-1:0] sched_slew_count;
  reg sched_slew_requested;  // every word requested
  reg sched_slew_write_s1;
  reg sched_slew_last_s1;
  reg [ML_CTX_ADDR_BITS-1:0] sched_slew_address_s1;

  wire [ML_CTX_ADDR_BITS-1:0] sched_slew_channel_wide = {
    {(ML_CTX_ADDR_BITS - ML_CHANNEL_BITS) {1'b0}}, sched_cmd_channel
  };

  // A store word is requested only when the port is free in the next cycle,
  // because the slew engine returns it then and it is written at once.
  wire sched_slew_request = sched_slew_state_r == SLEWC_STORE && !sched_slew_requested &&
      sched_seq_window && !sched_cmd_inflight;
  wire sched_slew_finish_now = sched_slew_write_s1 && sched_slew_last_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sched_slew_state_r <= SLEWC_IDLE;
      sched_slew_count <= {ML_CTX_INDEX_BITS{1'b0}};
      sched_slew_requested <= 1'b0;
      sched_slew_write_s1 <= 1'b0;
      sched_slew_last_s1 <= 1'b0;
    end else begin
      sched_slew_write_s1 <= sched_slew_request;
      sched_slew_last_s1  <= sched_slew_count == STORE_LAST;
      case (sched_slew_state_r)
        SLEWC_IDLE: begin
          if (sched_cmd_slew_begin) begin
            sched_slew_state_r <= SLEWC_LOAD;
          end
        end

        SLEWC_LOAD: begin
          if (slew_start) begin
            sched_slew_state_r <= SLEWC_RUN;
          end
        end

        SLEWC_RUN: begin
          if (slew_done) begin
            sched_slew_state_r <= SLEWC_STORE;
            sched_slew_count <= {ML_CTX_INDEX_BITS{1'b0}};
            sched_slew_requested <= 1'b0;
          end
        end

        default: begin
          if (sched_slew_request) begin
            sched_slew_count <= sched_slew_count + 1'b1;
            sched_slew_requested <= sched_slew_count == STORE_LAST;
          end
          if (sched_slew_finish_now) begin
            sched_slew_state_r <= SLEWC_IDLE;
          end
        end
      endcase
    end
  end

  always @(posedge clk) begin
    if (sched_cmd_slew_begin) begin
      sched_slew_channel_r <= sched_cmd_channel;
      sched_slew_base <= (sched_slew_channel_wide << 3) + (sched_slew_channel_wide << 1);
    end
    sched_slew_address_s1 <= sched_slew_base + {4'd0, FIRST_DYNAMIC} +
        {{(ML_CTX_ADDR_BITS - ML_CTX_INDEX_BITS) {1'b0}}, sched_slew_count};
  end

  assign sched_slew_state = sched_slew_state_r;
  assign slew_store_request = sched_slew_request;
  assign slew_store_index = FIRST_DYNAMIC + sched_slew_count;
  assign sched_slew_ctx_write = sched_slew_write_s1;
  assign sched_slew_ctx_address = sched_slew_address_s1;
  assign sched_slew_finish = sched_slew_finish_now;
  assign sched_slew_channel = sched_slew_channel_r;

endmodule
