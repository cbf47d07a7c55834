// Scheduler of one band: sample buffer, contexts, run states and commands.
module ml_sched #(
    parameter integer BAND = 0
) (
    clk,
    rst_n,
    track_valid,
    track_sample,
    track_index,
    profile_bus,
    host_cmd_valid,
    host_cmd_ready,
    host_cmd_data,
    host_result_valid,
    host_result_data,
    loop_cmd_valid,
    loop_cmd_ready,
    loop_cmd_data,
    loop_result_valid,
    loop_result_data,
    status_channel,
    status_word,
    sched_cmd_status,
    sched_reject_count,
    sched_overrun_count,
    sched_stale_count,
    sched_reject_event,
    sched_overrun_event,
    sched_pass_start,
    sched_hold,
    sched_weil_busy,
    sched_entry_late_event,
    eng_slot_start,
    eng_channel,
    eng_block,
    eng_generation,
    eng_activate,
    eng_pending,
    eng_replaced,
    eng_overrun,
    eng_load_valid,
    eng_load_index,
    eng_load_data,
    eng_sample_valid,
    eng_sample_data,
    eng_sample_index,
    eng_sample_last,
    eng_drained,
    eng_store_request,
    eng_store_index,
    eng_store_data,
    eng_promoted,
    slew_load_valid,
    slew_load_index,
    slew_load_data,
    slew_start,
    slew_init,
    slew_channel,
    slew_count,
    slew_args,
    slew_busy,
    slew_done,
    slew_store_request,
    slew_store_index,
    slew_store_data,
    chan_event_valid,
    chan_event_channel,
    chan_event_generation
);

  `include "ml_sizes.vh"
  `include "ml_ctx.vh"
  `include "ml_cmd.vh"
  `include "ml_profile.vh"

  input wire clk;
  input wire rst_n;
  input wire track_valid;
  input wire [ML_SAMPLE_BITS-1:0] track_sample;
  input wire [ML_INDEX_BITS-1:0] track_index;
  input wire [ML_PROFILES*PBUS_BITS-1:0] profile_bus;
  input wire host_cmd_valid;
  output wire host_cmd_ready;
  input wire [CMD_BITS-1:0] host_cmd_data;
  output wire host_result_valid;
  output wire [RESULT_BITS-1:0] host_result_data;
  input wire loop_cmd_valid;
  output wire loop_cmd_ready;
  input wire [CMD_BITS-1:0] loop_cmd_data;
  output wire loop_result_valid;
  output wire [RESULT_BITS-1:0] loop_result_data;
  input wire [ML_CHANNEL_BITS-1:0] status_channel;
  output wire [ML_AXIL_DATA_BITS-1:0] status_word;
  output wire [ML_AXIL_DATA_BITS-1:0] sched_cmd_status;
  output wire [ML_AXIL_DATA_BITS-1:0] sched_reject_count;
  output wire [ML_AXIL_DATA_BITS-1:0] sched_overrun_count;
  output wire [ML_AXIL_DATA_BITS-1:0] sched_stale_count;
  output wire sched_reject_event;
  output wire sched_overrun_event;
  output wire sched_pass_start;
  input wire sched_hold;
  output wire sched_weil_busy;
  output wire sched_entry_late_event;
  output wire eng_slot_start;
  output wire [ML_CHANNEL_BITS-1:0] eng_channel;
  output wire [ML_INDEX_BITS-1:0] eng_block;
  output wire [ML_GENERATION_BITS-1:0] eng_generation;
  output wire eng_activate;
  output wire eng_pending;
  output wire eng_replaced;
  output wire eng_overrun;
  output wire eng_load_valid;
  output wire [ML_CTX_INDEX_BITS-1:0] eng_load_index;
  output wire [ML_CTX_WORD_BITS-1:0] eng_load_data;
  output wire eng_sample_valid;
  output wire [ML_SAMPLE_BITS-1:0] eng_sample_data;
  output wire [ML_BLOCK_SAMPLE_BITS-1:0] eng_sample_index;
  output wire eng_sample_last;
  input wire eng_drained;
  output wire eng_store_request;
  output wire [ML_CTX_INDEX_BITS-1:0] eng_store_index;
  input wire [ML_CTX_WORD_BITS-1:0] eng_store_data;
  input wire eng_promoted;
  output wire slew_load_valid;
  output wire [ML_CTX_INDEX_BITS-1:0] slew_load_index;
  output wire [ML_CTX_WORD_BITS-1:0] slew_load_data;
  output wire slew_start;
  output wire slew_init;
  output wire [ML_CHANNEL_BITS-1:0] slew_channel;
  output wire [ML_SLEW_BITS-1:0] slew_count;
  output wire [CMD_ARGUMENT_BITS-1:0] slew_args;
  input wire slew_busy;
  input wire slew_done;
  output wire slew_store_request;
  output wire [ML_CTX_INDEX_BITS-1:0] slew_store_index;
  input wire [ML_CTX_WORD_BITS-1:0] slew_store_data;
  output wire chan_event_valid;
  output wire [ML_CHANNEL_BITS-1:0] chan_event_channel;
  output wire [ML_GENERATION_BITS-1:0] chan_event_generation;

  localparam [3:0] WORD_CL = CTX_W_CL[3:0];
  localparam [ML_CTX_ADDR_BITS-1:0] WEIL_BASE = CTX_WEIL_BASE[ML_CTX_ADDR_BITS-1:0];

  // SAMPLE BUFFER
  wire [31:0] sched_buf_word;
  wire        sched_buf_pass_request;
  wire [31:0] sched_buf_pass_block;
  wire        sched_buf_ending;
  wire        sched_buf_drop;
  wire        sched_seq_buffer_read;
  wire [ 7:0] sched_seq_buffer_address;
  wire        sched_seq_pass_accept;
  wire        sched_seq_pass_release;

  ml_sched_buffer u_buffer (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .track_valid             (track_valid),
      .track_sample            (track_sample),
      .track_index             (track_index),
      .sched_seq_buffer_read   (sched_seq_buffer_read),
      .sched_seq_buffer_address(sched_seq_buffer_address),
      .sched_seq_pass_accept   (sched_seq_pass_accept),
      .sched_seq_pass_release  (sched_seq_pass_release),
      .sched_buf_word          (sched_buf_word),
      .sched_buf_pass_request  (sched_buf_pass_request),
      .sched_buf_pass_block    (sched_buf_pass_block),
      .sched_buf_ending        (sched_buf_ending),
      .sched_buf_drop          (sched_buf_drop),
      .sched_overrun_count     (sched_overrun_count),
      .sched_overrun_event     (sched_overrun_event)
  );

  // SEQUENCER
  wire [23:0] sched_chan_active;
  wire [23:0] sched_chan_enabled;
  wire        sched_chan_select_pending;
  wire        sched_chan_select_replaced;
  wire        sched_chan_select_overrun;
  wire        sched_chan_select_activate;
  wire [ 3:0] sched_chan_select_generation;
  wire        sched_seq_activate;
  wire [15:0] sched_seq_pass_tag;
  wire        sched_seq_select;
  wire [ 4:0] sched_seq_select_channel;
  wire        sched_seq_store_done;
  wire [ 4:0] sched_seq_channel;
  wire        sched_seq_in_engine;
  wire        sched_seq_ctx_read;
  wire        sched_seq_ctx_write;
  wire [ 7:0] sched_seq_ctx_address;
  wire        sched_seq_window;
  wire        sched_seq_load_valid;
  wire [ 3:0] sched_seq_load_index;

  ml_sched_seq u_seq (
      .clk                         (clk),
      .rst_n                       (rst_n),
      .sched_hold                  (sched_hold),
      .sched_buf_pass_request      (sched_buf_pass_request),
      .sched_buf_pass_block        (sched_buf_pass_block),
      .sched_buf_ending            (sched_buf_ending),
      .sched_buf_word              (sched_buf_word),
      .sched_seq_pass_accept       (sched_seq_pass_accept),
      .sched_seq_pass_release      (sched_seq_pass_release),
      .sched_seq_buffer_read       (sched_seq_buffer_read),
      .sched_seq_buffer_address    (sched_seq_buffer_address),
      .sched_chan_active           (sched_chan_active),
      .sched_chan_select_pending   (sched_chan_select_pending),
      .sched_chan_select_replaced  (sched_chan_select_replaced),
      .sched_chan_select_overrun   (sched_chan_select_overrun),
      .sched_chan_select_activate  (sched_chan_select_activate),
      .sched_chan_select_generation(sched_chan_select_generation),
      .sched_seq_activate          (sched_seq_activate),
      .sched_seq_pass_tag          (sched_seq_pass_tag),
      .sched_seq_select            (sched_seq_select),
      .sched_seq_select_channel    (sched_seq_select_channel),
      .sched_seq_store_done        (sched_seq_store_done),
      .sched_seq_channel           (sched_seq_channel),
      .sched_seq_in_engine         (sched_seq_in_engine),
      .sched_seq_ctx_read          (sched_seq_ctx_read),
      .sched_seq_ctx_write         (sched_seq_ctx_write),
      .sched_seq_ctx_address       (sched_seq_ctx_address),
      .sched_seq_window            (sched_seq_window),
      .sched_pass_start            (sched_pass_start),
      .eng_slot_start              (eng_slot_start),
      .eng_channel                 (eng_channel),
      .eng_block                   (eng_block),
      .eng_generation              (eng_generation),
      .eng_activate                (eng_activate),
      .eng_pending                 (eng_pending),
      .eng_replaced                (eng_replaced),
      .eng_overrun                 (eng_overrun),
      .eng_load_valid              (sched_seq_load_valid),
      .eng_load_index              (sched_seq_load_index),
      .eng_sample_valid            (eng_sample_valid),
      .eng_sample_data             (eng_sample_data),
      .eng_sample_index            (eng_sample_index),
      .eng_sample_last             (eng_sample_last),
      .eng_drained                 (eng_drained),
      .eng_store_request           (eng_store_request),
      .eng_store_index             (eng_store_index)
  );

  // CHANNELS
  wire        sched_cmd_commit;
  wire [ 4:0] sched_cmd_channel;
  wire [ 3:0] sched_cmd_op;
  wire [15:0] sched_cmd_start_block;
  wire        sched_slew_finish;
  wire [ 4:0] sched_slew_channel;
  wire [ 2:0] sched_chan_state;
  wire [ 3:0] sched_chan_generation;
  wire        sched_chan_tracked;
  wire [31:0] sched_chan_status_word;

  ml_sched_chan u_chan (
      .clk                         (clk),
      .rst_n                       (rst_n),
      .sched_seq_activate          (sched_seq_activate),
      .sched_seq_pass_tag          (sched_seq_pass_tag),
      .sched_seq_select            (sched_seq_select),
      .sched_seq_select_channel    (sched_seq_select_channel),
      .sched_seq_store_done        (sched_seq_store_done),
      .sched_seq_channel           (sched_seq_channel),
      .sched_seq_in_engine         (sched_seq_in_engine),
      .eng_promoted                (eng_promoted),
      .sched_buf_drop              (sched_buf_drop),
      .sched_cmd_commit            (sched_cmd_commit),
      .sched_cmd_channel           (sched_cmd_channel),
      .sched_cmd_op                (sched_cmd_op),
      .sched_cmd_start_block       (sched_cmd_start_block),
      .sched_slew_finish           (sched_slew_finish),
      .sched_slew_channel          (sched_slew_channel),
      .status_channel              (status_channel),
      .sched_chan_active           (sched_chan_active),
      .sched_chan_enabled          (sched_chan_enabled),
      .sched_chan_select_pending   (sched_chan_select_pending),
      .sched_chan_select_replaced  (sched_chan_select_replaced),
      .sched_chan_select_overrun   (sched_chan_select_overrun),
      .sched_chan_select_activate  (sched_chan_select_activate),
      .sched_chan_select_generation(sched_chan_select_generation),
      .sched_chan_state            (sched_chan_state),
      .sched_chan_generation       (sched_chan_generation),
      .sched_chan_tracked          (sched_chan_tracked),
      .status_word                 (sched_chan_status_word),
      .chan_event_valid            (chan_event_valid),
      .chan_event_channel          (chan_event_channel),
      .chan_event_generation       (chan_event_generation)
  );

  // COMMAND QUEUE
  wire         sched_queue_valid;
  wire [115:0] sched_queue_head;
  wire         sched_cmd_pop;

  ml_sched_queue u_queue (
      .clk              (clk),
      .rst_n            (rst_n),
      .host_cmd_valid   (host_cmd_valid),
      .host_cmd_ready   (host_cmd_ready),
      .host_cmd_data    (host_cmd_data),
      .loop_cmd_valid   (loop_cmd_valid),
      .loop_cmd_ready   (loop_cmd_ready),
      .loop_cmd_data    (loop_cmd_data),
      .sched_cmd_pop    (sched_cmd_pop),
      .sched_queue_valid(sched_queue_valid),
      .sched_queue_head (sched_queue_head)
  );

  // COMMAND PROCESSOR
  wire [  1:0] sched_slew_state;
  wire         sched_cmd_slew_begin;
  wire         sched_cmd_cl;
  wire         sched_cmd_overlay;
  wire         sched_slew_cl_busy;
  wire         sched_cmd_inflight;
  wire         sched_cmd_ctx_read;
  wire         sched_cmd_ctx_write;
  wire [  7:0] sched_cmd_ctx_address;
  wire [127:0] sched_cmd_ctx_write_data;
  reg  [127:0] sched_ctx_data_s2;

  ml_sched_cmd u_cmd (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .sched_queue_valid       (sched_queue_valid),
      .sched_queue_head        (sched_queue_head),
      .sched_cmd_pop           (sched_cmd_pop),
      .profile_bus             (profile_bus),
      .sched_chan_state        (sched_chan_state),
      .sched_chan_generation   (sched_chan_generation),
      .sched_chan_tracked      (sched_chan_tracked),
      .sched_chan_enabled      (sched_chan_enabled),
      .sched_cmd_commit        (sched_cmd_commit),
      .sched_cmd_channel       (sched_cmd_channel),
      .sched_cmd_op            (sched_cmd_op),
      .sched_cmd_start_block   (sched_cmd_start_block),
      .sched_seq_window        (sched_seq_window),
      .sched_slew_state        (sched_slew_state),
      .slew_busy               (slew_busy),
      .sched_slew_cl_busy      (sched_slew_cl_busy),
      .sched_cmd_slew_begin    (sched_cmd_slew_begin),
      .sched_cmd_cl            (sched_cmd_cl),
      .sched_cmd_overlay       (sched_cmd_overlay),
      .sched_cmd_inflight      (sched_cmd_inflight),
      .sched_cmd_ctx_read      (sched_cmd_ctx_read),
      .sched_cmd_ctx_write     (sched_cmd_ctx_write),
      .sched_cmd_ctx_address   (sched_cmd_ctx_address),
      .sched_cmd_ctx_write_data(sched_cmd_ctx_write_data),
      .sched_ctx_data_s2       (sched_ctx_data_s2),
      .slew_load_valid         (slew_load_valid),
      .slew_load_index         (slew_load_index),
      .slew_start              (slew_start),
      .slew_init               (slew_init),
      .slew_channel            (slew_channel),
      .slew_count              (slew_count),
      .slew_args               (slew_args),
      .host_result_valid       (host_result_valid),
      .host_result_data        (host_result_data),
      .loop_result_valid       (loop_result_valid),
      .loop_result_data        (loop_result_data),
      .sched_cmd_status        (sched_cmd_status),
      .sched_reject_count      (sched_reject_count),
      .sched_stale_count       (sched_stale_count),
      .sched_reject_event      (sched_reject_event),
      .sched_weil_busy         (sched_weil_busy)
  );

  // SLEW ENGINE CONTROL
  wire         sched_slew_ctx_write;
  wire [  7:0] sched_slew_ctx_address;

  wire         sched_cl_load_valid;
  wire [127:0] sched_cl_load_data;
  wire [  2:0] sched_cl_status;

  ml_sched_slew u_slew (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .sched_cmd_slew_begin  (sched_cmd_slew_begin),
      .sched_cmd_cl          (sched_cmd_cl),
      .sched_cmd_overlay     (sched_cmd_overlay),
      .sched_cmd_channel     (sched_cmd_channel),
      .sched_cmd_generation  (sched_chan_generation),
      .sched_cmd_cl_epoch    (sched_queue_head[CMD_DATA_LSB+CL_EPOCH_LSB+:ML_BLOCK_TAG_BITS]),
      .sched_cmd_inflight    (sched_cmd_inflight),
      .sched_seq_window      (sched_seq_window),
      .slew_start            (slew_start),
      .slew_done             (slew_done),
      .slew_store_data       (slew_store_data),
      .sched_slew_state      (sched_slew_state),
      .slew_store_request    (slew_store_request),
      .slew_store_index      (slew_store_index),
      .sched_slew_ctx_write  (sched_slew_ctx_write),
      .sched_slew_ctx_address(sched_slew_ctx_address),
      .sched_slew_finish     (sched_slew_finish),
      .sched_slew_channel    (sched_slew_channel),
      .eng_slot_start        (eng_slot_start),
      .eng_channel           (eng_channel),
      .eng_generation        (eng_generation),
      .eng_store_request     (eng_store_request),
      .eng_store_index       (eng_store_index),
      .eng_store_data        (eng_store_data),
      .chan_event_valid      (chan_event_valid),
      .chan_event_channel    (chan_event_channel),
      .status_channel        (status_channel),
      .sched_slew_cl_busy    (sched_slew_cl_busy),
      .sched_cl_load_valid   (sched_cl_load_valid),
      .sched_cl_load_data    (sched_cl_load_data),
      .sched_cl_status       (sched_cl_status),
      .sched_entry_late_event(sched_entry_late_event)
  );

  // The CL entry uses the free load cycle after the slot start.
  assign eng_load_valid = sched_seq_load_valid || sched_cl_load_valid;
  assign eng_load_index = sched_cl_load_valid ? WORD_CL : sched_seq_load_index;
  assign status_word = sched_chan_status_word |
      {{(32 - CL_STATUS_LSB - CL_STATE_BITS) {1'b0}}, sched_cl_status, {CL_STATUS_LSB{1'b0}}};

  // CONTEXT ARBITER
  // The engine always wins. The slew write-back and the commands only
  // start inside the sequencer window, so they never meet the engine.
  wire sched_ctx_engine = sched_seq_ctx_read || sched_seq_ctx_write;
  wire sched_ctx_enable = sched_ctx_engine || sched_slew_ctx_write || sched_cmd_ctx_read ||
      sched_cmd_ctx_write;
  reg sched_ctx_write;
  reg [ML_CTX_ADDR_BITS-1:0] sched_ctx_address;
  reg [ML_CTX_WORD_BITS-1:0] sched_ctx_write_data;

  always @(*) begin
    if (sched_ctx_engine) begin
      sched_ctx_write = sched_seq_ctx_write;
      sched_ctx_address = sched_seq_ctx_address;
      sched_ctx_write_data = eng_store_data;
    end else if (sched_slew_ctx_write) begin
      sched_ctx_write = 1'b1;
      sched_ctx_address = sched_slew_ctx_address;
      sched_ctx_write_data = slew_store_data;
    end else begin
      sched_ctx_write = sched_cmd_ctx_write;
      sched_ctx_address = sched_cmd_ctx_address;
      sched_ctx_write_data = sched_cmd_ctx_write_data;
    end
  end

  // CONTEXT SRAM
  wire [ML_CTX_WORD_BITS-1:0] sched_ctx_read_data;
  reg                         sched_ctx_read_s1;

  ml_ram_sp #(
      .WIDTH(ML_CTX_WORD_BITS),
      .DEPTH(ML_CTX_DEPTH)
  ) u_context_ram (
      .clk           (clk),
      .ram_enable    (sched_ctx_enable),
      .ram_write     (sched_ctx_write),
      .ram_address   (sched_ctx_address),
      .ram_write_data(sched_ctx_write_data),
      .ram_read_data (sched_ctx_read_data)
  );

  // WEIL LANE LOAD
  // A sequencer read of words 240 to 245 is the Weil lane load of the slot's
  // channel. Its lane c mod 4 is moved to bits 31:0 as the word is registered,
  // so no lane select sits between the register and the engine.
  reg sched_weil_read_s1;
  wire sched_weil_read = sched_seq_ctx_read && sched_seq_ctx_address >= WEIL_BASE;
  wire [ML_CTX_LANE_BITS-1:0] sched_weil_lane =
      sched_ctx_read_data[ML_CTX_LANE_BITS*eng_channel[1:0]+:ML_CTX_LANE_BITS];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sched_ctx_read_s1 <= 1'b0;
    end else begin
      sched_ctx_read_s1 <= sched_ctx_enable && !sched_ctx_write;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sched_weil_read_s1 <= 1'b0;
    end else begin
      sched_weil_read_s1 <= sched_weil_read;
    end
  end

  always @(posedge clk) begin
    if (sched_ctx_read_s1) begin
      sched_ctx_data_s2 <= sched_weil_read_s1 ? {
        {(ML_CTX_WORD_BITS - ML_CTX_LANE_BITS) {1'b0}}, sched_weil_lane
      } : sched_ctx_read_data;
    end
  end

  assign eng_load_data  = sched_cl_load_valid ? sched_cl_load_data : sched_ctx_data_s2;
  assign slew_load_data = sched_ctx_data_s2;

endmodule
