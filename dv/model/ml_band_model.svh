class ml_command;
  bit [CMD_OP_BITS-1:0] op;
  int channel;
  int lane;
  bit [31:0] data;  // WRITE value, SLEW count, START and NCO block
  bit [31:0] arg[3];
  bit source;  // 0 host, 1 loop processor
  bit [ML_GENERATION_BITS-1:0] generation;

  // Command word as on host_cmd_data. The data written to the channel window
  // (WRITE value, SLEW count, START and NCO block) travels in argument 2.
  function void from_word(bit [CMD_BITS-1:0] word);
    arg[0] = word[CMD_ARG0_LSB+:32];
    arg[1] = word[CMD_ARG1_LSB+:32];
    arg[2] = word[CMD_ARG2_LSB+:32];
    lane = int'(word[CMD_LANE_LSB+:CMD_LANE_BITS]);
    channel = int'(word[CMD_CHANNEL_LSB+:ML_CHANNEL_BITS]);
    op = word[CMD_OP_LSB+:CMD_OP_BITS];
    generation = word[CMD_GENERATION_LSB+:ML_GENERATION_BITS];
    source = word[CMD_SOURCE_BIT];
    data = arg[2];
  endfunction
endclass

class ml_band_model;
  int band;
  ml_engine_model engine;
  ml_ctx ctx[ML_CHANNELS];
  bit [RUN_STATE_BITS-1:0] state[ML_CHANNELS];
  bit [ML_GENERATION_BITS-1:0] generation[ML_CHANNELS];
  bit pending[ML_CHANNELS];
  bit replaced[ML_CHANNELS];
  bit disable_pending[ML_CHANNELS];
  bit activate_due[ML_CHANNELS];
  bit overrun_due[ML_CHANNELS];
  bit in_engine[ML_CHANNELS];
  bit activated[ML_CHANNELS];  // active at some time since the last ENABLE

  // Slew engine, finished at once unless defer_slew is set
  bit defer_slew;
  bit slew_busy;
  int slew_channel;
  bit slew_init;
  int unsigned slew_count;
  bit [31:0] slew_args[3];
  bit [31:0] slew_rates[2];  // pending rates as loaded by an INIT
  bit slew_cl;
  bit slew_overlay;  // the CL entry work is an overlay phase
  ml_ctx slew_loaded;  // context and profile as the slew engine loaded them for CL or overlay
  ml_profile slew_profile;

  // CL entry of the band
  bit [CL_STATE_BITS-1:0] cl_state;
  int cl_channel;
  bit [ML_GENERATION_BITS-1:0] cl_generation;
  bit [15:0] cl_epoch;
  int cl_phase;
  bit [ML_LFSR_BITS-1:0] cl_lfsr;
  bit [19:0] cl_count;
  bit cl_is_overlay;
  bit [OVERLAY_BITS-1:0] cl_overlay1;
  int unsigned entry_late_events;  // CL or overlay entries reported late

  // Counters as in CMD_STATUS, CMD_REJECTS, STALE_DROPS and OVERRUNS
  bit [15:0] executed;
  bit [31:0] last_status;
  int unsigned rejects;
  int unsigned stale_drops;
  int unsigned overruns;

  function new(int band_index);
    band   = band_index;
    engine = new(band_index);
    for (int c = 0; c < ML_CHANNELS; c++) ctx[c] = new();
  endfunction

  function bit [31:0] status_word(int c);
    bit [31:0] word = '0;
    word[CHST_STATE_LSB+:RUN_STATE_BITS] = state[c];
    word[CHST_GENERATION_LSB+:ML_GENERATION_BITS] = generation[c];
    word[CHST_PENDING_BIT] = pending[c];
    word[CHST_DISABLE_PENDING_BIT] = disable_pending[c];
    if (c == cl_channel) word[CL_STATUS_LSB+:CL_STATE_BITS] = cl_state;
    return word;
  endfunction

  // ENABLE and every move to disabled start the channel without pending events
  function void clear_events(int c);
    pending[c] = 1'b0;
    replaced[c] = 1'b0;
    overrun_due[c] = 1'b0;
    disable_pending[c] = 1'b0;
  endfunction

  // WRITE CHECKS
  function bit configuration_lane(int l);
    return l == CTX_LANE_CFG || l == CTX_LANE_INIT0 || l == CTX_LANE_INIT1 ||
        l == CTX_LANE_INIT2 || l == CTX_LANE_WEIL;
  endfunction

  function bit [CMD_STATUS_BITS-1:0] check_write(int c, int l, bit [31:0] value);
    bit configuration = configuration_lane(l);
    bit correlator = (l >= 4 && l <= 7);
    ml_profile active = engine.profiles[ctx[c].profile()];
    if (!configuration && !correlator) return CMD_BAD_VALUE;
    if (configuration && state[c] != RUN_DISABLED && state[c] != RUN_PARKED) return CMD_BAD_STATE;
    if (l == CTX_LANE_CFG && int'(value[CFG_PROFILE_LSB+:ML_PROFILE_BITS]) != ctx[c].profile() &&
        !(state[c] == RUN_DISABLED || state[c] == RUN_PARKED && !activated[c]))
      return CMD_BAD_STATE;
    if (l == CTX_LANE_CFG) begin
      ml_profile p = engine.profiles[value[CFG_PROFILE_LSB+:ML_PROFILE_BITS]];
      if (value[31:CFG_USED_BITS] != 0) return CMD_BAD_VALUE;
      if (!p.dump_period_legal(int'(value[CFG_DUMP_MS_LSB+:ML_DUMP_MS_BITS]))) return CMD_BAD_VALUE;
      if (int'(value[CFG_DITHER_LSB+:CFG_DITHER_BITS]) > ML_DITHER_SHIFT_MAX) return CMD_BAD_VALUE;
    end else if (correlator) begin
      for (int half = 0; half < 2; half++) begin
        bit [CORR_FIELD_BITS-1:0] field = value[CORR_FIELD_BITS*half+:CORR_FIELD_BITS];
        int offset = int'(signed'(field[CORR_OFFSET_LSB+:ML_OFFSET_BITS]));
        int arm = int'(field[CORR_ARM_BIT]);
        if (field[CORR_FIELD_BITS-1:CORR_USED_BITS] != 0) return CMD_BAD_VALUE;
        if (offset < -ML_OFFSET_LIMIT || offset > ML_OFFSET_LIMIT) return CMD_BAD_VALUE;
        if (field[CORR_KIND_BIT] && active.boc(arm)) return CMD_BAD_VALUE;
        if (field[CORR_BOC11_BIT] && !active.tmboc(arm)) return CMD_BAD_VALUE;
      end
    end else begin
      if (value[31:ML_LFSR_BITS] != 0) return CMD_BAD_VALUE;
      if ((l == CTX_LANE_INIT2 || l == CTX_LANE_WEIL) && active.weil_mode()) begin
        int w = int'(value[WEIL_W_LSB+:WEIL_INDEX_BITS]);
        int p = int'(value[WEIL_P_LSB+:WEIL_INSERT_BITS]);
        int n = int'(active.weil_length);
        if (w < 1 || w > n - 1 || p < 1 || p > n) return CMD_BAD_VALUE;
      end
    end
    return CMD_OK;
  endfunction

  // Some channel that is not disabled has a profile in Weil mode
  function bit weil_busy();
    for (int c = 0; c < ML_CHANNELS; c++)
    if (state[c] != RUN_DISABLED && engine.profiles[ctx[c].profile()].weil_mode()) return 1'b1;
    return 1'b0;
  endfunction

  // TABLE PAGE
  // Returns 1 for OKAY and 0 for SLVERR. Only the L1 band holds the table.
  function bit table_access(bit write, bit [15:0] offset, bit [31:0] write_data,
                            output bit [31:0] read_data);
    read_data = '0;
    if (band != ML_BAND_L1) return 1'b0;
    return engine.code_table.access(write, offset, write_data, weil_busy(), read_data);
  endfunction

  // COMMANDS
  // Returns the result word of ml_cmd.vh.
  function bit [RESULT_BITS-1:0] command(ml_command cmd);
    bit [CMD_STATUS_BITS-1:0] status = CMD_OK;
    bit [31:0] read_data = '0;
    bit [RESULT_BITS-1:0] result = '0;
    int c = cmd.channel;
    bit [2:0] s = state[c];

    if (c >= ML_CHANNELS) begin
      status = CMD_BAD_VALUE;
    end else if (cmd.source && cmd.generation != generation[c]) begin
      status = CMD_STALE;
    end else begin
      case (cmd.op)
        CMD_WRITE: begin
          status = check_write(c, cmd.lane, cmd.data);
          if (status == CMD_OK) ctx[c].write_lane(cmd.lane, cmd.data);
        end
        CMD_ENABLE: begin
          if (s != RUN_DISABLED) status = CMD_BAD_STATE;
          else begin
            state[c] = RUN_PARKED;
            generation[c]++;
            activated[c] = 1'b0;
            clear_events(c);
          end
        end
        CMD_DISABLE: begin
          if (s == RUN_DISABLED) status = CMD_BAD_STATE;
          else if (s == RUN_INITIALIZING || s == RUN_SLEWING) disable_pending[c] = 1'b1;
          else if (s == RUN_PARKING || in_engine[c]) begin
            state[c] = RUN_PARKING;
            disable_pending[c] = 1'b1;
          end else begin
            state[c] = RUN_DISABLED;
            generation[c]++;
            clear_events(c);
          end
        end
        CMD_PARK: begin
          if (s != RUN_READY && s != RUN_ACTIVE && s != RUN_PARKED) status = CMD_BAD_STATE;
          else if (s == RUN_ACTIVE && in_engine[c]) state[c] = RUN_PARKING;
          else state[c] = RUN_PARKED;
        end
        CMD_INIT, CMD_SLEW: begin
          if (s != RUN_PARKED) status = CMD_BAD_STATE;
          else if (slew_busy) status = CMD_BUSY;
          else if (cmd.op == CMD_SLEW && cmd.data >= (1 << ML_SLEW_BITS)) status = CMD_BAD_VALUE;
          else begin
            slew_busy = 1'b1;
            slew_channel = c;
            slew_init = (cmd.op == CMD_INIT);
            slew_count = cmd.data;
            slew_args = cmd.arg;
            state[c] = slew_init ? RUN_INITIALIZING : RUN_SLEWING;
            if (slew_init) begin
              // INIT loads the pending rates when it starts, and an NCO update that
              // comes while it runs stays pending.
              slew_rates[0] = ctx[c].lane[CTX_LANE_PEND_CARRIER];
              slew_rates[1] = ctx[c].lane[CTX_LANE_PEND_CODE];
              pending[c] = 1'b0;
              replaced[c] = 1'b0;
              overrun_due[c] = 1'b0;
            end
            if (!defer_slew) finish_slew();
          end
        end
        CMD_START: begin
          if (s != RUN_PARKED) status = CMD_BAD_STATE;
          else begin
            ctx[c].lane[CTX_LANE_START] = {16'd0, cmd.data[15:0]};
            state[c] = RUN_READY;
          end
        end
        CMD_NCO: begin
          if (s == RUN_DISABLED) status = CMD_BAD_STATE;
          else if (cmd.data[NCO_MOVE_LSB+:2] == 2'b10) status = CMD_BAD_VALUE;
          else begin
            ctx[c].lane[CTX_LANE_PEND_CARRIER] = cmd.arg[0];
            ctx[c].lane[CTX_LANE_PEND_CODE] = cmd.arg[1];
            ctx[c].lane[CTX_LANE_PEND_BLOCK] = {14'd0, cmd.data[NCO_MOVE_LSB+:2], cmd.data[15:0]};
            if (pending[c]) replaced[c] = 1'b1;
            pending[c] = 1'b1;
          end
        end
        CMD_CL_PHASE: begin
          if (s != RUN_ACTIVE && s != RUN_PARKED) status = CMD_BAD_STATE;
          else if (slew_busy || cl_open()) status = CMD_BUSY;
          else if (cmd.data[CL_FIELD_BITS-1:CL_PHASE_BITS] != 0 ||
                   int'(cmd.data[CL_PHASE_LSB+:CL_PHASE_BITS]) > CL_PHASE_LAST ||
                   engine.profiles[ctx[c].profile()].weil_mode())
            status = CMD_BAD_VALUE;
          else begin
            slew_busy = 1'b1;
            slew_cl = 1'b1;
            slew_overlay = 1'b0;
            slew_channel = c;
            cl_state = CL_COMPUTING;
            cl_channel = c;
            cl_generation = generation[c];
            cl_epoch = cmd.data[CL_EPOCH_LSB+:16];
            cl_phase = int'(cmd.data[CL_PHASE_LSB+:CL_PHASE_BITS]);
            cl_is_overlay = 1'b0;
            slew_loaded = ctx[c].copy();
            slew_profile = engine.profiles[ctx[c].profile()].copy();
            if (!defer_slew) finish_slew();
          end
        end
        CMD_OVERLAY: begin
          ml_profile p = engine.profiles[ctx[c].profile()];
          int k = int'(cmd.data[OVL_BIT_LSB+:OVERLAY_COUNT_BITS]);
          if (s != RUN_ACTIVE && s != RUN_PARKED) status = CMD_BAD_STATE;
          else if (slew_busy || cl_open()) status = CMD_BUSY;
          else if (!p.weil_mode() || cmd.data[OVL_FIELD_BITS-1:OVERLAY_COUNT_BITS] != 0 ||
                   (p.overlay_length != 0 && k >= int'(p.overlay_length)))
            status = CMD_BAD_VALUE;
          else begin
            slew_busy = 1'b1;
            slew_cl = 1'b1;
            slew_overlay = 1'b1;
            slew_channel = c;
            cl_state = CL_COMPUTING;
            cl_channel = c;
            cl_generation = generation[c];
            cl_epoch = cmd.data[OVL_EPOCH_LSB+:16];
            cl_phase = k;
            cl_is_overlay = 1'b1;
            slew_loaded = ctx[c].copy();
            slew_profile = p.copy();
            if (!defer_slew) finish_slew();
          end
        end
        CMD_READ: begin
          if (cmd.lane >= CTX_LANES) status = CMD_BAD_VALUE;
          else read_data = ctx[c].read_lane(cmd.lane);
        end
        default: status = CMD_UNSUPPORTED;
      endcase
    end

    check_cl_generation();
    executed++;
    if (status == CMD_STALE) stale_drops++;
    else if (status != CMD_OK) rejects++;
    last_status = '0;
    last_status[CMDST_STATUS_LSB+:CMD_STATUS_BITS] = status;
    last_status[CMDST_OP_LSB+:CMD_OP_BITS] = cmd.op;
    last_status[CMDST_CHANNEL_LSB+:ML_CHANNEL_BITS] = ML_CHANNEL_BITS'(cmd.channel);
    last_status[CMDST_SOURCE_BIT] = cmd.source;
    last_status[CMDST_COUNT_LSB+:16] = executed;

    result[RESULT_DATA_LSB+:32] = read_data;
    result[RESULT_STATUS_LSB+:CMD_STATUS_BITS] = status;
    result[RESULT_OP_LSB+:CMD_OP_BITS] = cmd.op;
    result[RESULT_CHANNEL_LSB+:ML_CHANNEL_BITS] = ML_CHANNEL_BITS'(cmd.channel);
    result[RESULT_SOURCE_BIT] = cmd.source;
    return result;
  endfunction

  // CL ENTRY
  function bit cl_open();
    return cl_state == CL_COMPUTING || cl_state == CL_WAITING;
  endfunction

  // A generation change of the entry's channel discards the entry.
  function void check_cl_generation();
    if (cl_open() && generation[cl_channel] != cl_generation) cl_state = CL_DISCARDED;
  endfunction

  // The entry goes with the slot of its channel when it is ready.
  function void cl_slot_entry(int c, ml_slot_info s);
    s.cl_valid = cl_state == CL_WAITING && cl_channel == c && cl_generation == generation[c];
    s.cl_epoch = cl_epoch;
    s.cl_state = cl_lfsr;
    s.cl_count = cl_count;
    s.cl_state1 = cl_is_overlay ? cl_overlay1 : '0;
  endfunction

  // The stored install mark and epoch count decide the outcome.
  function void cl_slot_stored(int c);
    bit [15:0] age = ctx[c].epoch - cl_epoch;
    if (!cl_open() || cl_channel != c || cl_generation != generation[c]) return;
    if (ctx[c].cl_mark && cl_state == CL_WAITING) cl_state = CL_INSTALLED;
    else if (!ctx[c].cl_mark && age != 0 && !age[15]) begin
      cl_state = CL_LATE;
      entry_late_events++;
    end
  endfunction

  // SLEW ENGINE
  function void finish_slew();
    int c = slew_channel;
    ml_profile p = engine.profiles[ctx[c].profile()];
    if (!slew_busy) return;
    if (slew_cl) begin
      slew_cl = 1'b0;
      slew_busy = 1'b0;
      if (cl_state == CL_COMPUTING) begin
        if (slew_overlay) begin
          bit [OVERLAY_BITS-1:0] state0;
          int overlay_count;
          ml_cgen_model::overlay_phase_state(slew_loaded, slew_profile, cl_phase, state0,
                                             cl_overlay1, overlay_count);
          cl_lfsr  = ML_LFSR_BITS'(state0);
          cl_count = 20'(overlay_count);
        end else begin
          ml_cgen_model::cl_phase_state(slew_loaded, slew_profile, cl_phase, cl_lfsr, cl_count);
        end
        cl_state = CL_WAITING;
      end
      slew_overlay = 1'b0;
      return;
    end
    if (slew_init) begin
      bit [31:0] carrier = ctx[c].lane[CTX_LANE_PEND_CARRIER];
      bit [31:0] code = ctx[c].lane[CTX_LANE_PEND_CODE];
      ctx[c].lane[CTX_LANE_PEND_CARRIER] = slew_rates[0];
      ctx[c].lane[CTX_LANE_PEND_CODE] = slew_rates[1];
      ml_cgen_model::init(ctx[c], p, band, c, slew_args);
      ctx[c].lane[CTX_LANE_PEND_CARRIER] = carrier;
      ctx[c].lane[CTX_LANE_PEND_CODE] = code;
    end else begin
      ml_cgen_model::slew(ctx[c], p, slew_count);
    end
    slew_busy = 1'b0;
    state[c]  = RUN_PARKED;
    if (disable_pending[c]) begin
      disable_pending[c] = 1'b0;
      state[c] = RUN_DISABLED;
      generation[c]++;
      clear_events(c);
    end
    check_cl_generation();
  endfunction

  // PASSES
  // Ready channels whose start block has come become active.
  function void start_pass(bit [31:0] block);
    for (int c = 0; c < ML_CHANNELS; c++) begin
      bit [15:0] distance = block[15:0] - ctx[c].lane[CTX_LANE_START][15:0];
      if (state[c] == RUN_READY && !distance[15]) begin
        state[c] = RUN_ACTIVE;
        activate_due[c] = 1'b1;
        activated[c] = 1'b1;
      end
    end
  endfunction

  function bit run_slot(int c, bit [31:0] block, bit [7:0] samples[ML_BLOCK_SAMPLES],
                        ref ml_dump dumps[$]);
    ml_slot_info s = new();
    bit promoted;
    s.channel = c;
    s.block = block;
    s.activate = activate_due[c];
    s.pending = pending[c];
    s.replaced = replaced[c];
    s.overrun = overrun_due[c];
    s.generation = generation[c];
    cl_slot_entry(c, s);
    promoted = engine.run_slot(ctx[c], s, samples, dumps);
    cl_slot_stored(c);
    activate_due[c] = 1'b0;
    overrun_due[c] = 1'b0;
    if (promoted) begin
      pending[c]  = 1'b0;
      replaced[c] = 1'b0;
    end
    return promoted;
  endfunction

  // Leaves the engine. A park or disable waiting for the store completes here.
  function void slot_stored(int c);
    in_engine[c] = 1'b0;
    if (state[c] == RUN_PARKING) begin
      if (disable_pending[c]) begin
        disable_pending[c] = 1'b0;
        state[c] = RUN_DISABLED;
        generation[c]++;
        clear_events(c);
      end else begin
        state[c] = RUN_PARKED;
      end
    end
    check_cl_generation();
  endfunction

  // Whole pass with commands between passes only
  function void pass(bit [31:0] block, bit [7:0] samples[ML_BLOCK_SAMPLES], ref ml_dump dumps[$]);
    start_pass(block);
    for (int c = 0; c < ML_CHANNELS; c++) begin
      if (state[c] == RUN_ACTIVE) begin
        void'(run_slot(c, block, samples, dumps));
        slot_stored(c);
      end
    end
  endfunction

  function void drop_block();
    overruns++;
    for (int c = 0; c < ML_CHANNELS; c++)
    if (state[c] == RUN_ACTIVE || state[c] == RUN_PARKING) overrun_due[c] = 1'b1;
  endfunction
endclass
