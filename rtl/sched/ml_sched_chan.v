// Run states and flags of the channels of one band.
module ml_sched_chan (
    clk,
    rst_n,
    sched_seq_activate,
    sched_seq_pass_tag,
    sched_seq_select,
    sched_seq_select_channel,
    sched_seq_store_done,
    sched_seq_channel,
    sched_seq_in_engine,
    eng_promoted,
    sched_buf_drop,
    sched_cmd_commit,
    sched_cmd_channel,
    sched_cmd_op,
    sched_cmd_start_block,
    sched_slew_finish,
    sched_slew_channel,
    status_channel,
    sched_chan_active,
    sched_chan_enabled,
    sched_chan_select_pending,
    sched_chan_select_replaced,
    sched_chan_select_overrun,
    sched_chan_select_activate,
    sched_chan_select_generation,
    sched_chan_state,
    sched_chan_generation,
    sched_chan_tracked,
    status_word,
    chan_event_valid,
    chan_event_channel,
    chan_event_generation
);

  `include "ml_sizes.vh"
  `include "ml_cmd.vh"

  input wire clk;
  input wire rst_n;
  input wire sched_seq_activate;
  input wire [ML_BLOCK_TAG_BITS-1:0] sched_seq_pass_tag;
  input wire sched_seq_select;
  input wire [ML_CHANNEL_BITS-1:0] sched_seq_select_channel;
  input wire sched_seq_store_done;
  input wire [ML_CHANNEL_BITS-1:0] sched_seq_channel;
  input wire sched_seq_in_engine;
  input wire eng_promoted;
  input wire sched_buf_drop;
  input wire sched_cmd_commit;
  input wire [ML_CHANNEL_BITS-1:0] sched_cmd_channel;
  input wire [CMD_OP_BITS-1:0] sched_cmd_op;
  input wire [ML_BLOCK_TAG_BITS-1:0] sched_cmd_start_block;
  input wire sched_slew_finish;
  input wire [ML_CHANNEL_BITS-1:0] sched_slew_channel;
  input wire [ML_CHANNEL_BITS-1:0] status_channel;
  output wire [ML_CHANNELS-1:0] sched_chan_active;
  output wire [ML_CHANNELS-1:0] sched_chan_enabled;
  output wire sched_chan_select_pending;
  output wire sched_chan_select_replaced;
  output wire sched_chan_select_overrun;
  output wire sched_chan_select_activate;
  output wire [ML_GENERATION_BITS-1:0] sched_chan_select_generation;
  output wire [RUN_STATE_BITS-1:0] sched_chan_state;
  output wire [ML_GENERATION_BITS-1:0] sched_chan_generation;
  output wire sched_chan_tracked;  // active since the last ENABLE
  output wire [ML_AXIL_DATA_BITS-1:0] status_word;
  output reg chan_event_valid;
  output reg [ML_CHANNEL_BITS-1:0] chan_event_channel;
  output reg [ML_GENERATION_BITS-1:0] chan_event_generation;

  localparam integer STATE_VECTOR_BITS = ML_CHANNELS * RUN_STATE_BITS;
  localparam integer GENERATION_VECTOR_BITS = ML_CHANNELS * ML_GENERATION_BITS;
  localparam integer START_VECTOR_BITS = ML_CHANNELS * ML_BLOCK_TAG_BITS;

  // CH_STATUS FIELDS
  localparam integer STATUS_STATE_LSB = 0;
  localparam integer STATUS_GENERATION_LSB = 4;
  localparam integer STATUS_PENDING_BIT = 8;
  localparam integer STATUS_DISABLE_PENDING_BIT = 9;

  reg [STATE_VECTOR_BITS-1:0] sched_chan_states;
  reg [GENERATION_VECTOR_BITS-1:0] sched_chan_generations;
  reg [ML_CHANNELS-1:0] sched_chan_pending;
  reg [ML_CHANNELS-1:0] sched_chan_replaced;
  reg [ML_CHANNELS-1:0] sched_chan_overrun;
  reg [ML_CHANNELS-1:0] sched_chan_disable_pending;
  reg [ML_CHANNELS-1:0] sched_chan_activated;
  reg [ML_CHANNELS-1:0] sched_chan_active_since;  // active since the last ENABLE
  reg [START_VECTOR_BITS-1:0] sched_chan_start;
  reg sched_chan_nco_in_slot;  // NCO update for the engine's channel since its load
  reg [31:0] sched_chan_status_r;

  reg [STATE_VECTOR_BITS-1:0] sched_chan_states_next;
  reg [GENERATION_VECTOR_BITS-1:0] sched_chan_generations_next;
  reg [ML_CHANNELS-1:0] sched_chan_pending_next;
  reg [ML_CHANNELS-1:0] sched_chan_replaced_next;
  reg [ML_CHANNELS-1:0] sched_chan_overrun_next;
  reg [ML_CHANNELS-1:0] sched_chan_disable_pending_next;
  reg [ML_CHANNELS-1:0] sched_chan_activated_next;
  reg [ML_CHANNELS-1:0] sched_chan_active_since_next;
  reg [ML_CHANNELS-1:0] sched_chan_active_r;
  reg [ML_CHANNELS-1:0] sched_chan_enabled_r;

  // NEXT STATE
  integer channel;
  reg [RUN_STATE_BITS-1:0] state;
  reg [ML_BLOCK_TAG_BITS-1:0] start_distance;
  reg engine_channel;
  reg command_channel;
  reg promoted_channel;
  reg to_disabled;

  always @(*) begin
    sched_chan_states_next = sched_chan_states;
    sched_chan_generations_next = sched_chan_generations;
    sched_chan_pending_next = sched_chan_pending;
    sched_chan_replaced_next = sched_chan_replaced;
    sched_chan_overrun_next = sched_chan_overrun;
    sched_chan_disable_pending_next = sched_chan_disable_pending;
    sched_chan_activated_next = sched_chan_activated;
    sched_chan_active_since_next = sched_chan_active_since;

    for (channel = 0; channel < ML_CHANNELS; channel = channel + 1) begin
      state = sched_chan_states[RUN_STATE_BITS*channel+:RUN_STATE_BITS];
      start_distance = sched_seq_pass_tag -
          sched_chan_start[ML_BLOCK_TAG_BITS*channel+:ML_BLOCK_TAG_BITS];
      engine_channel = sched_seq_in_engine && sched_seq_channel == channel[ML_CHANNEL_BITS-1:0];
      command_channel = sched_cmd_commit && sched_cmd_channel == channel[ML_CHANNEL_BITS-1:0];
      promoted_channel = eng_promoted && sched_seq_channel == channel[ML_CHANNEL_BITS-1:0];
      to_disabled = 1'b0;

      // load consumes the flags
      if (sched_seq_select && sched_seq_select_channel == channel[ML_CHANNEL_BITS-1:0]) begin
        sched_chan_activated_next[channel] = 1'b0;
        sched_chan_overrun_next[channel]   = 1'b0;
      end

      // dropped block
      if (sched_buf_drop && state == RUN_ACTIVE) begin
        sched_chan_overrun_next[channel] = 1'b1;
      end

      // activation at the pass start
      if (sched_seq_activate && state == RUN_READY && !start_distance[ML_BLOCK_TAG_BITS-1]) begin
        sched_chan_states_next[RUN_STATE_BITS*channel+:RUN_STATE_BITS] = RUN_ACTIVE;
        sched_chan_activated_next[channel] = 1'b1;
        sched_chan_active_since_next[channel] = 1'b1;
      end

      // end of the slot store
      if (sched_seq_store_done && sched_seq_channel == channel[ML_CHANNEL_BITS-1:0] &&
          state == RUN_PARKING) begin
        sched_chan_states_next[RUN_STATE_BITS*channel+:RUN_STATE_BITS] = RUN_PARKED;
        to_disabled = sched_chan_disable_pending[channel];
      end

      // end of init or slew
      if (sched_slew_finish && sched_slew_channel == channel[ML_CHANNEL_BITS-1:0]) begin
        sched_chan_states_next[RUN_STATE_BITS*channel+:RUN_STATE_BITS] = RUN_PARKED;
        to_disabled = sched_chan_disable_pending[channel];
      end

      // promotion, unless an update arrived after the load
      if (promoted_channel) begin
        sched_chan_replaced_next[channel] = 1'b0;
        if (!sched_chan_nco_in_slot) begin
          sched_chan_pending_next[channel] = 1'b0;
        end
      end

      // commands
      if (command_channel) begin
        case (sched_cmd_op)
          CMD_ENABLE: begin
            sched_chan_states_next[RUN_STATE_BITS*channel+:RUN_STATE_BITS] = RUN_PARKED;
            sched_chan_generations_next[ML_GENERATION_BITS*channel+:ML_GENERATION_BITS] =
                sched_chan_generations[ML_GENERATION_BITS*channel+:ML_GENERATION_BITS] + 1'b1;
            sched_chan_pending_next[channel] = 1'b0;
            sched_chan_replaced_next[channel] = 1'b0;
            sched_chan_overrun_next[channel] = 1'b0;
            sched_chan_disable_pending_next[channel] = 1'b0;
            sched_chan_activated_next[channel] = 1'b0;
            sched_chan_active_since_next[channel] = 1'b0;
          end
          CMD_DISABLE: begin
            if (state == RUN_INITIALIZING || state == RUN_SLEWING) begin
              sched_chan_disable_pending_next[channel] = 1'b1;
            end else if (engine_channel) begin
              sched_chan_states_next[RUN_STATE_BITS*channel+:RUN_STATE_BITS] = RUN_PARKING;
              sched_chan_disable_pending_next[channel] = 1'b1;
            end else begin
              to_disabled = 1'b1;
            end
          end
          CMD_PARK: begin
            if (engine_channel) begin
              sched_chan_states_next[RUN_STATE_BITS*channel+:RUN_STATE_BITS] = RUN_PARKING;
            end else begin
              sched_chan_states_next[RUN_STATE_BITS*channel+:RUN_STATE_BITS] = RUN_PARKED;
              sched_chan_activated_next[channel] = 1'b0;
            end
          end
          CMD_INIT: begin
            sched_chan_states_next[RUN_STATE_BITS*channel+:RUN_STATE_BITS] = RUN_INITIALIZING;
            sched_chan_pending_next[channel] = 1'b0;
            sched_chan_replaced_next[channel] = 1'b0;
            sched_chan_overrun_next[channel] = 1'b0;
          end
          CMD_SLEW: begin
            sched_chan_states_next[RUN_STATE_BITS*channel+:RUN_STATE_BITS] = RUN_SLEWING;
          end
          CMD_START: begin
            sched_chan_states_next[RUN_STATE_BITS*channel+:RUN_STATE_BITS] = RUN_READY;
          end
          CMD_NCO: begin
            // A promotion in the same cycle clears the earlier update, and the new one stays.
            sched_chan_pending_next[channel]  = 1'b1;
            sched_chan_replaced_next[channel] = sched_chan_pending[channel] && !promoted_channel;
          end
          default: begin
          end
        endcase
      end

      if (to_disabled) begin
        sched_chan_states_next[RUN_STATE_BITS*channel+:RUN_STATE_BITS] = RUN_DISABLED;
        sched_chan_generations_next[ML_GENERATION_BITS*channel+:ML_GENERATION_BITS] =
            sched_chan_generations[ML_GENERATION_BITS*channel+:ML_GENERATION_BITS] + 1'b1;
        sched_chan_pending_next[channel] = 1'b0;
        sched_chan_replaced_next[channel] = 1'b0;
        sched_chan_overrun_next[channel] = 1'b0;
        sched_chan_disable_pending_next[channel] = 1'b0;
        sched_chan_activated_next[channel] = 1'b0;
      end
    end
  end

  // FLAGS
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sched_chan_states <= {STATE_VECTOR_BITS{1'b0}};
      sched_chan_generations <= {GENERATION_VECTOR_BITS{1'b0}};
      sched_chan_pending <= {ML_CHANNELS{1'b0}};
      sched_chan_replaced <= {ML_CHANNELS{1'b0}};
      sched_chan_overrun <= {ML_CHANNELS{1'b0}};
      sched_chan_disable_pending <= {ML_CHANNELS{1'b0}};
      sched_chan_activated <= {ML_CHANNELS{1'b0}};
      sched_chan_active_since <= {ML_CHANNELS{1'b0}};
      sched_chan_nco_in_slot <= 1'b0;
    end else begin
      sched_chan_states <= sched_chan_states_next;
      sched_chan_generations <= sched_chan_generations_next;
      sched_chan_pending <= sched_chan_pending_next;
      sched_chan_replaced <= sched_chan_replaced_next;
      sched_chan_overrun <= sched_chan_overrun_next;
      sched_chan_disable_pending <= sched_chan_disable_pending_next;
      sched_chan_activated <= sched_chan_activated_next;
      sched_chan_active_since <= sched_chan_active_since_next;
      if (sched_seq_select) begin
        sched_chan_nco_in_slot <= 1'b0;
      end else if (sched_cmd_commit && sched_cmd_op == CMD_NCO && sched_seq_in_engine &&
                   sched_cmd_channel == sched_seq_channel) begin
        sched_chan_nco_in_slot <= 1'b1;
      end
    end
  end

  // START BLOCKS
  integer start_channel;
  always @(posedge clk) begin
    for (start_channel = 0; start_channel < ML_CHANNELS; start_channel = start_channel + 1) begin
      if (sched_cmd_commit && sched_cmd_op == CMD_START &&
          sched_cmd_channel == start_channel[ML_CHANNEL_BITS-1:0]) begin
        sched_chan_start[ML_BLOCK_TAG_BITS*start_channel+:ML_BLOCK_TAG_BITS] <=
            sched_cmd_start_block;
      end
    end
  end

  // ACTIVE VECTOR
  integer active_channel;
  always @(*) begin
    for (
        active_channel = 0; active_channel < ML_CHANNELS; active_channel = active_channel + 1
    ) begin
      sched_chan_active_r[active_channel] =
          sched_chan_states[RUN_STATE_BITS*active_channel+:RUN_STATE_BITS] == RUN_ACTIVE;
      sched_chan_enabled_r[active_channel] =
          sched_chan_states[RUN_STATE_BITS*active_channel+:RUN_STATE_BITS] != RUN_DISABLED;
    end
  end

  // QUERIES
  localparam [ML_CHANNEL_BITS-1:0] CHANNEL_LAST = ML_CHANNELS[ML_CHANNEL_BITS-1:0] - 1'b1;

  wire sched_chan_query_valid = sched_cmd_channel <= CHANNEL_LAST;
  wire sched_chan_status_valid = status_channel <= CHANNEL_LAST;
  wire [RUN_STATE_BITS-1:0] sched_chan_status_state =
      sched_chan_states[RUN_STATE_BITS*status_channel+:RUN_STATE_BITS];
  wire [ML_GENERATION_BITS-1:0] sched_chan_status_generation =
      sched_chan_generations[ML_GENERATION_BITS*status_channel+:ML_GENERATION_BITS];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sched_chan_status_r <= 32'd0;
    end else begin
      sched_chan_status_r <= 32'd0;
      if (sched_chan_status_valid) begin
        sched_chan_status_r[STATUS_STATE_LSB+:RUN_STATE_BITS] <= sched_chan_status_state;
        sched_chan_status_r[STATUS_GENERATION_LSB+:ML_GENERATION_BITS] <=
            sched_chan_status_generation;
        sched_chan_status_r[STATUS_PENDING_BIT] <= sched_chan_pending[status_channel];
        sched_chan_status_r[STATUS_DISABLE_PENDING_BIT] <=
            sched_chan_disable_pending[status_channel];
      end
    end
  end

  assign sched_chan_active = sched_chan_active_r;
  assign sched_chan_enabled = sched_chan_enabled_r;
  assign sched_chan_select_pending = sched_chan_pending[sched_seq_select_channel];
  assign sched_chan_select_replaced = sched_chan_replaced[sched_seq_select_channel];
  assign sched_chan_select_overrun = sched_chan_overrun[sched_seq_select_channel];
  assign sched_chan_select_activate = sched_chan_activated[sched_seq_select_channel];
  assign sched_chan_select_generation =
      sched_chan_generations[ML_GENERATION_BITS*sched_seq_select_channel+:ML_GENERATION_BITS];
  assign sched_chan_state = sched_chan_query_valid ?
      sched_chan_states[RUN_STATE_BITS*sched_cmd_channel+:RUN_STATE_BITS] : RUN_DISABLED;
  assign sched_chan_generation = sched_chan_query_valid ?
      sched_chan_generations[ML_GENERATION_BITS*sched_cmd_channel+:ML_GENERATION_BITS] :
      {ML_GENERATION_BITS{1'b0}};
  assign sched_chan_tracked = sched_chan_query_valid && sched_chan_active_since[sched_cmd_channel];
  assign status_word = sched_chan_status_r;

  // GENERATION EVENTS
  // Up to three channels can change generation in one cycle (a command, the
  // end of a slew and the end of a store), so changes are marked and sent one
  // a cycle, lowest channel first, each with the generation current when sent.
  reg     [    ML_CHANNELS-1:0] sched_chan_changed;
  reg     [    ML_CHANNELS-1:0] sched_chan_changed_next;
  reg                           sched_chan_event_found;
  reg     [ML_CHANNEL_BITS-1:0] sched_chan_event_pick;
  integer                       change_channel;

  always @(*) begin
    sched_chan_changed_next = sched_chan_changed;
    sched_chan_event_found  = 1'b0;
    sched_chan_event_pick   = {ML_CHANNEL_BITS{1'b0}};
    for (
        change_channel = ML_CHANNELS - 1; change_channel >= 0; change_channel = change_channel - 1
    ) begin
      if (sched_chan_changed[change_channel]) begin
        sched_chan_event_found = 1'b1;
        sched_chan_event_pick  = change_channel[ML_CHANNEL_BITS-1:0];
      end
    end
    if (sched_chan_event_found) begin
      sched_chan_changed_next[sched_chan_event_pick] = 1'b0;
    end
    for (
        change_channel = 0; change_channel < ML_CHANNELS; change_channel = change_channel + 1
    ) begin
      if (sched_chan_generations_next[ML_GENERATION_BITS*change_channel+:ML_GENERATION_BITS] !=
          sched_chan_generations[ML_GENERATION_BITS*change_channel+:ML_GENERATION_BITS]) begin
        sched_chan_changed_next[change_channel] = 1'b1;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sched_chan_changed    <= {ML_CHANNELS{1'b0}};
      chan_event_valid      <= 1'b0;
      chan_event_channel    <= {ML_CHANNEL_BITS{1'b0}};
      chan_event_generation <= {ML_GENERATION_BITS{1'b0}};
    end else begin
      sched_chan_changed <= sched_chan_changed_next;
      chan_event_valid   <= sched_chan_event_found;
      if (sched_chan_event_found) begin
        chan_event_channel <= sched_chan_event_pick;
        chan_event_generation <=
            sched_chan_generations[ML_GENERATION_BITS*sched_chan_event_pick+:ML_GENERATION_BITS];
      end
    end
  end

endmodule
