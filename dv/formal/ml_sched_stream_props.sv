module ml_sched_stream_props (
    input wire clk,
    input wire rst_n,
    input wire track_valid,
    input wire [7:0] track_sample,
    input wire [31:0] track_index,
    input wire sched_hold,
    input wire eng_drained,
    input wire eng_promoted,
    input wire command_go,
    input wire [3:0] command_op,
    input wire [4:0] command_channel,
    input wire [15:0] command_start,
    input wire slew_end
);

  `include "ml_sizes.vh"
  `include "ml_cmd.vh"
  `include "ml_sched.vh"

  localparam integer BLOCK_BITS = ML_BLOCK_SAMPLE_BITS;
  localparam integer BLOCK_NUMBER_BITS = ML_INDEX_BITS - BLOCK_BITS;
  localparam integer HALF_BIT = ML_BUFFER_ADDR_BITS - 1;
  localparam [HALF_BIT-1:0] WORD_LAST = {HALF_BIT{1'b1}};

  // SCHEDULER WITHOUT CONTEXT SRAM AND COMMAND PROCESSOR
  wire [31:0] buf_word;
  wire buf_pass_request;
  wire [31:0] buf_pass_block;
  wire buf_ending;
  wire buf_drop;
  wire [31:0] overrun_count;
  wire overrun_event;
  wire buffer_read;
  wire [ML_BUFFER_ADDR_BITS-1:0] buffer_address;
  wire pass_accept;
  wire pass_release;
  wire buf_write;
  wire [ML_BUFFER_ADDR_BITS-1:0] buf_write_address;
  wire [1:0] buf_full;
  wire buf_fill;
  wire [31:0] buf_hold;
  wire buf_pending;
  wire buf_pending_last;
  wire buf_ready;
  wire [31:0] buf_ready_block;
  wire buf_pass_half;
  wire buf_read_s1;
  wire [31:0] buf_word_s2;
  wire [32*ML_BUFFER_WORDS-1:0] ram_storage;
  wire [31:0] ram_read_data;

  ml_sched_buffer u_buffer (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .track_valid             (track_valid),
      .track_sample            (track_sample),
      .track_index             (track_index),
      .sched_seq_buffer_read   (buffer_read),
      .sched_seq_buffer_address(buffer_address),
      .sched_seq_pass_accept   (pass_accept),
      .sched_seq_pass_release  (pass_release),
      .sched_buf_word          (buf_word),
      .sched_buf_pass_request  (buf_pass_request),
      .sched_buf_pass_block    (buf_pass_block),
      .sched_buf_ending        (buf_ending),
      .sched_buf_drop          (buf_drop),
      .sched_overrun_count     (overrun_count),
      .sched_overrun_event     (overrun_event),
      .sched_buf_write         (buf_write),
      .sched_buf_write_address (buf_write_address),
      .sched_buf_full          (buf_full),
      .sched_buf_fill          (buf_fill),
      .sched_buf_hold          (buf_hold),
      .sched_buf_pending       (buf_pending),
      .sched_buf_pending_last  (buf_pending_last),
      .sched_buf_ready         (buf_ready),
      .sched_buf_ready_block   (buf_ready_block),
      .sched_buf_pass_half     (buf_pass_half),
      .sched_buf_read_s1       (buf_read_s1),
      .sched_buf_word_s2       (buf_word_s2),
      .ram_storage             (ram_storage),
      .ram_read_data           (ram_read_data)
  );

  wire [ML_CHANNELS-1:0] chan_active;
  wire select_pending;
  wire select_replaced;
  wire select_overrun;
  wire select_activate;
  wire [3:0] select_generation;
  wire seq_activate;
  wire [15:0] pass_tag;
  wire seq_select;
  wire [4:0] select_channel;
  wire store_done;
  wire [4:0] seq_channel;
  wire in_engine;
  wire ctx_read;
  wire ctx_write;
  wire [7:0] ctx_address;
  wire window;
  wire pass_start;
  wire eng_slot_start;
  wire [4:0] eng_channel;
  wire [31:0] eng_block;
  wire [3:0] eng_generation;
  wire eng_activate;
  wire eng_pending;
  wire eng_replaced;
  wire eng_overrun;
  wire eng_load_valid;
  wire [3:0] eng_load_index;
  wire eng_sample_valid;
  wire [7:0] eng_sample_data;
  wire [BLOCK_BITS-1:0] eng_sample_index;
  wire eng_sample_last;
  wire eng_store_request;
  wire [3:0] eng_store_index;
  wire [3:0] seq_state;
  wire [9:0] seq_count;
  wire [4:0] seq_channel_r;
  wire seq_started;
  wire seq_in_engine_r;
  wire [31:0] seq_block;

  ml_sched_seq u_seq (
      .clk                         (clk),
      .rst_n                       (rst_n),
      .sched_hold                  (sched_hold),
      .sched_buf_pass_request      (buf_pass_request),
      .sched_buf_pass_block        (buf_pass_block),
      .sched_buf_ending            (buf_ending),
      .sched_buf_word              (buf_word),
      .sched_seq_pass_accept       (pass_accept),
      .sched_seq_pass_release      (pass_release),
      .sched_seq_buffer_read       (buffer_read),
      .sched_seq_buffer_address    (buffer_address),
      .sched_chan_active           (chan_active),
      .sched_chan_select_pending   (select_pending),
      .sched_chan_select_replaced  (select_replaced),
      .sched_chan_select_overrun   (select_overrun),
      .sched_chan_select_activate  (select_activate),
      .sched_chan_select_generation(select_generation),
      .sched_seq_activate          (seq_activate),
      .sched_seq_pass_tag          (pass_tag),
      .sched_seq_select            (seq_select),
      .sched_seq_select_channel    (select_channel),
      .sched_seq_store_done        (store_done),
      .sched_seq_channel           (seq_channel),
      .sched_seq_in_engine         (in_engine),
      .sched_seq_ctx_read          (ctx_read),
      .sched_seq_ctx_write         (ctx_write),
      .sched_seq_ctx_address       (ctx_address),
      .sched_seq_window            (window),
      .sched_pass_start            (pass_start),
      .eng_slot_start              (eng_slot_start),
      .eng_channel                 (eng_channel),
      .eng_block                   (eng_block),
      .eng_generation              (eng_generation),
      .eng_activate                (eng_activate),
      .eng_pending                 (eng_pending),
      .eng_replaced                (eng_replaced),
      .eng_overrun                 (eng_overrun),
      .eng_load_valid              (eng_load_valid),
      .eng_load_index              (eng_load_index),
      .eng_sample_valid            (eng_sample_valid),
      .eng_sample_data             (eng_sample_data),
      .eng_sample_index            (eng_sample_index),
      .eng_sample_last             (eng_sample_last),
      .eng_drained                 (eng_drained),
      .eng_store_request           (eng_store_request),
      .eng_store_index             (eng_store_index),
      .sched_seq_state             (seq_state),
      .sched_seq_count             (seq_count),
      .sched_seq_channel_r         (seq_channel_r),
      .sched_seq_started           (seq_started),
      .sched_seq_in_engine_r       (seq_in_engine_r),
      .sched_seq_block             (seq_block)
  );

  wire commit;
  wire [4:0] commit_channel;
  wire [3:0] commit_op;
  wire [15:0] commit_start;
  wire slew_finish;
  wire [4:0] slew_owner;
  wire [2:0] query_state;
  wire [3:0] query_generation;
  wire [31:0] status_word;
  wire event_valid;
  wire [4:0] event_channel;
  wire [3:0] event_generation;
  wire [RUN_STATE_BITS*ML_CHANNELS-1:0] chan_states;
  wire [ML_CHANNELS-1:0] chan_overrun;
  wire [ML_CHANNELS-1:0] chan_activated;
  wire [16*ML_CHANNELS-1:0] chan_start;

  ml_sched_chan u_chan (
      .clk                         (clk),
      .rst_n                       (rst_n),
      .sched_seq_activate          (seq_activate),
      .sched_seq_pass_tag          (pass_tag),
      .sched_seq_select            (seq_select),
      .sched_seq_select_channel    (select_channel),
      .sched_seq_store_done        (store_done),
      .sched_seq_channel           (seq_channel),
      .sched_seq_in_engine         (in_engine),
      .eng_promoted                (eng_promoted),
      .sched_buf_drop              (buf_drop),
      .sched_cmd_commit            (commit),
      .sched_cmd_channel           (commit_channel),
      .sched_cmd_op                (commit_op),
      .sched_cmd_start_block       (commit_start),
      .sched_slew_finish           (slew_finish),
      .sched_slew_channel          (slew_owner),
      .status_channel              (5'd0),
      .sched_chan_active           (chan_active),
      .sched_chan_select_pending   (select_pending),
      .sched_chan_select_replaced  (select_replaced),
      .sched_chan_select_overrun   (select_overrun),
      .sched_chan_select_activate  (select_activate),
      .sched_chan_select_generation(select_generation),
      .sched_chan_state            (query_state),
      .sched_chan_generation       (query_generation),
      .status_word                 (status_word),
      .chan_event_valid            (event_valid),
      .chan_event_channel          (event_channel),
      .chan_event_generation       (event_generation),
      .sched_chan_states           (chan_states),
      .sched_chan_overrun          (chan_overrun),
      .sched_chan_activated        (chan_activated),
      .sched_chan_start            (chan_start)
  );

  // COMMANDS
  // The solver offers a command in any cycle. It starts as the command
  // processor starts it: in a window cycle, with no START or NCO in flight,
  // for a channel whose run state the command table accepts, and INIT or SLEW
  // only with the slew engine free. ENABLE, DISABLE, PARK, INIT and SLEW act
  // in their start cycle, START and NCO two cycles later. The slew engine
  // ends in any later cycle.
  reg initialized = 1'b0;
  reg late_valid;
  reg [1:0] late_age;
  reg [3:0] late_op;
  reg [4:0] late_channel;
  reg [15:0] late_start;
  reg slew_owned;
  reg [4:0] slew_channel;

  wire [2:0] command_state = command_channel < ML_CHANNELS ?
      chan_states[RUN_STATE_BITS*command_channel+:RUN_STATE_BITS] : RUN_DISABLED;
  wire command_disabled = command_state == RUN_DISABLED;
  wire command_parked = command_state == RUN_PARKED;
  reg command_legal;

  always @(*) begin
    case (command_op)
      CMD_ENABLE: command_legal = command_disabled;
      CMD_DISABLE, CMD_NCO: command_legal = !command_disabled;
      CMD_PARK:
      command_legal = command_parked || command_state == RUN_READY || command_state == RUN_ACTIVE;
      CMD_INIT, CMD_SLEW: command_legal = command_parked && !slew_owned;
      CMD_START: command_legal = command_parked;
      default: command_legal = 1'b0;
    endcase
  end

  wire command_start_now = command_go && window && !late_valid && command_channel < ML_CHANNELS &&
      command_legal;
  wire command_late = command_op == CMD_START || command_op == CMD_NCO;
  wire commit_now = command_start_now && !command_late;
  wire commit_late = late_valid && late_age == 2'd1;
  wire slew_begin = commit_now && (command_op == CMD_INIT || command_op == CMD_SLEW);

  assign commit = commit_now || commit_late;
  assign commit_channel = commit_late ? late_channel : command_channel;
  assign commit_op = commit_late ? late_op : command_op;
  assign commit_start = late_start;
  assign slew_finish = slew_end && slew_owned;
  assign slew_owner = slew_channel;

  always @(posedge clk) begin
    initialized <= 1'b1;
    if (!rst_n) begin
      late_valid <= 1'b0;
      late_age   <= 2'd0;
      slew_owned <= 1'b0;
    end else begin
      if (command_start_now && command_late) begin
        late_valid <= 1'b1;
        late_age <= 2'd0;
        late_op <= command_op;
        late_channel <= command_channel;
        late_start <= command_start;
      end else if (commit_late) begin
        late_valid <= 1'b0;
      end else if (late_valid) begin
        late_age <= late_age + 2'd1;
      end
      if (slew_begin) begin
        slew_owned   <= 1'b1;
        slew_channel <= command_channel;
      end else if (slew_finish) begin
        slew_owned <= 1'b0;
      end
    end
  end

  // SAMPLE STREAM
  // Samples come at least two cycles apart with consecutive indices, which
  // includes the front end's cadence of one every 26 cycles. Their values are
  // free, so gap and blank codes are covered. Resets may come at any time.
  reg valid_q;
  reg index_seen;
  reg [31:0] index_q;

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_q <= 1'b0;
      index_seen <= 1'b0;
    end else begin
      valid_q <= track_valid;
      if (track_valid) begin
        index_seen <= 1'b1;
        index_q <= track_index;
      end
    end
  end

  // The index is split at the block boundary, so the solver sees a block
  // number that steps only after the last sample of a block.
  wire [BLOCK_BITS-1:0] position_next = index_q[BLOCK_BITS-1:0] + 1'b1;
  wire [BLOCK_NUMBER_BITS-1:0] block_next = index_q[ML_INDEX_BITS-1:BLOCK_BITS] +
      {{(BLOCK_NUMBER_BITS - 1) {1'b0}}, position_next == {BLOCK_BITS{1'b0}}};

  always @(*) begin
    if (!initialized) assume (!rst_n);
    assume (!(track_valid && valid_q));
    assume (!(track_valid && index_seen && track_index != {block_next, position_next}));
  end



  // BLOCKS AND HALVES
  // A block whose first sample finds its half free is kept, and it holds the
  // half until the end of its pass. Kept blocks wait in order for their pass.
  wire first_sample = track_valid && track_index[BLOCK_BITS-1:0] == {BLOCK_BITS{1'b0}};
  wire sample_half = track_index[BLOCK_BITS];
  wire [BLOCK_NUMBER_BITS-1:0] sample_block = track_index[ML_INDEX_BITS-1:BLOCK_BITS];
  wire write_half = buf_write_address[HALF_BIT];
  wire read_half = buffer_address[HALF_BIT];

  reg [1:0] half_held;
  reg receiving;  // a kept block whose last word is not yet written
  reg receiving_half;
  reg [BLOCK_NUMBER_BITS-1:0] receiving_block;
  reg [1:0] queue_count;
  reg [BLOCK_NUMBER_BITS-1:0] queue_first;
  reg [BLOCK_NUMBER_BITS-1:0] queue_second;
  reg pass_running;
  reg [BLOCK_NUMBER_BITS-1:0] pass_block;

  wire keep = first_sample && !half_held[sample_half];
  wire receive_end = buf_write && receiving && buf_write_address == {receiving_half, WORD_LAST};
  wire head_receiving = receiving && queue_first == receiving_block;

  always @(posedge clk) begin
    if (!rst_n) begin
      half_held <= 2'b00;
      receiving <= 1'b0;
      queue_count <= 2'd0;
      pass_running <= 1'b0;
    end else begin
      if (pass_release) half_held[pass_block[0]] <= 1'b0;
      if (keep) half_held[sample_half] <= 1'b1;

      if (keep) begin
        receiving <= 1'b1;
        receiving_half <= sample_half;
        receiving_block <= sample_block;
      end else if (receive_end) begin
        receiving <= 1'b0;
      end

      if (pass_accept) begin
        queue_first <= queue_second;
        if (keep && queue_count == 2'd1) queue_first <= sample_block;
      end else if (keep && queue_count == 2'd0) begin
        queue_first <= sample_block;
      end
      if (keep && queue_count == (pass_accept ? 2'd2 : 2'd1)) queue_second <= sample_block;
      queue_count <= queue_count + {1'b0, keep} - {1'b0, pass_accept};

      if (pass_accept) begin
        pass_running <= 1'b1;
        pass_block   <= queue_first;
      end else if (pass_release) begin
        pass_running <= 1'b0;
      end
    end
  end

  // WATCHED SAMPLE
  // The solver picks one sample index. Its value is recorded when it arrives
  // in a kept block, and the block is held from its first sample to the end
  // of its pass.
  (* anyconst *) reg [31:0] watch_index;
  reg watch_seen;
  reg [7:0] watch_data;
  reg watch_held;
  wire [BLOCK_NUMBER_BITS-1:0] watch_block = watch_index[ML_INDEX_BITS-1:BLOCK_BITS];
  wire watch_keep = keep && sample_block == watch_block;
  wire watch_arrives = track_valid && track_index == watch_index &&
      (first_sample ? keep : receiving);

  always @(posedge clk) begin
    if (!rst_n) begin
      watch_seen <= 1'b0;
      watch_held <= 1'b0;
    end else begin
      if (watch_keep) watch_seen <= 1'b0;
      if (watch_arrives) begin
        watch_seen <= 1'b1;
        watch_data <= track_sample;
      end
      if (watch_keep) begin
        watch_held <= 1'b1;
      end else if (pass_release && pass_block == watch_block) begin
        watch_held <= 1'b0;
      end
    end
  end

  // CHANNELS
  // A channel runs from its first slot after becoming active until it leaves
  // the active state. The slot flags mark the channels served in the running
  // pass, and a channel owes an overrun when a block was dropped while it was
  // active and it has not been selected since.
  reg [ML_CHANNELS-1:0] run;
  reg [ML_CHANNELS-1:0] slot_in_pass;
  reg [ML_CHANNELS-1:0] owed;
  reg [ML_CHANNELS-1:0] active_q;
  reg [ML_CHANNELS-1:0] start_checked;
  reg [ML_CHANNELS-1:0] start_expected;
  reg [15:0] start_block[0:ML_CHANNELS-1];
  reg activate_q;
  reg slot_owed;
  reg [15:0] start_distance;
  integer channel;

  always @(posedge clk) begin
    if (!rst_n) begin
      run <= {ML_CHANNELS{1'b0}};
      slot_in_pass <= {ML_CHANNELS{1'b0}};
      owed <= {ML_CHANNELS{1'b0}};
      active_q <= {ML_CHANNELS{1'b0}};
      start_checked <= {ML_CHANNELS{1'b0}};
      activate_q <= 1'b0;
      slot_owed <= 1'b0;
    end else begin
      active_q   <= chan_active;
      activate_q <= seq_activate;
      if (seq_select) slot_owed <= owed[select_channel];
      for (channel = 0; channel < ML_CHANNELS; channel = channel + 1) begin
        if (!chan_active[channel]) begin
          run[channel] <= 1'b0;
        end else if (eng_slot_start && eng_channel == channel) begin
          run[channel] <= 1'b1;
        end

        if (pass_accept) begin
          slot_in_pass[channel] <= 1'b0;
        end else if (eng_slot_start && eng_channel == channel) begin
          slot_in_pass[channel] <= 1'b1;
        end

        if (buf_drop && chan_active[channel]) begin
          owed[channel] <= 1'b1;
        end else if (!chan_active[channel] || (seq_select && select_channel == channel)) begin
          owed[channel] <= 1'b0;
        end

        if (commit && commit_op == CMD_START && commit_channel == channel) begin
          start_block[channel] <= commit_start;
        end
        start_checked[channel] <= seq_activate &&
            chan_states[RUN_STATE_BITS*channel+:RUN_STATE_BITS] == RUN_READY &&
            !(commit && commit_channel == channel);
        start_distance = pass_block[15:0] - start_block[channel];
        start_expected[channel] <= !start_distance[15];
      end
    end
  end

  // SLOT
  reg slot_open;
  reg [BLOCK_BITS:0] slot_samples;

  always @(posedge clk) begin
    if (!rst_n) begin
      slot_open <= 1'b0;
      slot_samples <= {(BLOCK_BITS + 1) {1'b0}};
    end else if (eng_slot_start) begin
      slot_open <= 1'b1;
      slot_samples <= {(BLOCK_BITS + 1) {1'b0}};
    end else begin
      if (eng_sample_valid) slot_samples <= slot_samples + 1'b1;
      if (store_done) slot_open <= 1'b0;
    end
  end

  // PROPERTIES
  wire [ML_CHANNELS-1:0] running = run & chan_active;
  wire [ML_INDEX_BITS-1:0] consumed_index = {eng_block[BLOCK_NUMBER_BITS-1:0], eng_sample_index};
  wire [ML_CHANNELS-1:0] slot_channel = eng_slot_start ? {{(ML_CHANNELS - 1) {1'b0}}, 1'b1} <<
      eng_channel : {ML_CHANNELS{1'b0}};

  // Every consumed sample is the one the front end delivered at its index.
  wire sample_value_ok = !(eng_sample_valid && consumed_index == watch_index) ||
      (watch_seen && eng_sample_data == watch_data);

  // A block is dropped exactly when its half is still held.
  wire drop_when_held_ok = !first_sample || buf_drop == half_held[sample_half];

  // The front end writes only the half of the block it receives, and the
  // engine reads only the half of its pass, never the one being written.
  wire write_receiving_half_ok = !buf_write || (receiving && write_half == receiving_half);
  wire write_not_pass_half_ok = !(buf_write && pass_running && write_half == pass_block[0]);
  wire read_pass_half_ok = !buffer_read || (pass_running && read_half == pass_block[0]);
  wire read_not_written_ok = !(buffer_read && receiving && read_half == receiving_half);

  // Passes run over the kept blocks in order, each once and complete.
  wire pass_in_order_ok = !pass_accept || (queue_count != 2'd0 && !head_receiving &&
                                           buf_pass_block[BLOCK_NUMBER_BITS-1:0] == queue_first);
  wire pass_release_once_ok = !pass_release || pass_running;

  // Every slot streams all samples of the pass's block in order.
  wire slot_in_running_pass_ok = !eng_slot_start || (pass_running && !slot_open);
  wire slot_sample_order_ok = !eng_sample_valid || (slot_open &&
      eng_block[BLOCK_NUMBER_BITS-1:0] == pass_block && {1'b0, eng_sample_index} == slot_samples);
  wire slot_complete_ok = !eng_store_request || slot_samples == ML_BLOCK_SAMPLES[BLOCK_BITS:0];

  // An active channel has one slot in each pass, the first after its
  // activation flagged, and it reports a drop at its next slot.
  wire slot_active_ok = !eng_slot_start || (chan_active & slot_channel) != 0;
  wire slot_once_ok = (slot_in_pass & slot_channel) == 0;
  wire slot_every_pass_ok = !pass_accept || (running & ~slot_in_pass) == 0;
  wire slot_activate_flag_ok = !eng_slot_start || eng_activate == ((running & slot_channel) == 0);
  wire slot_overrun_flag_ok = !eng_slot_start || !slot_owed || eng_overrun;

  // A ready channel becomes active at the first pass at or after its
  // start block, and at no other time.
  wire activation_start_ok = (start_checked & (chan_active ^ start_expected)) == 0;
  wire activation_at_pass_ok = activate_q || (chan_active & ~active_q) == 0;

  always @(*) begin
    if (initialized && rst_n) begin
      sample_value : assert (sample_value_ok);
      drop_when_held : assert (drop_when_held_ok);
      write_receiving_half : assert (write_receiving_half_ok);
      write_not_pass_half : assert (write_not_pass_half_ok);
      read_pass_half : assert (read_pass_half_ok);
      read_not_written : assert (read_not_written_ok);
      pass_in_order : assert (pass_in_order_ok);
      pass_release_once : assert (pass_release_once_ok);
      slot_in_running_pass : assert (slot_in_running_pass_ok);
      slot_sample_order : assert (slot_sample_order_ok);
      slot_complete : assert (slot_complete_ok);
      slot_active : assert (slot_active_ok);
      slot_once : assert (slot_once_ok);
      slot_every_pass : assert (slot_every_pass_ok);
      slot_activate_flag : assert (slot_activate_flag_ok);
      slot_overrun_flag : assert (slot_overrun_flag_ok);
      activation_start : assert (activation_start_ok);
      activation_at_pass : assert (activation_at_pass_ok);
    end
  end

  // COVER POINTS
  // They show that the proof reaches two channels in one pass, a channel's
  // slot in consecutive passes, a start block still ahead at a pass, a block
  // dropped under an active channel and reported, and the watched sample.
  always @(*) begin
    if (initialized && rst_n) begin
      cover (eng_slot_start && eng_channel == 5'd1 && slot_in_pass[0]);
      cover (eng_slot_start && (running & slot_channel) != 0);
      cover (start_checked != 0 && (start_checked & ~start_expected) != 0);
      cover (eng_slot_start && slot_owed && (running & slot_channel) != 0);
      cover (eng_sample_valid && consumed_index == watch_index);
    end
  end

  // INDUCTION INVARIANTS
  // They tie the helper registers to the scheduler state, so that the
  // properties hold after any two steps that satisfy them.
  localparam integer WORD_SAMPLE_BITS = 2;
  localparam [9:0] LOAD_LAST_COUNT = SEQ_LOAD_CYCLES - 1;
  localparam [9:0] STREAM_LAST_COUNT = ML_BLOCK_SAMPLES - 1;
  localparam [9:0] STORE_LAST_COUNT = SEQ_STORE_WORDS - 1;

  reg window_q;

  always @(posedge clk) begin
    window_q <= window;
  end

  wire in_load = seq_state == SEQ_LOAD;
  wire in_stream = seq_state == SEQ_STREAM;
  wire in_slot = in_load || in_stream || seq_state == SEQ_DRAIN || seq_state == SEQ_STORE ||
      seq_state == SEQ_LAST;
  wire slot_first = in_load && seq_count == 10'd0;
  wire started_now = seq_started && seq_state != SEQ_ACTIVATE;
  wire [BLOCK_BITS-1:0] position_q = index_q[BLOCK_BITS-1:0];
  wire [BLOCK_NUMBER_BITS-1:0] block_q = index_q[ML_INDEX_BITS-1:BLOCK_BITS];
  wire [HALF_BIT-1:0] word_q = index_q[BLOCK_BITS-1:WORD_SAMPLE_BITS];
  wire [HALF_BIT-1:0] watch_word = watch_index[BLOCK_BITS-1:WORD_SAMPLE_BITS];
  wire [1:0] watch_lane = watch_index[1:0];
  wire [ML_BUFFER_ADDR_BITS-1:0] watch_address = watch_index[BLOCK_BITS:WORD_SAMPLE_BITS];
  wire word_done = index_q[1:0] == 2'd3 && !buf_pending;
  wire receiving_watch = receiving && receiving_block == watch_block;
  wire watch_written = !receiving_watch || word_q > watch_word || (word_q == watch_word && word_done);
  wire [7:0] ram_watch = ram_storage[32*watch_address+8*watch_lane+:8];
  wire [7:0] read_watch = ram_read_data[8*watch_lane+:8];
  wire [7:0] word_watch = buf_word_s2[8*watch_lane+:8];
  wire [7:0] hold_watch = buf_hold[8*watch_lane+:8];
  wire [9:0] stream_word = {2'd0, seq_count[9:WORD_SAMPLE_BITS]};
  wire pass_watch = pass_running && pass_block == watch_block;
  wire [1:0] receiving_count = {1'b0, receiving};
  reg invariant_channels;
  integer index;

  always @(*) begin
    invariant_channels = 1'b1;
    for (index = 0; index < ML_CHANNELS; index = index + 1) begin
      if (chan_states[RUN_STATE_BITS*index+:RUN_STATE_BITS] > RUN_ACTIVE) invariant_channels = 1'b0;
      if (owed[index] && chan_active[index] && !chan_overrun[index]) invariant_channels = 1'b0;
      if (chan_activated[index] && !chan_active[index]) invariant_channels = 1'b0;
      if (chan_active[index] && !(slot_first && seq_channel_r == index) &&
          chan_activated[index] == running[index])
        invariant_channels = 1'b0;
      if (chan_states[RUN_STATE_BITS*index+:RUN_STATE_BITS] == RUN_READY &&
          chan_start[16*index+:16] != start_block[index])
        invariant_channels = 1'b0;
      if (active_q[index] && !chan_active[index] && !window_q) invariant_channels = 1'b0;
      if ((chan_states[RUN_STATE_BITS*index+:RUN_STATE_BITS] == RUN_INITIALIZING ||
           chan_states[RUN_STATE_BITS*index+:RUN_STATE_BITS] == RUN_SLEWING) !=
          (slew_owned && slew_channel == index))
        invariant_channels = 1'b0;
      if (slot_in_pass[index] && !(started_now && (index < seq_channel_r ||
                                                   (index == seq_channel_r && !slot_first))))
        invariant_channels = 1'b0;
      if (running[index] && !slot_in_pass[index] && !(pass_running &&
          (!started_now || index > seq_channel_r || (index == seq_channel_r && slot_first))))
        invariant_channels = 1'b0;
    end
  end

  always @(*) begin
    if (initialized && rst_n) begin
      // commands and channels
      assert (!late_valid || (late_age <= 2'd1 && late_channel < ML_CHANNELS));
      assert (!slew_owned || slew_channel < ML_CHANNELS);
      assert (!(late_valid && late_op == CMD_START) ||
              chan_states[RUN_STATE_BITS*late_channel+:RUN_STATE_BITS] == RUN_PARKED);
      assert (invariant_channels);
      assert (!slot_owed || eng_overrun);
      assert (!slot_first || eng_activate == !running[seq_channel_r]);
      assert (seq_channel_r < ML_CHANNELS);
      assert (!(started_now && in_slot && !slot_first) || slot_in_pass[seq_channel_r]);
      assert (!(in_slot && !slot_first && chan_active[seq_channel_r]) || run[seq_channel_r]);

      // sequencer
      assert (seq_state <= SEQ_HOLD);
      assert (!in_load || seq_count <= LOAD_LAST_COUNT);
      assert (!in_stream || seq_count <= STREAM_LAST_COUNT);
      assert (!(seq_state == SEQ_STORE) || seq_count <= STORE_LAST_COUNT);
      assert (in_load || in_stream || seq_state == SEQ_STORE || seq_count == 10'd0);
      assert (seq_in_engine_r == in_slot);
      assert (!in_slot || seq_started);
      assert (!(seq_state == SEQ_PASS) || !seq_started);
      assert (slot_open == (in_slot && !slot_first));
      assert (!in_stream || slot_samples == seq_count[BLOCK_BITS:0]);
      assert (!(in_slot && !in_load && !in_stream) || slot_samples == ML_BLOCK_SAMPLES);
      assert (buf_read_s1 == ((in_load && seq_count == LOAD_LAST_COUNT) ||
                              (in_stream && seq_count[1:0] == 2'd3 &&
                               seq_count < STREAM_LAST_COUNT)));

      // stream, halves and passes
      assert (!buf_fill || index_seen);
      assert (receiving == (buf_fill && !(position_q == {BLOCK_BITS{1'b1}} && !buf_pending)));
      assert (!receiving || (receiving_block == block_q && receiving_half == index_q[BLOCK_BITS]));
      assert (!buf_pending || (buf_fill && index_q[1:0] == 2'd3 &&
                               buf_write_address == index_q[BLOCK_BITS:WORD_SAMPLE_BITS] &&
                               buf_pending_last == (word_q == WORD_LAST)));
      assert (buf_full == (half_held & ~({1'b0, receiving} << receiving_half)));
      assert (pass_running == (seq_state != SEQ_IDLE));
      assert (!pass_running || (seq_block == {{BLOCK_BITS{1'b0}}, pass_block} &&
                                buf_pass_half == pass_block[0] && half_held[pass_block[0]]));
      assert (queue_count <= receiving_count + 2'd1 && queue_count >= receiving_count);
      assert (buf_ready == (queue_count == receiving_count + 2'd1));
      assert (!buf_ready || (buf_ready_block == {{BLOCK_BITS{1'b0}}, queue_first} &&
                             half_held[queue_first[0]]));
      assert (!(receiving && queue_count == 2'd1) || queue_first == receiving_block);
      assert (!(receiving && queue_count == 2'd2) || queue_second == receiving_block);
      assert (!(receiving && buf_ready) || receiving_half != queue_first[0]);
      assert (!(receiving && pass_running) || receiving_half != pass_block[0]);
      assert (!(buf_ready && pass_running) || queue_first[0] != pass_block[0]);
      assert (!(receiving && !buf_ready && !pass_running) ||
              half_held == (2'b01 << receiving_half));
      assert (!(!receiving && buf_ready && !pass_running) ||
              half_held == (2'b01 << queue_first[0]));
      assert (!(!receiving && !buf_ready) ||
              half_held == (pass_running ? 2'b01 << pass_block[0] : 2'b00));
      assert (!(receiving && buf_ready) || half_held == 2'b11);
      assert (!(receiving && !buf_ready && pass_running) || half_held == 2'b11);
      assert (!(!receiving && buf_ready && pass_running) || half_held == 2'b11);
      assert (!(receiving && buf_ready && pass_running));
      assert (index_seen || half_held == 2'b00);
      assert (!(in_load && !slot_first) || slot_samples == 0);

      // watched sample
      assert (!watch_held || half_held[watch_index[BLOCK_BITS]]);
      assert (!pass_watch || watch_held);
      assert (!receiving_watch || watch_held);
      assert (!(buf_ready && queue_first == watch_block) || watch_held);
      assert (!watch_held || receiving_watch || pass_watch ||
              (buf_ready && queue_first == watch_block));
      assert (!receiving_watch || watch_seen == (position_q >= watch_index[BLOCK_BITS-1:0]));
      assert (!watch_held || receiving_watch || watch_seen);
      assert (!(receiving_watch && word_q == watch_word && index_q[1:0] >= watch_lane) ||
              hold_watch == watch_data);
      assert (!(watch_held && watch_written) || ram_watch == watch_data);
      assert (!(pass_watch && in_load && seq_count == LOAD_LAST_COUNT && watch_word == 0) ||
              read_watch == watch_data);
      assert (!(pass_watch && in_stream && seq_count[1:0] == 2'd3 &&
                stream_word + 10'd1 == {{(10 - HALF_BIT) {1'b0}}, watch_word}) ||
              read_watch == watch_data);
      assert (!(pass_watch && in_stream && stream_word == {{(10 - HALF_BIT) {1'b0}}, watch_word}) ||
              word_watch == watch_data);
    end
  end

endmodule
