// Command processor of one band: checks, context writes, reads and results.
module ml_sched_cmd (
    clk,
    rst_n,
    sched_queue_valid,
    sched_queue_head,
    sched_cmd_pop,
    profile_bus,
    sched_chan_state,
    sched_chan_generation,
    sched_chan_tracked,
    sched_chan_enabled,
    sched_cmd_commit,
    sched_cmd_channel,
    sched_cmd_op,
    sched_cmd_start_block,
    sched_seq_window,
    sched_slew_state,
    slew_busy,
    sched_slew_cl_busy,
    sched_cmd_slew_begin,
    sched_cmd_cl,
    sched_cmd_overlay,
    sched_cmd_inflight,
    sched_cmd_ctx_read,
    sched_cmd_ctx_write,
    sched_cmd_ctx_address,
    sched_cmd_ctx_write_data,
    sched_ctx_data_s2,
    slew_load_valid,
    slew_load_index,
    slew_start,
    slew_init,
    slew_channel,
    slew_count,
    slew_args,
    host_result_valid,
    host_result_data,
    loop_result_valid,
    loop_result_data,
    sched_cmd_status,
    sched_reject_count,
    sched_stale_count,
    sched_reject_event,
    sched_weil_busy
);

  `include "ml_sizes.vh"
  `include "ml_ctx.vh"
  `include "ml_cmd.vh"
  `include "ml_profile.vh"
  `include "ml_sched.vh"

  input wire clk;
  input wire rst_n;
  input wire sched_queue_valid;
  input wire [CMD_BITS-1:0] sched_queue_head;
  output wire sched_cmd_pop;
  input wire [ML_PROFILES*PBUS_BITS-1:0] profile_bus;
  input wire [RUN_STATE_BITS-1:0] sched_chan_state;
  input wire [ML_GENERATION_BITS-1:0] sched_chan_generation;
  input wire sched_chan_tracked;
  input wire [ML_CHANNELS-1:0] sched_chan_enabled;
  output wire sched_cmd_commit;
  output wire [ML_CHANNEL_BITS-1:0] sched_cmd_channel;
  output wire [CMD_OP_BITS-1:0] sched_cmd_op;
  output wire [ML_BLOCK_TAG_BITS-1:0] sched_cmd_start_block;
  input wire sched_seq_window;
  input wire [SLEWC_STATE_BITS-1:0] sched_slew_state;
  input wire slew_busy;
  input wire sched_slew_cl_busy;
  output wire sched_cmd_slew_begin;
  output wire sched_cmd_cl;
  output wire sched_cmd_overlay;
  output wire sched_cmd_inflight;
  output wire sched_cmd_ctx_read;
  output wire sched_cmd_ctx_write;
  output wire [ML_CTX_ADDR_BITS-1:0] sched_cmd_ctx_address;
  output wire [ML_CTX_WORD_BITS-1:0] sched_cmd_ctx_write_data;
  input wire [ML_CTX_WORD_BITS-1:0] sched_ctx_data_s2;
  output wire slew_load_valid;
  output wire [ML_CTX_INDEX_BITS-1:0] slew_load_index;
  output wire slew_start;
  output wire slew_init;
  output wire [ML_CHANNEL_BITS-1:0] slew_channel;
  output wire [ML_SLEW_BITS-1:0] slew_count;
  output wire [CMD_ARGUMENT_BITS-1:0] slew_args;
  output wire host_result_valid;
  output wire [RESULT_BITS-1:0] host_result_data;
  output wire loop_result_valid;
  output wire [RESULT_BITS-1:0] loop_result_data;
  output wire [ML_AXIL_DATA_BITS-1:0] sched_cmd_status;
  output wire [ML_AXIL_DATA_BITS-1:0] sched_reject_count;
  output wire [ML_AXIL_DATA_BITS-1:0] sched_stale_count;
  output wire sched_reject_event;
  output wire sched_weil_busy;

  localparam integer LANE_BITS = ML_CTX_LANE_BITS;
  localparam integer PERIOD_BITS = PBUS_SEC0_LSB - PBUS_PERIOD_MS_LSB;
  localparam integer INIT_STATE_BITS = ML_LFSR_BITS;
  localparam integer NCO_LANE_BASE = CTX_W_NCO_PENDING * ML_CTX_LANES;
  localparam [CMD_LANE_BITS-1:0] LANE_CORR_FIRST = CTX_W_CORR[CMD_LANE_BITS-1:0] << 2;
  localparam [CMD_LANE_BITS-1:0] LANE_CORR_LAST = LANE_CORR_FIRST + 6'd3;
  localparam [ML_CTX_INDEX_BITS-1:0] LOAD_LAST = ML_CTX_WORDS[ML_CTX_INDEX_BITS-1:0] - 1'b1;
  localparam [CMD_LANE_BITS-1:0] LANE_CFG = CTX_LANE_CFG[CMD_LANE_BITS-1:0];
  localparam [CMD_LANE_BITS-1:0] LANE_INIT0 = CTX_LANE_INIT0[CMD_LANE_BITS-1:0];
  localparam [CMD_LANE_BITS-1:0] LANE_INIT1 = CTX_LANE_INIT1[CMD_LANE_BITS-1:0];
  localparam [CMD_LANE_BITS-1:0] LANE_INIT2 = CTX_LANE_INIT2[CMD_LANE_BITS-1:0];
  localparam [CMD_LANE_BITS-1:0] LANE_WEIL = CTX_LANE_WEIL[CMD_LANE_BITS-1:0];
  localparam [CMD_LANE_BITS-1:0] LANE_COUNT = CTX_LANES[CMD_LANE_BITS-1:0];
  localparam [ML_CHANNEL_BITS-1:0] CHANNEL_LAST = ML_CHANNELS[ML_CHANNEL_BITS-1:0] - 1'b1;
  localparam [CFG_DITHER_BITS-1:0] DITHER_MAX = ML_DITHER_SHIFT_MAX[CFG_DITHER_BITS-1:0];
  localparam signed [ML_OFFSET_BITS-1:0] OFFSET_MAX = ML_OFFSET_LIMIT[ML_OFFSET_BITS-1:0];
  localparam [ML_CTX_INDEX_BITS-1:0] WORD_CONFIG = CTX_W_CONFIG[ML_CTX_INDEX_BITS-1:0];
  localparam [ML_CTX_INDEX_BITS-1:0] WORD_NCO = CTX_W_NCO_PENDING[ML_CTX_INDEX_BITS-1:0];
  localparam [1:0] SLEW_WAIT_LAST = 2;
  localparam [ML_CTX_ADDR_BITS-1:0] WEIL_BASE = CTX_WEIL_BASE[ML_CTX_ADDR_BITS-1:0];
  localparam integer WEIL_ROW_BITS = ML_CHANNEL_BITS - 2;  // channel / 4
  localparam integer OVERLAY_SLEW_FLAG_BIT = CL_SLEW_FLAG_BIT - 1;  // with bit 23: overlay bits
  localparam integer PROFILE_VECTOR_BITS = ML_CHANNELS * ML_PROFILE_BITS;
  localparam integer NCO_BLOCK_LANE_BITS = NCO_MOVE_LSB + 2;  // block and code move

  // CMD_STATUS FIELDS
  localparam integer STATUS_OP_LSB = 4;
  localparam integer STATUS_CHANNEL_LSB = 8;
  localparam integer STATUS_SOURCE_BIT = 13;
  localparam integer STATUS_COUNT_LSB = 16;
  localparam integer COUNT_BITS = 32 - STATUS_COUNT_LSB;

  // HEAD FIELDS
  wire [CMD_OP_BITS-1:0] sched_cmd_head_op = sched_queue_head[CMD_OP_LSB+:CMD_OP_BITS];
  wire [  ML_CHANNEL_BITS-1:0] sched_cmd_head_channel =
      sched_queue_head[CMD_CHANNEL_LSB+:ML_CHANNEL_BITS];
  wire [CMD_LANE_BITS-1:0] sched_cmd_head_lane = sched_queue_head[CMD_LANE_LSB+:CMD_LANE_BITS];
  wire [ML_GENERATION_BITS-1:0] sched_cmd_head_generation =
      sched_queue_head[CMD_GENERATION_LSB+:ML_GENERATION_BITS];
  wire sched_cmd_head_loop = sched_queue_head[CMD_SOURCE_BIT];
  wire [LANE_BITS-1:0] sched_cmd_head_data = sched_queue_head[CMD_DATA_LSB+:LANE_BITS];
  wire [LANE_BITS-1:0] sched_cmd_head_arg0 = sched_queue_head[CMD_ARG0_LSB+:LANE_BITS];
  wire [LANE_BITS-1:0] sched_cmd_head_arg1 = sched_queue_head[CMD_ARG1_LSB+:LANE_BITS];

  wire sched_cmd_is_write = sched_cmd_head_op == CMD_WRITE;
  wire sched_cmd_is_init = sched_cmd_head_op == CMD_INIT;
  wire sched_cmd_is_slew = sched_cmd_head_op == CMD_SLEW;
  wire sched_cmd_is_start = sched_cmd_head_op == CMD_START;
  wire sched_cmd_is_nco = sched_cmd_head_op == CMD_NCO;
  wire sched_cmd_is_read = sched_cmd_head_op == CMD_READ;
  wire sched_cmd_is_cl = sched_cmd_head_op == CMD_CL_PHASE;
  wire sched_cmd_is_overlay = sched_cmd_head_op == CMD_OVERLAY;
  wire sched_cmd_is_entry = sched_cmd_is_cl || sched_cmd_is_overlay;
  wire sched_cmd_lane_weil = sched_cmd_head_lane == LANE_WEIL;
  wire sched_cmd_lane_corr = sched_cmd_head_lane >= LANE_CORR_FIRST &&
      sched_cmd_head_lane <= LANE_CORR_LAST;

  // DUMP PERIOD RULE
  // A dump period d is legal when d divides the code period or the code
  // period divides d. Every d divides a code period of 0.
  function automatic period_legal;
    input [PERIOD_BITS-1:0] dump_ms;
    input [PERIOD_BITS-1:0] period_ms;
    integer dump_value;
    integer period_value;
    begin
      period_legal = 1'b0;
      for (dump_value = 1; dump_value <= ML_DUMP_MS_MAX; dump_value = dump_value + 1) begin
        for (
            period_value = 0; period_value < (1 << PERIOD_BITS); period_value = period_value + 1
        ) begin
          if (dump_ms == dump_value[PERIOD_BITS-1:0] && period_ms == period_value[PERIOD_BITS-1:0] &&
              ((period_value % dump_value) == 0 ||
               (period_value != 0 && (dump_value % period_value) == 0))) begin
            period_legal = 1'b1;
          end
        end
      end
    end
  endfunction

  // SUBCARRIER RULE
  // A gated correlator needs a BPSK arm (modulation 0 or 3), and the
  // BOC(1,1)-only bit a TMBOC arm.
  function automatic subcarrier_legal;
    input [CORR_FIELD_BITS-1:0] field;
    input [MODULATION_BITS-1:0] modulation0;
    input [MODULATION_BITS-1:0] modulation1;
    reg [MODULATION_BITS-1:0] modulation;
    begin
      modulation = field[CORR_ARM_BIT] ? modulation1 : modulation0;
      subcarrier_legal = !(field[CORR_KIND_BIT] && (modulation == MOD_BOC11 ||
                                                    modulation == MOD_TMBOC)) &&
          !(field[CORR_BOC11_BIT] && modulation != MOD_TMBOC);
    end
  endfunction

  // CORRELATOR FIELD RULE
  function automatic offset_legal;
    input signed [ML_OFFSET_BITS-1:0] offset;
    begin
      offset_legal = offset >= -OFFSET_MAX && offset <= OFFSET_MAX;
    end
  endfunction

  // CHANNEL PROFILES
  // Each channel's profile index follows its accepted CFG writes, for the
  // checks below and for the table write lock.
  reg [PROFILE_VECTOR_BITS-1:0] sched_cmd_profiles;

  wire [ML_PROFILE_BITS-1:0] sched_cmd_chan_profile =
      sched_cmd_profiles[ML_PROFILE_BITS*sched_cmd_head_channel+:ML_PROFILE_BITS];
  wire sched_cmd_chan_weil = profile_bus[PBUS_BITS*sched_cmd_chan_profile+PBUS_WEIL_ARMS_LSB+:2] != 2'b00;
  wire [MODULATION_BITS-1:0] sched_cmd_mod0 =
      profile_bus[PBUS_BITS*sched_cmd_chan_profile+PBUS_MOD0_LSB+:MODULATION_BITS];
  wire [MODULATION_BITS-1:0] sched_cmd_mod1 =
      profile_bus[PBUS_BITS*sched_cmd_chan_profile+PBUS_MOD1_LSB+:MODULATION_BITS];
  wire [WEIL_LENGTH_BITS-1:0] sched_cmd_weil_length =
      profile_bus[PBUS_BITS*sched_cmd_chan_profile+PBUS_WEIL_LENGTH_LSB+:WEIL_LENGTH_BITS];
  wire [OVERLAY_COUNT_BITS-1:0] sched_cmd_overlay_length =
      profile_bus[PBUS_BITS*sched_cmd_chan_profile+PBUS_OVERLAY_LENGTH_LSB+:OVERLAY_COUNT_BITS];

  // VALUE CHECKS
  wire [ML_PROFILE_BITS-1:0] sched_cmd_profile = sched_cmd_head_data[CFG_PROFILE_LSB+:ML_PROFILE_BITS];
  wire [PERIOD_BITS-1:0] sched_cmd_period_ms =
      profile_bus[PBUS_BITS*sched_cmd_profile+PBUS_PERIOD_MS_LSB+:PERIOD_BITS];
  wire [PERIOD_BITS-1:0] sched_cmd_dump_ms = sched_cmd_head_data[CFG_DUMP_MS_LSB+:ML_DUMP_MS_BITS];
  wire [CFG_DITHER_BITS-1:0] sched_cmd_dither = sched_cmd_head_data[CFG_DITHER_LSB+:CFG_DITHER_BITS];
  wire sched_cmd_cfg_legal = sched_cmd_head_data[LANE_BITS-1:CFG_USED_BITS] == 0 && period_legal(
      sched_cmd_dump_ms, sched_cmd_period_ms
  ) && sched_cmd_dither <= DITHER_MAX;
  wire sched_cmd_init_legal = sched_cmd_head_data[LANE_BITS-1:INIT_STATE_BITS] == 0;
  wire [CORR_FIELD_BITS-1:0] sched_cmd_corr_low = sched_cmd_head_data[CORR_FIELD_BITS-1:0];
  wire [CORR_FIELD_BITS-1:0] sched_cmd_corr_high = sched_cmd_head_data[LANE_BITS-1:CORR_FIELD_BITS];
  wire sched_cmd_corr_legal = sched_cmd_corr_low[CORR_FIELD_BITS-1:CORR_USED_BITS] == 0 &&
      sched_cmd_corr_high[CORR_FIELD_BITS-1:CORR_USED_BITS] == 0 &&
      offset_legal(
      sched_cmd_corr_low[CORR_OFFSET_LSB+:ML_OFFSET_BITS]
  ) && offset_legal(
      sched_cmd_corr_high[CORR_OFFSET_LSB+:ML_OFFSET_BITS]
  );
  wire sched_cmd_corr_fits = subcarrier_legal(
      sched_cmd_corr_low, sched_cmd_mod0, sched_cmd_mod1
  ) && subcarrier_legal(
      sched_cmd_corr_high, sched_cmd_mod0, sched_cmd_mod1
  );

  // Weil parameters of lane 8 or 40, checked in Weil mode only
  wire [WEIL_INDEX_BITS-1:0] sched_cmd_weil_w = sched_cmd_head_data[WEIL_W_LSB+:WEIL_INDEX_BITS];
  wire [WEIL_INSERT_BITS-1:0] sched_cmd_weil_p = sched_cmd_head_data[WEIL_P_LSB+:WEIL_INSERT_BITS];
  wire sched_cmd_weil_fits = !sched_cmd_chan_weil || (sched_cmd_weil_w != 0 &&
      {1'b0, sched_cmd_weil_w} < sched_cmd_weil_length && sched_cmd_weil_p != 0 &&
      sched_cmd_weil_p <= sched_cmd_weil_length);

  // Overlay request
  wire [OVERLAY_COUNT_BITS-1:0] sched_cmd_overlay_bit = sched_cmd_head_data[OVL_BIT_LSB+:OVERLAY_COUNT_BITS];
  wire sched_cmd_overlay_legal = sched_cmd_chan_weil &&
      sched_cmd_head_data[OVL_FIELD_BITS-1:OVL_BIT_LSB+OVERLAY_COUNT_BITS] == 0 &&
      (sched_cmd_overlay_length == 0 || sched_cmd_overlay_bit < sched_cmd_overlay_length);

  // Code move of an NCO update
  wire sched_cmd_nco_legal = sched_cmd_head_data[NCO_MOVE_LSB+:2] != 2'b10;
  wire sched_cmd_slew_legal = sched_cmd_head_data[LANE_BITS-1:ML_SLEW_BITS] == 0;
  wire [CL_PHASE_BITS-1:0] sched_cmd_cl_phase = sched_cmd_head_data[CL_PHASE_LSB+:CL_PHASE_BITS];
  wire sched_cmd_cl_legal = !sched_cmd_chan_weil &&
      sched_cmd_head_data[CL_FIELD_BITS-1:CL_PHASE_BITS] == 0 &&
      sched_cmd_cl_phase <= CL_PHASE_LAST[CL_PHASE_BITS-1:0];

  reg sched_cmd_write_value_legal;
  always @(*) begin
    case (sched_cmd_head_lane)
      LANE_CFG: sched_cmd_write_value_legal = sched_cmd_cfg_legal;
      LANE_INIT0, LANE_INIT1: sched_cmd_write_value_legal = sched_cmd_init_legal;
      LANE_INIT2, LANE_WEIL:
      sched_cmd_write_value_legal = sched_cmd_init_legal && sched_cmd_weil_fits;
      default: sched_cmd_write_value_legal = sched_cmd_corr_legal && sched_cmd_corr_fits;
    endcase
  end

  wire sched_cmd_write_lane_open = sched_cmd_head_lane == LANE_CFG ||
      sched_cmd_head_lane == LANE_INIT0 || sched_cmd_head_lane == LANE_INIT1 ||
      sched_cmd_head_lane == LANE_INIT2 || sched_cmd_lane_corr || sched_cmd_lane_weil;

  wire sched_cmd_channel_bad = sched_cmd_head_channel > CHANNEL_LAST;
  wire sched_cmd_lane_bad = (sched_cmd_is_write && !sched_cmd_write_lane_open) ||
      (sched_cmd_is_read && sched_cmd_head_lane >= LANE_COUNT);
  wire sched_cmd_value_bad = (sched_cmd_is_write && !sched_cmd_write_value_legal) ||
      (sched_cmd_is_slew && !sched_cmd_slew_legal) || (sched_cmd_is_cl && !sched_cmd_cl_legal) ||
      (sched_cmd_is_overlay && !sched_cmd_overlay_legal) ||
      (sched_cmd_is_nco && !sched_cmd_nco_legal);
  wire sched_cmd_unsupported = sched_cmd_head_op > CMD_OVERLAY;

  // CONTEXT WORD OF THE COMMAND
  reg [ML_CTX_INDEX_BITS-1:0] sched_cmd_word;
  always @(*) begin
    case (sched_cmd_head_op)
      CMD_WRITE, CMD_READ: sched_cmd_word = sched_cmd_head_lane[ML_CTX_INDEX_BITS+1:2];
      CMD_NCO: sched_cmd_word = WORD_NCO;
      default: sched_cmd_word = WORD_CONFIG;
    endcase
  end

  wire [ML_CTX_ADDR_BITS-1:0] sched_cmd_channel_wide = {
    {(ML_CTX_ADDR_BITS - ML_CHANNEL_BITS) {1'b0}}, sched_cmd_head_channel
  };
  wire [ML_CTX_ADDR_BITS-1:0] sched_cmd_context_address = (sched_cmd_channel_wide << 3) +
      (sched_cmd_channel_wide << 1) + {{(ML_CTX_ADDR_BITS - ML_CTX_INDEX_BITS) {1'b0}}, sched_cmd_word};

  // Lane 40 of channel c is lane c mod 4 of word 240 + c / 4.
  wire sched_cmd_weil_access = sched_cmd_lane_weil && (sched_cmd_is_write || sched_cmd_is_read);
  wire [ML_CTX_ADDR_BITS-1:0] sched_cmd_weil_address = WEIL_BASE | {
    {(ML_CTX_ADDR_BITS - WEIL_ROW_BITS) {1'b0}}, sched_cmd_head_channel[ML_CHANNEL_BITS-1:2]
  };
  wire [ML_CTX_ADDR_BITS-1:0] sched_cmd_address = sched_cmd_weil_access ?
      sched_cmd_weil_address : sched_cmd_context_address;
  wire [1:0] sched_cmd_lane_slot = sched_cmd_weil_access ? sched_cmd_head_channel[1:0] :
      sched_cmd_head_lane[1:0];

  // STAGE 1 REGISTERS
  reg [CMDP_STATE_BITS-1:0] sched_cmd_state;
  reg sched_cmd_channel_bad_s1;
  reg sched_cmd_lane_bad_s1;
  reg sched_cmd_value_bad_s1;
  reg sched_cmd_unsupported_s1;
  reg [ML_CTX_ADDR_BITS-1:0] sched_cmd_address_s1;
  reg [CMD_STATUS_BITS-1:0] sched_cmd_status_s1;

  // The checks are taken again in every waiting cycle, so a profile
  // committed meanwhile is the one used.
  always @(posedge clk) begin
    if (sched_cmd_state == CMDP_IDLE || sched_cmd_state == CMDP_CHECK) begin
      sched_cmd_channel_bad_s1 <= sched_cmd_channel_bad;
      sched_cmd_lane_bad_s1 <= sched_cmd_lane_bad;
      sched_cmd_value_bad_s1 <= sched_cmd_value_bad;
      sched_cmd_unsupported_s1 <= sched_cmd_unsupported;
    end
  end

  // STATE CHECKS
  // Run states change outside the window only, so a check made when the
  // command starts still holds when it writes.
  wire sched_cmd_disabled = sched_chan_state == RUN_DISABLED;
  wire sched_cmd_profile_change = sched_cmd_head_lane == LANE_CFG &&
      sched_cmd_profile != sched_cmd_chan_profile;
  wire sched_cmd_parked = sched_chan_state == RUN_PARKED;
  reg sched_cmd_state_legal;
  always @(*) begin
    case (sched_cmd_head_op)
      CMD_WRITE:
      sched_cmd_state_legal = sched_cmd_lane_corr || sched_cmd_disabled ||
          (sched_cmd_parked && !(sched_cmd_profile_change && sched_chan_tracked));
      CMD_ENABLE: sched_cmd_state_legal = sched_cmd_disabled;
      CMD_DISABLE, CMD_NCO: sched_cmd_state_legal = !sched_cmd_disabled;
      CMD_PARK:
      sched_cmd_state_legal = sched_cmd_parked || sched_chan_state == RUN_READY ||
          sched_chan_state == RUN_ACTIVE;
      CMD_INIT, CMD_SLEW, CMD_START: sched_cmd_state_legal = sched_cmd_parked;
      CMD_CL_PHASE, CMD_OVERLAY:
      sched_cmd_state_legal = sched_cmd_parked || sched_chan_state == RUN_ACTIVE;
      default: sched_cmd_state_legal = 1'b1;
    endcase
  end

  wire sched_cmd_slew_engaged = sched_slew_state != SLEWC_IDLE || slew_busy;
  wire sched_cmd_busy = ((sched_cmd_is_init || sched_cmd_is_slew) && sched_cmd_slew_engaged) ||
      (sched_cmd_is_entry && (sched_cmd_slew_engaged || sched_slew_cl_busy));
  wire sched_cmd_stale = sched_cmd_head_loop && sched_cmd_head_generation != sched_chan_generation;

  reg [CMD_STATUS_BITS-1:0] sched_cmd_verdict;
  always @(*) begin
    if (sched_cmd_channel_bad_s1) begin
      sched_cmd_verdict = CMD_BAD_VALUE;
    end else if (sched_cmd_stale) begin
      sched_cmd_verdict = CMD_STALE;
    end else if (sched_cmd_unsupported_s1) begin
      sched_cmd_verdict = CMD_UNSUPPORTED;
    end else if (sched_cmd_lane_bad_s1) begin
      sched_cmd_verdict = CMD_BAD_VALUE;
    end else if (!sched_cmd_state_legal) begin
      sched_cmd_verdict = CMD_BAD_STATE;
    end else if (sched_cmd_busy) begin
      sched_cmd_verdict = CMD_BUSY;
    end else if (sched_cmd_value_bad_s1) begin
      sched_cmd_verdict = CMD_BAD_VALUE;
    end else begin
      sched_cmd_verdict = CMD_OK;
    end
  end

  // RESET HOLD
  // No command starts in the first ML_GEN_CLEAR_CYCLES cycles after reset,
  // so ml_loop and ml_sym see no generation event while they clear theirs.
  localparam integer HOLD_BITS = 6;
  localparam [HOLD_BITS-1:0] HOLD_LAST = ML_GEN_CLEAR_CYCLES[HOLD_BITS-1:0];

  reg [HOLD_BITS-1:0] sched_cmd_hold_count;
  wire sched_cmd_open = sched_cmd_hold_count == HOLD_LAST;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sched_cmd_hold_count <= {HOLD_BITS{1'b0}};
    end else if (!sched_cmd_open) begin
      sched_cmd_hold_count <= sched_cmd_hold_count + 1'b1;
    end
  end

  // SEQUENCE
  // Every context access starts in the sequencer window, which keeps the
  // port free for the two cycles a read-merge-write needs.
  wire sched_cmd_go = sched_cmd_state == CMDP_CHECK && sched_seq_window &&
      sched_slew_state != SLEWC_STORE;
  wire sched_cmd_accept = sched_cmd_go && sched_cmd_verdict == CMD_OK;
  wire sched_cmd_needs_read = sched_cmd_is_read || sched_cmd_is_write || sched_cmd_is_start ||
      sched_cmd_is_nco;
  wire sched_cmd_to_slew = sched_cmd_is_init || sched_cmd_is_slew || sched_cmd_is_entry;
  wire sched_cmd_load_read = sched_cmd_state == CMDP_SLEW_LOAD && sched_seq_window;

  reg [ML_CTX_INDEX_BITS-1:0] sched_cmd_load_index;
  reg [ML_CTX_ADDR_BITS-1:0] sched_cmd_load_address;
  reg [1:0] sched_cmd_wait_count;
  reg sched_cmd_load_s1;
  reg [ML_CTX_INDEX_BITS-1:0] sched_cmd_load_index_s1;
  reg sched_cmd_load_s2;
  reg [ML_CTX_INDEX_BITS-1:0] sched_cmd_load_index_s2;
  reg [CL_CHIPS_BITS-1:0] sched_cmd_cl_chips;  // 20,460 j, formed during the loads

  wire sched_cmd_finish_now = (sched_cmd_go && (sched_cmd_verdict != CMD_OK ||
      (!sched_cmd_needs_read && !sched_cmd_to_slew))) ||
      sched_cmd_state == CMDP_FINISH ||
      (sched_cmd_state == CMDP_SLEW_WAIT && sched_cmd_wait_count == SLEW_WAIT_LAST);
  wire sched_cmd_write_now = sched_cmd_state == CMDP_FINISH && !sched_cmd_is_read;
  wire sched_cmd_commit_now = (sched_cmd_accept && !sched_cmd_needs_read) || sched_cmd_write_now;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sched_cmd_state <= CMDP_IDLE;
      sched_cmd_wait_count <= 2'd0;
      sched_cmd_load_index <= {ML_CTX_INDEX_BITS{1'b0}};
      sched_cmd_load_s1 <= 1'b0;
      sched_cmd_load_s2 <= 1'b0;
    end else begin
      sched_cmd_load_s1 <= sched_cmd_load_read;
      sched_cmd_load_s2 <= sched_cmd_load_s1;
      case (sched_cmd_state)
        CMDP_IDLE: begin
          if (sched_queue_valid && sched_cmd_open) begin
            sched_cmd_state <= CMDP_CHECK;
          end
        end

        CMDP_CHECK: begin
          if (sched_cmd_go) begin
            if (sched_cmd_verdict != CMD_OK) begin
              sched_cmd_state <= CMDP_IDLE;
            end else if (sched_cmd_needs_read) begin
              sched_cmd_state <= CMDP_WAIT;
            end else if (sched_cmd_to_slew) begin
              sched_cmd_state <= CMDP_SLEW_LOAD;
              sched_cmd_load_index <= {ML_CTX_INDEX_BITS{1'b0}};
            end else begin
              sched_cmd_state <= CMDP_IDLE;
            end
          end
        end

        CMDP_WAIT: begin
          sched_cmd_state <= CMDP_FINISH;
        end

        CMDP_SLEW_LOAD: begin
          if (sched_cmd_load_read) begin
            sched_cmd_load_index <= sched_cmd_load_index + 1'b1;
            if (sched_cmd_load_index == LOAD_LAST) begin
              sched_cmd_state <= CMDP_SLEW_WAIT;
              sched_cmd_wait_count <= 2'd0;
            end
          end
        end

        CMDP_SLEW_WAIT: begin
          sched_cmd_wait_count <= sched_cmd_wait_count + 1'b1;
          if (sched_cmd_wait_count == SLEW_WAIT_LAST) begin
            sched_cmd_state <= CMDP_IDLE;
          end
        end

        default: begin
          sched_cmd_state <= CMDP_IDLE;
        end
      endcase
    end
  end

  always @(posedge clk) begin
    if (sched_cmd_state == CMDP_IDLE) begin
      sched_cmd_address_s1 <= sched_cmd_address;
    end
    if (sched_cmd_go) begin
      sched_cmd_status_s1 <= sched_cmd_verdict;
    end
    if (sched_cmd_state == CMDP_CHECK) begin
      sched_cmd_load_address <= sched_cmd_address_s1;
    end else if (sched_cmd_load_read) begin
      sched_cmd_load_address <= sched_cmd_load_address + 1'b1;
    end
    sched_cmd_load_index_s1 <= sched_cmd_load_index;
    sched_cmd_load_index_s2 <= sched_cmd_load_index_s1;
    sched_cmd_cl_chips <= sched_cmd_cl_phase * CL_PHASE_CHIPS[CL_CHIPS_BITS-1:0];
  end

  // MERGE
  // The macro has no write mask, so a lane write rewrites the whole word
  // read two cycles earlier.
  reg [ML_CTX_WORD_BITS-1:0] sched_cmd_merged;
  always @(*) begin
    sched_cmd_merged = sched_ctx_data_s2;
    case (sched_cmd_head_op)
      CMD_START: begin
        sched_cmd_merged[LANE_BITS*CTX_LANE_START+:LANE_BITS] = {
          {(LANE_BITS - ML_BLOCK_TAG_BITS) {1'b0}}, sched_cmd_head_data[ML_BLOCK_TAG_BITS-1:0]
        };
      end
      CMD_NCO: begin
        sched_cmd_merged[LANE_BITS*(CTX_LANE_PEND_CARRIER-NCO_LANE_BASE)+:LANE_BITS] = sched_cmd_head_arg0;
        sched_cmd_merged[LANE_BITS*(CTX_LANE_PEND_CODE-NCO_LANE_BASE)+:LANE_BITS] = sched_cmd_head_arg1;
        sched_cmd_merged[LANE_BITS*(CTX_LANE_PEND_BLOCK-NCO_LANE_BASE)+:LANE_BITS] = {
          {(LANE_BITS - NCO_BLOCK_LANE_BITS) {1'b0}}, sched_cmd_head_data[NCO_BLOCK_LANE_BITS-1:0]
        };
      end
      default: begin
        sched_cmd_merged[LANE_BITS*sched_cmd_lane_slot+:LANE_BITS] = sched_cmd_head_data;
      end
    endcase
  end

  wire [LANE_BITS-1:0] sched_cmd_read_lane = sched_ctx_data_s2[LANE_BITS*sched_cmd_lane_slot+:LANE_BITS];

  // RESULTS
  reg sched_cmd_host_valid_r;
  reg sched_cmd_loop_valid_r;
  reg [RESULT_BITS-1:0] sched_cmd_result;
  reg [31:0] sched_cmd_status_r;
  reg [COUNT_BITS-1:0] sched_cmd_executed;
  reg [31:0] sched_cmd_rejects;
  reg [31:0] sched_cmd_stales;
  reg sched_cmd_reject_pulse;

  wire [CMD_STATUS_BITS-1:0] sched_cmd_final_status = sched_cmd_go ? sched_cmd_verdict :
      sched_cmd_status_s1;
  wire sched_cmd_rejected = sched_cmd_finish_now && sched_cmd_final_status != CMD_OK &&
      sched_cmd_final_status != CMD_STALE;
  wire sched_cmd_dropped = sched_cmd_finish_now && sched_cmd_final_status == CMD_STALE;
  wire [COUNT_BITS-1:0] sched_cmd_executed_next = sched_cmd_executed + 1'b1;

  always @(posedge clk) begin
    if (sched_cmd_finish_now) begin
      sched_cmd_result <= {RESULT_BITS{1'b0}};
      sched_cmd_result[RESULT_STATUS_LSB+:CMD_STATUS_BITS] <= sched_cmd_final_status;
      sched_cmd_result[RESULT_OP_LSB+:CMD_OP_BITS] <= sched_cmd_head_op;
      sched_cmd_result[RESULT_CHANNEL_LSB+:ML_CHANNEL_BITS] <= sched_cmd_head_channel;
      sched_cmd_result[RESULT_SOURCE_BIT] <= sched_cmd_head_loop;
      if (sched_cmd_state == CMDP_FINISH && sched_cmd_is_read) begin
        sched_cmd_result[RESULT_DATA_LSB+:LANE_BITS] <= sched_cmd_read_lane;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sched_cmd_host_valid_r <= 1'b0;
      sched_cmd_loop_valid_r <= 1'b0;
      sched_cmd_status_r <= 32'd0;
      sched_cmd_executed <= {COUNT_BITS{1'b0}};
      sched_cmd_rejects <= 32'd0;
      sched_cmd_stales <= 32'd0;
      sched_cmd_reject_pulse <= 1'b0;
    end else begin
      sched_cmd_host_valid_r <= sched_cmd_finish_now && !sched_cmd_head_loop;
      sched_cmd_loop_valid_r <= sched_cmd_finish_now && sched_cmd_head_loop;
      sched_cmd_reject_pulse <= sched_cmd_rejected;
      if (sched_cmd_finish_now) begin
        sched_cmd_executed <= sched_cmd_executed_next;
        sched_cmd_status_r <= 32'd0;
        sched_cmd_status_r[CMD_STATUS_BITS-1:0] <= sched_cmd_final_status;
        sched_cmd_status_r[STATUS_OP_LSB+:CMD_OP_BITS] <= sched_cmd_head_op;
        sched_cmd_status_r[STATUS_CHANNEL_LSB+:ML_CHANNEL_BITS] <= sched_cmd_head_channel;
        sched_cmd_status_r[STATUS_SOURCE_BIT] <= sched_cmd_head_loop;
        sched_cmd_status_r[STATUS_COUNT_LSB+:COUNT_BITS] <= sched_cmd_executed_next;
      end
      if (sched_cmd_rejected && sched_cmd_rejects != 32'hFFFF_FFFF) begin
        sched_cmd_rejects <= sched_cmd_rejects + 32'd1;
      end
      if (sched_cmd_dropped && sched_cmd_stales != 32'hFFFF_FFFF) begin
        sched_cmd_stales <= sched_cmd_stales + 32'd1;
      end
    end
  end

  // PROFILE FLOPS AND TABLE LOCK
  wire sched_cmd_cfg_write = sched_cmd_write_now && sched_cmd_is_write &&
      sched_cmd_head_lane == LANE_CFG;
  reg [ML_PROFILES-1:0] sched_cmd_weil_profiles;
  reg sched_cmd_weil_busy_r;
  reg sched_cmd_weil_found;
  integer profile_index;
  integer weil_channel;

  always @(*) begin
    for (profile_index = 0; profile_index < ML_PROFILES; profile_index = profile_index + 1) begin
      sched_cmd_weil_profiles[profile_index] =
          profile_bus[PBUS_BITS*profile_index+PBUS_WEIL_ARMS_LSB+:2] != 2'b00;
    end
    sched_cmd_weil_found = 1'b0;
    for (weil_channel = 0; weil_channel < ML_CHANNELS; weil_channel = weil_channel + 1) begin
      sched_cmd_weil_found = sched_cmd_weil_found || (sched_chan_enabled[weil_channel] &&
          sched_cmd_weil_profiles[sched_cmd_profiles[ML_PROFILE_BITS*weil_channel+:ML_PROFILE_BITS]]);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sched_cmd_profiles <= {PROFILE_VECTOR_BITS{1'b0}};
      sched_cmd_weil_busy_r <= 1'b0;
    end else begin
      sched_cmd_weil_busy_r <= sched_cmd_weil_found;
      if (sched_cmd_cfg_write) begin
        sched_cmd_profiles[ML_PROFILE_BITS*sched_cmd_head_channel+:ML_PROFILE_BITS] <=
            sched_cmd_profile;
      end
    end
  end

  // OUTPUTS
  assign sched_cmd_pop = sched_cmd_finish_now;
  assign sched_cmd_commit = sched_cmd_commit_now;
  assign sched_cmd_channel = sched_cmd_head_channel;
  assign sched_cmd_op = sched_cmd_head_op;
  assign sched_cmd_start_block = sched_cmd_head_data[ML_BLOCK_TAG_BITS-1:0];
  assign sched_cmd_slew_begin = sched_cmd_accept && sched_cmd_to_slew;
  assign sched_cmd_cl = sched_cmd_is_entry;
  assign sched_cmd_overlay = sched_cmd_is_overlay;
  assign sched_cmd_inflight = sched_cmd_state == CMDP_WAIT || sched_cmd_state == CMDP_FINISH;

  assign sched_cmd_ctx_read = (sched_cmd_accept && sched_cmd_needs_read) || sched_cmd_load_read;
  assign sched_cmd_ctx_write = sched_cmd_write_now;
  assign sched_cmd_ctx_address = sched_cmd_state == CMDP_SLEW_LOAD ? sched_cmd_load_address :
      sched_cmd_address_s1;
  assign sched_cmd_ctx_write_data = sched_cmd_merged;

  assign slew_load_valid = sched_cmd_load_s2;
  assign slew_load_index = sched_cmd_load_index_s2;
  assign slew_start = sched_cmd_state == CMDP_SLEW_WAIT && sched_cmd_wait_count == SLEW_WAIT_LAST;
  assign slew_init = sched_cmd_is_init || sched_cmd_is_entry;
  assign slew_channel = sched_cmd_head_channel;
  assign slew_count = sched_cmd_is_slew ? sched_cmd_head_data[ML_SLEW_BITS-1:0] :
      sched_cmd_is_cl ? {1'b1, {(ML_SLEW_BITS - 1 - CL_CHIPS_BITS) {1'b0}}, sched_cmd_cl_chips} :
      sched_cmd_is_overlay ? {
    2'b11, {(OVERLAY_SLEW_FLAG_BIT - OVERLAY_COUNT_BITS) {1'b0}}, sched_cmd_overlay_bit
  } : {ML_SLEW_BITS{1'b0}};
  assign slew_args = sched_queue_head[CMD_ARG0_LSB+:3*LANE_BITS];

  assign host_result_valid = sched_cmd_host_valid_r;
  assign host_result_data = sched_cmd_result;
  assign loop_result_valid = sched_cmd_loop_valid_r;
  assign loop_result_data = sched_cmd_result;
  assign sched_cmd_status = sched_cmd_status_r;
  assign sched_reject_count = sched_cmd_rejects;
  assign sched_stale_count = sched_cmd_stales;
  assign sched_reject_event = sched_cmd_reject_pulse;
  assign sched_weil_busy = sched_cmd_weil_busy_r;

endmodule
