// Dispatch of mailbox entries to routines, with the cycle limit and the abort flag write.
module ml_loop_dispatch (
    clk,
    rst_n,
    loop_run,
    loop_limit,
    loop_queue_ready,
    loop_queue_pop,
    loop_pop_valid,
    loop_pop_band,
    loop_pop_channel,
    loop_pop_full,
    loop_generation_read,
    loop_present_generation,
    loop_header_read,
    loop_header_row,
    loop_header_grant,
    loop_header_data,
    loop_mode_request,
    loop_mode_write,
    loop_mode_address,
    loop_mode_write_data,
    loop_mode_grant,
    loop_dram_read_data,
    loop_serve_valid,
    loop_serve_band,
    loop_serve_channel,
    loop_serve_generation,
    loop_effblock,
    loop_epoch,
    loop_mode_word,
    loop_cycles,
    loop_start,
    loop_entry,
    loop_abort,
    loop_end_event,
    loop_halt_event,
    loop_release,
    loop_stale_found,
    loop_busy,
    loop_dispatch_event,
    loop_abort_event,
    loop_finish_event,
    loop_finish_cycles
);

  `include "ml_sizes.vh"
  `include "ml_record.vh"
  `include "ml_loop.vh"

  input wire clk;
  input wire rst_n;
  input wire loop_run;
  input wire [LOOP_CYCLE_BITS-1:0] loop_limit;
  input wire loop_queue_ready;
  output wire loop_queue_pop;
  input wire loop_pop_valid;
  input wire [ML_BAND_BITS-1:0] loop_pop_band;
  input wire [ML_CHANNEL_BITS-1:0] loop_pop_channel;
  input wire loop_pop_full;
  output wire loop_generation_read;
  input wire [ML_GENERATION_BITS-1:0] loop_present_generation;
  output wire loop_header_read;
  output wire [ML_CHANNEL_BITS+ML_RECORD_BEAT_BITS-1:0] loop_header_row;
  input wire loop_header_grant;
  input wire [ML_BEAT_BITS-1:0] loop_header_data;
  output wire loop_mode_request;
  output wire loop_mode_write;
  output wire [LOOP_DATA_ADDR_BITS-1:0] loop_mode_address;
  output wire [LOOP_WORD_BITS-1:0] loop_mode_write_data;
  input wire loop_mode_grant;
  input wire [LOOP_WORD_BITS-1:0] loop_dram_read_data;
  output reg loop_serve_valid;
  output reg [ML_BAND_BITS-1:0] loop_serve_band;
  output reg [ML_CHANNEL_BITS-1:0] loop_serve_channel;
  output reg [ML_GENERATION_BITS-1:0] loop_serve_generation;
  output reg [ML_BLOCK_TAG_BITS-1:0] loop_effblock;
  output reg [ML_EPOCH_BITS-1:0] loop_epoch;
  output reg [LOOP_WORD_BITS-1:0] loop_mode_word;
  output reg [LOOP_CYCLE_BITS-1:0] loop_cycles;
  output wire loop_start;
  output wire [MODE_ROUTINE_BITS-1:0] loop_entry;
  output wire loop_abort;
  input wire loop_end_event;
  input wire loop_halt_event;
  output wire loop_release;
  output wire loop_stale_found;
  output wire loop_busy;
  output wire loop_dispatch_event;
  output wire loop_abort_event;
  output wire loop_finish_event;
  output wire [LOOP_CYCLE_BITS-1:0] loop_finish_cycles;

  localparam integer STATE_BITS = 4;
  localparam [STATE_BITS-1:0] ST_IDLE = 4'd0;
  localparam [STATE_BITS-1:0] ST_POP = 4'd1;
  localparam [STATE_BITS-1:0] ST_HEADER = 4'd2;
  localparam [STATE_BITS-1:0] ST_HEADER_DATA = 4'd3;
  localparam [STATE_BITS-1:0] ST_CHECK = 4'd4;
  localparam [STATE_BITS-1:0] ST_MODE = 4'd5;
  localparam [STATE_BITS-1:0] ST_MODE_DATA = 4'd6;
  localparam [STATE_BITS-1:0] ST_RUN = 4'd7;
  localparam [STATE_BITS-1:0] ST_FLAG_READ = 4'd8;
  localparam [STATE_BITS-1:0] ST_FLAG_DATA = 4'd9;
  localparam [STATE_BITS-1:0] ST_FLAG_WRITE = 4'd10;

  localparam integer CYCLE_BITS = LOOP_CYCLE_BITS;
  localparam [CYCLE_BITS-1:0] CYCLE_MAX = {CYCLE_BITS{1'b1}};

  reg [STATE_BITS-1:0] loop_state;
  reg loop_first;
  reg [LOOP_WORD_BITS-1:0] loop_flag_word;

  wire                  loop_limit_hit = loop_state == ST_RUN && !loop_first &&
      loop_limit != {CYCLE_BITS{1'b0}} && loop_cycles == loop_limit;
  wire [LOOP_DATA_ADDR_BITS-1:0] loop_mode_base = {loop_serve_band, loop_serve_channel, 4'd0};

  wire unused_header_bits = ^{loop_header_data[127:DUMP_SAMPLE_LSB],
                              loop_header_data[DUMP_EPOCH_LSB-1:REC_GENERATION_LSB+4],
                              loop_header_data[REC_GENERATION_LSB-1:0]};

  // CONTROL
  assign loop_queue_pop = loop_state == ST_IDLE && loop_run && loop_queue_ready;
  assign loop_header_read = loop_state == ST_HEADER;
  assign loop_header_row = {loop_serve_channel, 2'd0};
  assign loop_generation_read = loop_state == ST_HEADER_DATA;
  assign loop_mode_request = loop_state == ST_MODE || loop_state == ST_FLAG_READ ||
      loop_state == ST_FLAG_WRITE;
  assign loop_mode_write = loop_state == ST_FLAG_WRITE;
  assign loop_mode_address = loop_mode_base;
  assign loop_mode_write_data = loop_flag_word | (32'd1 << MODE_ABORT_BIT);

  assign loop_start = loop_state == ST_RUN && loop_first;
  assign loop_entry = loop_mode_word[MODE_ROUTINE_LSB+:MODE_ROUTINE_BITS];
  assign loop_abort = loop_limit_hit;

  wire loop_stale = loop_state == ST_CHECK && loop_serve_generation != loop_present_generation;
  wire loop_routine_over = loop_state == ST_RUN && !loop_first &&
      (loop_limit_hit || loop_end_event || loop_halt_event);

  assign loop_release = loop_stale || loop_routine_over;
  assign loop_stale_found = loop_stale;
  assign loop_busy = loop_state != ST_IDLE;
  assign loop_dispatch_event = loop_start;
  assign loop_abort_event = loop_limit_hit;
  assign loop_finish_event = loop_state == ST_RUN && !loop_first && !loop_limit_hit &&
      loop_end_event;
  assign loop_finish_cycles = loop_cycles == CYCLE_MAX ? CYCLE_MAX : loop_cycles + 1'b1;

  // SEQUENCE
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loop_state <= ST_IDLE;
      loop_first <= 1'b0;
      loop_serve_valid <= 1'b0;
      loop_serve_band <= 2'd0;
      loop_serve_channel <= 5'd0;
      loop_serve_generation <= 4'd0;
      loop_effblock <= 16'd0;
      loop_epoch <= 16'd0;
      loop_mode_word <= 32'd0;
      loop_cycles <= {CYCLE_BITS{1'b0}};
      loop_flag_word <= 32'd0;
    end else begin
      case (loop_state)
        ST_IDLE: begin
          if (loop_queue_pop) begin
            loop_state <= ST_POP;
          end
        end
        ST_POP: begin
          if (loop_pop_valid) begin
            loop_serve_band <= loop_pop_band;
            loop_serve_channel <= loop_pop_channel;
            loop_serve_valid <= loop_pop_full;
            loop_state <= loop_pop_full ? ST_HEADER : ST_IDLE;
          end
        end
        ST_HEADER: begin
          if (loop_header_grant) begin
            loop_state <= ST_HEADER_DATA;
          end
        end
        ST_HEADER_DATA: begin
          loop_serve_generation <= loop_header_data[REC_GENERATION_LSB+:ML_GENERATION_BITS];
          loop_epoch <= loop_header_data[DUMP_EPOCH_LSB+:ML_BLOCK_TAG_BITS];
          loop_effblock <= loop_header_data[DUMP_BLOCK_LSB+:ML_BLOCK_TAG_BITS];
          loop_state <= ST_CHECK;
        end
        ST_CHECK: begin
          loop_effblock <= loop_effblock + LOOP_EFFECTIVE_DELAY[15:0];
          if (loop_stale) begin
            loop_serve_valid <= 1'b0;
            loop_state <= ST_IDLE;
          end else begin
            loop_state <= ST_MODE;
          end
        end
        ST_MODE: begin
          if (loop_mode_grant) begin
            loop_state <= ST_MODE_DATA;
          end
        end
        ST_MODE_DATA: begin
          loop_mode_word <= loop_dram_read_data;
          loop_cycles <= {CYCLE_BITS{1'b0}};
          loop_first <= 1'b1;
          loop_state <= ST_RUN;
        end
        ST_RUN: begin
          loop_first <= 1'b0;
          if (loop_cycles != CYCLE_MAX) begin
            loop_cycles <= loop_cycles + 1'b1;
          end
          if (loop_routine_over) begin
            loop_serve_valid <= 1'b0;
            loop_state <= loop_limit_hit ? ST_FLAG_READ : ST_IDLE;
          end
        end
        ST_FLAG_READ: begin
          if (loop_mode_grant) begin
            loop_state <= ST_FLAG_DATA;
          end
        end
        ST_FLAG_DATA: begin
          loop_flag_word <= loop_dram_read_data;
          loop_state <= ST_FLAG_WRITE;
        end
        ST_FLAG_WRITE: begin
          if (loop_mode_grant) begin
            loop_state <= ST_IDLE;
          end
        end
        default: loop_state <= ST_IDLE;
      endcase
    end
  end

endmodule
