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
  `include "ml_ctx.vh"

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
  // write words 0 to 2 and the Weil lane words 240 to 245, the engine and the
  // slew engine words 3 to 9.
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
    cmd_ctx_write |-> (int'(write_word) < ML_CTX_CONFIG_WORDS && int'(write_channel) < ML_CHANNELS) ||
        (int'(ctx_address) >= CTX_WEIL_BASE && int'(ctx_address) < CTX_WEIL_BASE + ML_CHANNELS / 4));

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

  // COVER POINTS
  cover_sched_host_backpressure :
  cover property (@(posedge clk) disable iff (!rst_n) host_cmd_valid && !host_cmd_ready);

  // The host port is never ready in a cycle that takes a loop command.
  cover_sched_both_offered :
  cover property (@(posedge clk) disable iff (!rst_n)
      host_cmd_valid && loop_cmd_valid && loop_cmd_ready);

  cover_sched_hold :
  cover property (@(posedge clk) disable iff (!rst_n) sched_hold);

  cover_sched_slew_store :
  cover property (@(posedge clk) disable iff (!rst_n) slew_ctx_write);

  cover_sched_buffer_both_full :
  cover property (@(posedge clk) disable iff (!rst_n) &buffer_full);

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

// Commands answered in the order they were accepted, each exactly once.
module ml_sched_order_checker (
    input logic         clk,
    input logic         rst_n,
    input logic         host_cmd_valid,
    input logic         host_cmd_ready,
    input logic [115:0] host_cmd_data,
    input logic         loop_cmd_valid,
    input logic         loop_cmd_ready,
    input logic [115:0] loop_cmd_data,
    input logic         host_result_valid,
    input logic [ 44:0] host_result_data,
    input logic         loop_result_valid,
    input logic [ 44:0] loop_result_data,
    input logic         cmd_pop,
    input logic         window,
    input logic [  1:0] slew_state,
    input logic [  2:0] queue_count
);

  `include "ml_sizes.vh"
  `include "ml_cmd.vh"
  `include "ml_sched.vh"

  // Open cycles have the window open and no slew store. The head needs two
  // cycles to be read, one open cycle to start, ten window cycles for the
  // loads of INIT, SLEW or CL_PHASE and three cycles to finish.
  localparam int COMMAND_OPEN_CYCLES = 17;
  localparam int PENDING_MAX = CMD_QUEUE_HOST + CMD_QUEUE_LOOP + 1;

  logic host_taken;
  logic loop_taken;
  logic result;
  logic [9:0] accepted_fields;
  logic [9:0] result_fields;
  logic [9:0] pending[8];
  logic [2:0] pending_head;
  int pending_count;
  int since_reset;
  int head_wait;

  assign host_taken = host_cmd_valid && host_cmd_ready;
  assign loop_taken = loop_cmd_valid && loop_cmd_ready;
  assign result = host_result_valid || loop_result_valid;
  assign accepted_fields = loop_taken ?
      {1'b1, loop_cmd_data[CMD_OP_LSB+:CMD_OP_BITS], loop_cmd_data[CMD_CHANNEL_LSB+:ML_CHANNEL_BITS]} :
      {1'b0, host_cmd_data[CMD_OP_LSB+:CMD_OP_BITS], host_cmd_data[CMD_CHANNEL_LSB+:ML_CHANNEL_BITS]};
  assign result_fields = host_result_valid ?
      {1'b0, host_result_data[RESULT_OP_LSB+:CMD_OP_BITS],
       host_result_data[RESULT_CHANNEL_LSB+:ML_CHANNEL_BITS]} :
      {1'b1, loop_result_data[RESULT_OP_LSB+:CMD_OP_BITS],
       loop_result_data[RESULT_CHANNEL_LSB+:ML_CHANNEL_BITS]};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_head <= '0;
      pending_count <= 0;
      since_reset <= 0;
      head_wait <= 0;
    end else begin
      if (host_taken || loop_taken) begin
        pending[3'(pending_head+3'(pending_count))] <= accepted_fields;
      end
      if (result && pending_count != 0) pending_head <= pending_head + 3'd1;
      pending_count <= pending_count + int'(host_taken || loop_taken) -
          int'(result && pending_count != 0);
      if (since_reset < ML_GEN_CLEAR_CYCLES) since_reset <= since_reset + 1;
      if (cmd_pop || queue_count == 0 || since_reset < ML_GEN_CLEAR_CYCLES) head_wait <= 0;
      else if (window && slew_state != SLEWC_STORE) head_wait <= head_wait + 1;
    end
  end

  one_command_accepted :
  assert property (@(posedge clk) disable iff (!rst_n) !(host_taken && loop_taken));

  one_result :
  assert property (@(posedge clk) disable iff (!rst_n) !(host_result_valid && loop_result_valid));

  result_for_command :
  assert property (@(posedge clk) disable iff (!rst_n) result |-> pending_count != 0);

  result_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    result && pending_count != 0 |-> result_fields == pending[pending_head]);

  pending_limit :
  assert property (@(posedge clk) disable iff (!rst_n) pending_count <= PENDING_MAX);

  no_result_after_reset :
  assert property (@(posedge clk) disable iff (!rst_n)
    since_reset < ML_GEN_CLEAR_CYCLES |-> !cmd_pop && !result);

  head_progress :
  assert property (@(posedge clk) disable iff (!rst_n) head_wait < COMMAND_OPEN_CYCLES);

endmodule

bind ml_sched ml_sched_order_checker u_ml_sched_order_checker (
    .clk              (clk),
    .rst_n            (rst_n),
    .host_cmd_valid   (host_cmd_valid),
    .host_cmd_ready   (host_cmd_ready),
    .host_cmd_data    (host_cmd_data),
    .loop_cmd_valid   (loop_cmd_valid),
    .loop_cmd_ready   (loop_cmd_ready),
    .loop_cmd_data    (loop_cmd_data),
    .host_result_valid(host_result_valid),
    .host_result_data (host_result_data),
    .loop_result_valid(loop_result_valid),
    .loop_result_data (loop_result_data),
    .cmd_pop          (sched_cmd_pop),
    .window           (sched_seq_window),
    .slew_state       (sched_slew_state),
    .queue_count      (u_queue.sched_queue_count)
);

// The CL entry stays with the slew engine until it is installed, late or discarded.
module ml_sched_cl_checker (
    input logic         clk,
    input logic         rst_n,
    input logic         sched_cmd_slew_begin,
    input logic         sched_cmd_cl,
    input logic [  4:0] sched_cmd_channel,
    input logic [  3:0] sched_cmd_generation,
    input logic [ 15:0] sched_cmd_cl_epoch,
    input logic         slew_store_request,
    input logic [  3:0] slew_store_index,
    input logic [127:0] slew_store_data,
    input logic [  1:0] sched_slew_state,
    input logic         sched_slew_ctx_write,
    input logic         eng_slot_start,
    input logic [  4:0] eng_channel,
    input logic [  3:0] eng_generation,
    input logic         eng_store_request,
    input logic [  3:0] eng_store_index,
    input logic [127:0] eng_store_data,
    input logic         chan_event_valid,
    input logic [  4:0] chan_event_channel,
    input logic         sched_slew_cl_busy,
    input logic         sched_cl_load_valid,
    input logic [127:0] sched_cl_load_data,
    input logic         sched_cmd_overlay,
    input logic         sched_entry_late_event
);

  `include "ml_sizes.vh"
  `include "ml_ctx.vh"
  `include "ml_sched.vh"

  localparam logic [3:0] WORD_CODE = 4'(CTX_W_CODE);
  localparam logic [3:0] WORD_EPOCH = 4'(CTX_W_ACC2);

  // MODEL OF THE ENTRY
  logic computing;
  logic owned;
  logic ready;
  logic code_pending;
  logic snoop_pending;
  logic slot_pending;
  logic captured_q;
  logic [4:0] tag_channel;
  logic [3:0] tag_generation;
  logic [15:0] tag_epoch;
  logic [ML_LFSR_BITS-1:0] tag_lfsr;
  logic [CTX_COUNT0_BITS-1:0] tag_count;
  logic tag_overlay;
  logic [10:0] tag_state1;
  logic tag_slot;
  logic discard;
  logic installed;
  logic late;
  logic [15:0] stored_age;
  logic [127:0] expected_word;

  assign tag_slot = eng_channel == tag_channel && eng_generation == tag_generation;
  assign discard = chan_event_valid && chan_event_channel == tag_channel;
  assign stored_age = eng_store_data[CTX_EPOCH_COUNT_LSB+:16] - tag_epoch;
  assign installed = snoop_pending && eng_store_data[CTX_FLAG_CL_BIT];
  assign late = snoop_pending && !eng_store_data[CTX_FLAG_CL_BIT] && stored_age != 16'd0 &&
      !stored_age[15];

  always_comb begin
    expected_word = '0;
    expected_word[CL_WORD_STATE_LSB+:ML_LFSR_BITS] = tag_lfsr;
    expected_word[CL_WORD_COUNT_LSB+:CTX_COUNT0_BITS] = tag_count;
    expected_word[CL_WORD_EPOCH_LSB+:16] = tag_epoch;
    expected_word[CL_WORD_STATE1_LSB+:11] = tag_state1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      computing <= 1'b0;
      owned <= 1'b0;
      ready <= 1'b0;
      code_pending <= 1'b0;
      snoop_pending <= 1'b0;
      slot_pending <= 1'b0;
      captured_q <= 1'b0;
      tag_channel <= '0;
      tag_generation <= '0;
      tag_epoch <= '0;
      tag_lfsr <= '0;
      tag_count <= '0;
      tag_overlay <= 1'b0;
      tag_state1 <= '0;
    end else begin
      code_pending <= slew_store_request && computing && slew_store_index == WORD_CODE;
      snoop_pending <= eng_store_request && eng_store_index == WORD_EPOCH && owned && tag_slot;
      slot_pending <= eng_slot_start && ready && tag_slot;
      captured_q <= code_pending;
      if (sched_cmd_slew_begin && sched_cmd_cl) begin
        computing <= 1'b1;
        owned <= 1'b1;
        ready <= 1'b0;
        tag_channel <= sched_cmd_channel;
        tag_generation <= sched_cmd_generation;
        tag_epoch <= sched_cmd_cl_epoch;
        tag_overlay <= sched_cmd_overlay;
      end else begin
        if (code_pending) computing <= 1'b0;
        if (owned && (discard || late || (installed && ready))) begin
          owned <= 1'b0;
          ready <= 1'b0;
        end else if (code_pending && owned) begin
          ready <= 1'b1;
        end
      end
      if (code_pending) begin
        tag_lfsr   <= slew_store_data[CTX_LFSR0_LSB+:ML_LFSR_BITS];
        tag_count  <= slew_store_data[CTX_COUNT0_LSB+:CTX_COUNT0_BITS];
        tag_state1 <= tag_overlay ? slew_store_data[CTX_OVERLAY1_LSB+:11] : 11'd0;
      end
    end
  end

  cl_run_writes_nothing :
  assert property (@(posedge clk) disable iff (!rst_n) !(computing && sched_slew_ctx_write));

  cl_slew_free_after_state :
  assert property (@(posedge clk) disable iff (!rst_n)
    captured_q |-> sched_slew_state == SLEWC_IDLE);

  cl_entry_delivered_owned :
  assert property (@(posedge clk) disable iff (!rst_n)
    sched_cl_load_valid |-> slot_pending && ready);

  cl_entry_unchanged :
  assert property (@(posedge clk) disable iff (!rst_n)
    sched_cl_load_valid |-> sched_cl_load_data == expected_word);

  cl_entry_busy :
  assert property (@(posedge clk) disable iff (!rst_n) owned |-> sched_slew_cl_busy);

  // One late pulse for every late report, CL or overlay
  logic late_report;
  assign late_report = owned && late && !(sched_cmd_slew_begin && sched_cmd_cl) && !discard &&
      !(installed && ready);

  entry_late_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) ##1 sched_entry_late_event == $past(
      late_report
  ));

endmodule

bind ml_sched_slew ml_sched_cl_checker u_ml_sched_cl_checker (.*);

// Every active channel consumes each kept sample once and in order.
module ml_sched_stream_checker (
    input logic        clk,
    input logic        rst_n,
    input logic        track_valid,
    input logic [ 7:0] track_sample,
    input logic [31:0] track_index,
    input logic        buffer_drop,
    input logic        buffer_write,
    input logic [ 7:0] buffer_write_address,
    input logic        buffer_read,
    input logic [ 7:0] buffer_read_address,
    input logic        pass_accept,
    input logic        pass_release,
    input logic [31:0] pass_request_block,
    input logic        pass_activate,
    input logic        seq_select,
    input logic [ 4:0] seq_select_channel,
    input logic        eng_slot_start,
    input logic [ 4:0] eng_channel,
    input logic [31:0] eng_block,
    input logic        eng_activate,
    input logic        eng_overrun,
    input logic        eng_sample_valid,
    input logic [ 7:0] eng_sample_data,
    input logic [ 8:0] eng_sample_index,
    input logic        eng_store_request,
    input logic        store_done,
    input logic [23:0] chan_active,
    input logic [71:0] chan_states,
    input logic        cmd_commit,
    input logic [ 3:0] cmd_op,
    input logic [ 4:0] cmd_channel,
    input logic [15:0] cmd_start_block
);

  `include "ml_sizes.vh"
  `include "ml_cmd.vh"

  localparam int BLOCK_BITS = ML_BLOCK_SAMPLE_BITS;
  localparam int HALF_BIT = ML_BUFFER_ADDR_BITS - 1;

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // BUFFER MODEL
  // A block whose first sample finds its half free is kept and its samples
  // are copied here. It holds the half until the end of its pass. Kept
  // blocks wait in order for their pass.
  logic [7:0] shadow[2][ML_BLOCK_SAMPLES];
  logic [31:0] shadow_block[2];
  logic [1:0] half_held;
  logic receiving;
  logic receiving_half;
  logic [31:0] receiving_block;
  logic [31:0] pass_queue[$];
  logic pass_running;
  logic [31:0] pass_block;
  logic first_sample;
  logic keep;
  logic sample_half;
  logic [31:0] sample_block;
  logic receive_end;

  assign first_sample = track_valid && track_index[BLOCK_BITS-1:0] == '0;
  assign sample_half = track_index[BLOCK_BITS];
  assign sample_block = track_index >> BLOCK_BITS;
  assign keep = first_sample && !half_held[sample_half];
  assign receive_end = buffer_write && receiving &&
      buffer_write_address == {receiving_half, {HALF_BIT{1'b1}}};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      half_held <= '0;
      receiving <= 1'b0;
      pass_running <= 1'b0;
      pass_queue.delete();
    end else begin
      if (pass_release) half_held[pass_block[0]] <= 1'b0;
      if (keep) half_held[sample_half] <= 1'b1;
      if (keep) begin
        receiving <= 1'b1;
        receiving_half <= sample_half;
        receiving_block <= sample_block;
        shadow_block[sample_half] <= sample_block;
      end else if (receive_end) begin
        receiving <= 1'b0;
      end
      if (track_valid && (keep || (receiving && !first_sample))) begin
        shadow[sample_half][track_index[BLOCK_BITS-1:0]] <= track_sample;
      end
      if (pass_accept && pass_queue.size() != 0) void'(pass_queue.pop_front());
      if (keep) pass_queue.push_back(sample_block);
      if (pass_accept) begin
        pass_running <= 1'b1;
        pass_block   <= pass_request_block;
      end else if (pass_release) begin
        pass_running <= 1'b0;
      end
    end
  end

  // CHANNEL MODEL
  // A channel runs from its first slot after becoming active until it leaves
  // the active state. A drop while a channel is active is owed to its next
  // slot.
  logic [ML_CHANNELS-1:0] run;
  logic [ML_CHANNELS-1:0] running;
  logic [ML_CHANNELS-1:0] slot_in_pass;
  logic [ML_CHANNELS-1:0] owed;
  logic [ML_CHANNELS-1:0] start_checked;
  logic [ML_CHANNELS-1:0] start_expected;
  logic [15:0] start_block[ML_CHANNELS];
  logic slot_owed;
  logic slot_open;
  logic [BLOCK_BITS:0] slot_samples;

  assign running = run & chan_active;

  function automatic logic start_reached(input logic [15:0] tag, input logic [15:0] start);
    logic [15:0] distance;
    distance = tag - start;
    return !distance[15];
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run <= '0;
      slot_in_pass <= '0;
      owed <= '0;
      start_checked <= '0;
      slot_owed <= 1'b0;
      slot_open <= 1'b0;
      slot_samples <= '0;
    end else begin
      if (seq_select) slot_owed <= owed[seq_select_channel];
      for (int channel = 0; channel < ML_CHANNELS; channel++) begin
        if (!chan_active[channel]) run[channel] <= 1'b0;
        else if (eng_slot_start && int'(eng_channel) == channel) run[channel] <= 1'b1;
        if (pass_accept) slot_in_pass[channel] <= 1'b0;
        else if (eng_slot_start && int'(eng_channel) == channel) slot_in_pass[channel] <= 1'b1;
        if (buffer_drop && chan_active[channel]) owed[channel] <= 1'b1;
        else if (!chan_active[channel] || (seq_select && int'(seq_select_channel) == channel))
          owed[channel] <= 1'b0;
        if (cmd_commit && cmd_op == CMD_START && int'(cmd_channel) == channel)
          start_block[channel] <= cmd_start_block;
        start_checked[channel] <= pass_activate &&
            chan_states[RUN_STATE_BITS*channel+:RUN_STATE_BITS] == RUN_READY &&
            !(cmd_commit && int'(cmd_channel) == channel);
        start_expected[channel] <= start_reached(16'(pass_block), start_block[channel]);
      end
      if (eng_slot_start) begin
        slot_open <= 1'b1;
        slot_samples <= '0;
      end else begin
        if (eng_sample_valid) slot_samples <= slot_samples + 1'b1;
        if (store_done) slot_open <= 1'b0;
      end
    end
  end

  // PROPERTIES
  stream_sample_value :
  assert property (eng_sample_valid |->
      shadow_block[pass_block[0]] == eng_block &&
      eng_sample_data == shadow[pass_block[0]][eng_sample_index]);

  stream_drop_when_held :
  assert property (first_sample |-> buffer_drop == half_held[sample_half]);

  stream_write_receiving_half :
  assert property (buffer_write |-> receiving && buffer_write_address[HALF_BIT] == receiving_half);

  stream_write_not_pass_half :
  assert property (buffer_write |->
      !(pass_running && buffer_write_address[HALF_BIT] == pass_block[0]));

  stream_read_pass_half :
  assert property (buffer_read |-> pass_running && buffer_read_address[HALF_BIT] == pass_block[0]);

  stream_read_not_written :
  assert property (buffer_read |-> !(receiving && buffer_read_address[HALF_BIT] == receiving_half));

  stream_pass_in_order :
  assert property (pass_accept |->
      pass_queue.size() != 0 && pass_request_block == pass_queue[0] &&
      !(receiving && receiving_block == pass_queue[0]));

  stream_pass_release_once :
  assert property (pass_release |-> pass_running);

  stream_slot_in_running_pass :
  assert property (eng_slot_start |-> pass_running && !slot_open);

  stream_slot_block :
  assert property (eng_sample_valid |->
      slot_open && eng_block == pass_block && {1'b0, eng_sample_index} == slot_samples);

  stream_slot_complete :
  assert property (eng_store_request |-> int'(slot_samples) == ML_BLOCK_SAMPLES);

  stream_slot_active :
  assert property (eng_slot_start |-> chan_active[eng_channel]);

  stream_slot_once :
  assert property (eng_slot_start |-> !slot_in_pass[eng_channel]);

  stream_slot_every_pass :
  assert property (pass_accept |-> (running & ~slot_in_pass) == '0);

  stream_slot_activate_flag :
  assert property (eng_slot_start |-> eng_activate == !running[eng_channel]);

  stream_slot_overrun_flag :
  assert property (eng_slot_start && slot_owed |-> eng_overrun);

  stream_activation_start :
  assert property ((start_checked & (chan_active ^ start_expected)) == '0);

  stream_activation_at_pass :
  assert property ((chan_active & ~$past(chan_active)) != '0 |-> $past(pass_activate));

endmodule

bind ml_sched ml_sched_stream_checker u_ml_sched_stream_checker (
    .clk                 (clk),
    .rst_n               (rst_n),
    .track_valid         (track_valid),
    .track_sample        (track_sample),
    .track_index         (track_index),
    .buffer_drop         (sched_buf_drop),
    .buffer_write        (u_buffer.sched_buf_write),
    .buffer_write_address(u_buffer.sched_buf_write_address),
    .buffer_read         (sched_seq_buffer_read),
    .buffer_read_address (sched_seq_buffer_address),
    .pass_accept         (sched_seq_pass_accept),
    .pass_release        (sched_seq_pass_release),
    .pass_request_block  (sched_buf_pass_block),
    .pass_activate       (sched_seq_activate),
    .seq_select          (sched_seq_select),
    .seq_select_channel  (sched_seq_select_channel),
    .eng_slot_start      (eng_slot_start),
    .eng_channel         (eng_channel),
    .eng_block           (eng_block),
    .eng_activate        (eng_activate),
    .eng_overrun         (eng_overrun),
    .eng_sample_valid    (eng_sample_valid),
    .eng_sample_data     (eng_sample_data),
    .eng_sample_index    (eng_sample_index),
    .eng_store_request   (eng_store_request),
    .store_done          (sched_seq_store_done),
    .chan_active         (sched_chan_active),
    .chan_states         (u_chan.sched_chan_states),
    .cmd_commit          (sched_cmd_commit),
    .cmd_op              (sched_cmd_op),
    .cmd_channel         (sched_cmd_channel),
    .cmd_start_block     (sched_cmd_start_block)
);
