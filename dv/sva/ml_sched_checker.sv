// Invariants of ml_sched, bound into every instance.
module ml_sched_checker (
    input logic         clk,
    input logic         rst_n,
    input logic         host_cmd_valid,
    input logic         host_cmd_ready,
    input logic [115:0] host_cmd_data,
    input logic         loop_cmd_valid,
    input logic         loop_cmd_ready,
    input logic [115:0] loop_cmd_data,
    input logic [  2:0] queue_count,
    input logic [  2:0] queue_host_count,
    input logic [  1:0] queue_loop_count,
    input logic         sched_pass_start,
    input logic         sched_hold,
    input logic         eng_slot_start,
    input logic [  4:0] eng_channel,
    input logic         eng_sample_valid,
    input logic [  8:0] eng_sample_index,
    input logic         eng_sample_last,
    input logic         eng_store_request,
    input logic [  3:0] eng_store_index,
    input logic         seq_pass_release,
    input logic         seq_in_engine,
    input logic [  4:0] seq_channel,
    input logic         seq_ctx_read,
    input logic         seq_ctx_write,
    input logic         slew_ctx_write,
    input logic [  4:0] slew_owner,
    input logic         cmd_ctx_read,
    input logic         cmd_ctx_write,
    input logic         ctx_write,
    input logic [  7:0] ctx_address,
    input logic         buffer_read,
    input logic         buffer_pending,
    input logic         buffer_write,
    input logic [  7:0] buffer_write_address,
    input logic [  1:0] buffer_full,
    input logic         buffer_store_last_lane,
    input logic         cmd_commit,
    input logic         chan_event_valid
);

  `include "ml_sizes.vh"
  `include "ml_cmd.vh"

  // RESET HOLD
  // No command executes and no generation event leaves while ml_loop and
  // ml_sym clear their generations after reset.
  int since_reset;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) since_reset <= 0;
    else if (since_reset < ML_GEN_CLEAR_CYCLES) since_reset <= since_reset + 1;
  end

  no_command_after_reset :
  assert property (@(posedge clk) disable iff (!rst_n)
    since_reset < ML_GEN_CLEAR_CYCLES |-> !cmd_commit);

  no_event_after_reset :
  assert property (@(posedge clk) disable iff (!rst_n)
    since_reset < ML_GEN_CLEAR_CYCLES |-> !chan_event_valid);

  // HANDSHAKES
  host_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    host_cmd_valid && !host_cmd_ready |=> host_cmd_valid && $stable(
      host_cmd_data
  ));

  loop_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    loop_cmd_valid && !loop_cmd_ready |=> loop_cmd_valid && $stable(
      loop_cmd_data
  ));

  // QUEUE
  queue_host_limit :
  assert property (@(posedge clk) disable iff (!rst_n) int'(queue_host_count) <= CMD_QUEUE_HOST);

  queue_loop_limit :
  assert property (@(posedge clk) disable iff (!rst_n) int'(queue_loop_count) <= CMD_QUEUE_LOOP);

  queue_count_sum :
  assert property (@(posedge clk) disable iff (!rst_n)
    queue_count == queue_host_count + queue_loop_count);

  // CONTEXT PORT
  // One requester a cycle, and each word has one writer at a time: commands
  // write words 0 to 2, the engine and the slew engine words 3 to 9.
  logic [4:0] write_channel;
  logic [3:0] write_word;
  assign write_channel = 5'(ctx_address / ML_CTX_WORDS);
  assign write_word = 4'(ctx_address % ML_CTX_WORDS);

  context_one_requester :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {seq_ctx_read || seq_ctx_write, slew_ctx_write, cmd_ctx_read || cmd_ctx_write}
  ));

  command_writes_config :
  assert property (@(posedge clk) disable iff (!rst_n)
    cmd_ctx_write |-> int'(write_word) < ML_CTX_CONFIG_WORDS && int'(write_channel) < ML_CHANNELS);

  engine_writes_own_channel :
  assert property (@(posedge clk) disable iff (!rst_n)
    seq_ctx_write |-> int'(write_word) >= ML_CTX_CONFIG_WORDS && write_channel == seq_channel &&
        seq_in_engine);

  slew_writes_other_channel :
  assert property (@(posedge clk) disable iff (!rst_n)
    slew_ctx_write |-> int'(write_word) >= ML_CTX_CONFIG_WORDS && write_channel == slew_owner &&
        !(seq_in_engine && seq_channel == slew_owner));

  context_write_source :
  assert property (@(posedge clk) disable iff (!rst_n)
    ctx_write |-> seq_ctx_write || slew_ctx_write || cmd_ctx_write);

  // SAMPLE BUFFER
  buffer_write_in_free_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) buffer_write |-> !buffer_read);

  buffer_write_prompt :
  assert property (@(posedge clk) disable iff (!rst_n) buffer_pending && $past(
      buffer_pending
  ) |-> !$past(
      buffer_pending, 2
  ));

  buffer_word_not_lost :
  assert property (@(posedge clk) disable iff (!rst_n) buffer_store_last_lane |-> !buffer_pending);

  buffer_held_half_unchanged :
  assert property (@(posedge clk) disable iff (!rst_n)
    buffer_write |-> !buffer_full[buffer_write_address[ML_BUFFER_ADDR_BITS-1]]);

  // SLOTS
  logic [9:0] expected_index;
  logic in_slot;
  logic [ML_CHANNELS-1:0] pass_channels;
  int overhead;
  logic counting;
  logic held;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expected_index <= '0;
      in_slot <= 1'b0;
      pass_channels <= '0;
      overhead <= 0;
      counting <= 1'b0;
      held <= 1'b0;
    end else begin
      if (sched_pass_start) pass_channels <= '0;
      if (eng_slot_start) begin
        pass_channels[eng_channel] <= 1'b1;
        expected_index <= '0;
        in_slot <= 1'b1;
      end else begin
        if (eng_sample_valid) expected_index <= expected_index + 1'b1;
        if (eng_store_request && int'(eng_store_index) == ML_CTX_WORDS - 1) in_slot <= 1'b0;
      end

      if (eng_slot_start) begin
        overhead <= 1;
        counting <= 1'b1;
        held <= sched_hold;
      end else if (seq_pass_release) begin
        counting <= 1'b0;
      end else if (counting && !eng_sample_valid) begin
        overhead <= overhead + 1;
      end
      if (sched_hold) held <= 1'b1;
    end
  end

  sample_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    eng_sample_valid |-> in_slot && !eng_slot_start && {1'b0, eng_sample_index} == expected_index);

  sample_last_flag :
  assert property (@(posedge clk) disable iff (!rst_n)
    eng_sample_valid |-> eng_sample_last == (int'(eng_sample_index) == ML_BLOCK_SAMPLES - 1));

  store_after_samples :
  assert property (@(posedge clk) disable iff (!rst_n)
    eng_store_request |-> int'(expected_index) == ML_BLOCK_SAMPLES);

  slot_after_store :
  assert property (@(posedge clk) disable iff (!rst_n) eng_slot_start |-> !in_slot);

  one_slot_per_pass :
  assert property (@(posedge clk) disable iff (!rst_n)
    eng_slot_start |-> !pass_channels[eng_channel]);

  // The overhead of a slot runs up to the start of the next slot, or to the
  // end of its last store when the pass ends there. Held slots are exempt.
  slot_overhead :
  assert property (@(posedge clk) disable iff (!rst_n)
    eng_slot_start && counting && !held |-> overhead <= ML_SLOT_OVERHEAD_MAX);

  last_slot_overhead :
  assert property (@(posedge clk) disable iff (!rst_n)
    seq_pass_release && counting && !held |-> overhead + 1 <= ML_SLOT_OVERHEAD_MAX);

  // RESET HOLD COVER
  // The count repeats the cover point for runs without coverage, so a test
  // can require that the hold assertions met a waiting command.
  int hold_waiting_cycles = 0;

  always @(posedge clk) begin
    if (rst_n && since_reset < ML_GEN_CLEAR_CYCLES && queue_count != 0)
      hold_waiting_cycles <= hold_waiting_cycles + 1;
  end

  cover_sched_hold_waiting :
  cover property (@(posedge clk) disable iff (!rst_n)
    since_reset < ML_GEN_CLEAR_CYCLES && queue_count != 0);

endmodule

bind ml_sched ml_sched_checker u_ml_sched_checker (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .host_cmd_valid        (host_cmd_valid),
    .host_cmd_ready        (host_cmd_ready),
    .host_cmd_data         (host_cmd_data),
    .loop_cmd_valid        (loop_cmd_valid),
    .loop_cmd_ready        (loop_cmd_ready),
    .loop_cmd_data         (loop_cmd_data),
    .queue_count           (u_queue.sched_queue_count),
    .queue_host_count      (u_queue.sched_queue_host_count),
    .queue_loop_count      (u_queue.sched_queue_loop_count),
    .sched_pass_start      (sched_pass_start),
    .sched_hold            (sched_hold),
    .eng_slot_start        (eng_slot_start),
    .eng_channel           (eng_channel),
    .eng_sample_valid      (eng_sample_valid),
    .eng_sample_index      (eng_sample_index),
    .eng_sample_last       (eng_sample_last),
    .eng_store_request     (eng_store_request),
    .eng_store_index       (eng_store_index),
    .seq_pass_release      (sched_seq_pass_release),
    .seq_in_engine         (sched_seq_in_engine),
    .seq_channel           (sched_seq_channel),
    .seq_ctx_read          (sched_seq_ctx_read),
    .seq_ctx_write         (sched_seq_ctx_write),
    .slew_ctx_write        (sched_slew_ctx_write),
    .slew_owner            (sched_slew_channel),
    .cmd_ctx_read          (sched_cmd_ctx_read),
    .cmd_ctx_write         (sched_cmd_ctx_write),
    .ctx_write             (sched_ctx_write),
    .ctx_address           (sched_ctx_address),
    .buffer_read           (sched_seq_buffer_read),
    .buffer_pending        (u_buffer.sched_buf_pending),
    .buffer_write          (u_buffer.sched_buf_write),
    .buffer_write_address  (u_buffer.sched_buf_write_address),
    .buffer_full           (u_buffer.sched_buf_full),
    .buffer_store_last_lane(u_buffer.sched_buf_store && u_buffer.sched_buf_lane == 2'd3),
    .cmd_commit            (sched_cmd_commit),
    .chan_event_valid      (chan_event_valid)
);
