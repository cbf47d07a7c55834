  // COMMAND HOLD AFTER RESET
  localparam int HOLD_LAST_OFFSET = 40;
  localparam int HOLD_EVENT_CYCLES = 25;  // generation change to its event, at most
  localparam int HOLD_SLEW_CYCLES = 13;  // INIT start to its result, at least

  typedef struct {
    int cycle;
    int channel;
    int generation;
  } hold_event_t;

  ml_model_pkg::ml_band_model band_model;
  int hold_first_push = -1;
  int hold_first_result = -1;
  int hold_host_accepts = 0;
  int hold_loop_accepts = 0;
  bit hold_lane_known[CHANNELS][CTX_LANES];
  int hold_changes[CHANNELS];
  int hold_change_first[CHANNELS];
  int hold_change_last[CHANNELS];
  hold_event_t hold_events[$];

  int hold_rounds = 0;
  int hold_exact_rounds = 0;
  int hold_status_seen[8];
  int hold_event_total = 0;
  int hold_slew_starts = 0;
  int hold_host_waits = 0;
  int hold_bound_rounds = 0;
  int push_bound_rounds = 0;

  // Cycles from the start of a command to its result, 0 where only a lower
  // bound is given.
  function automatic int hold_latency(input logic [3:0] op, input logic [2:0] status);
    if (status != CMD_OK) return 1;
    case (op)
      CMD_ENABLE, CMD_DISABLE, CMD_PARK: return 1;
      CMD_READ, CMD_WRITE, CMD_START, CMD_NCO: return 3;
      default: return 0;
    endcase
  endfunction

  // RESULTS AGAINST THE BAND MODEL
  task automatic hold_result(input command_t command, input logic [RESULT_BITS-1:0] result);
    ml_model_pkg::ml_command model_command;
    logic [RESULT_BITS-1:0] expected;
    logic [3:0] generation_before;
    logic [2:0] status;
    int channel;
    int take;
    int latency;

    model_command = new();
    model_command.op = command.op;
    model_command.channel = command.channel;
    model_command.lane = command.lane;
    model_command.data = command.data;
    model_command.arg[0] = command.arg0;
    model_command.arg[1] = command.arg1;
    model_command.arg[2] = command.data;
    model_command.source = command.loop;
    model_command.generation = 4'(command.generation);
    channel = command.channel;
    generation_before = band_model.generation[channel];
    expected = band_model.command(model_command);
    status = expected[RESULT_STATUS_LSB+:3];

    // A lane not written since the reset holds unknown SRAM contents.
    if (command.op == CMD_READ && command.lane < CTX_LANES &&
        !hold_lane_known[channel][command.lane])
      expected[RESULT_DATA_LSB+:32] = result[RESULT_DATA_LSB+:32];
    if (result !== expected)
      fail($sformatf(
           "%s op %0d channel %0d lane %0d: result %h, model %h",
           command.loop ? "loop" : "host",
           command.op,
           channel,
           command.lane,
           result,
           expected
           ));
    hold_status_seen[status]++;

    if (status == CMD_OK) begin
      case (command.op)
        CMD_WRITE: hold_lane_known[channel][command.lane] = 1;
        CMD_START: hold_lane_known[channel][CTX_LANE_START] = 1;
        CMD_NCO: begin
          hold_lane_known[channel][CTX_LANE_PEND_CARRIER] = 1;
          hold_lane_known[channel][CTX_LANE_PEND_CODE] = 1;
          hold_lane_known[channel][CTX_LANE_PEND_BLOCK] = 1;
        end
        default:   ;
      endcase
    end

    if (band_model.generation[channel] != generation_before) begin
      if (hold_changes[channel] == 0) hold_change_first[channel] = after_reset;
      hold_changes[channel]++;
      hold_change_last[channel] = after_reset;
    end

    // The first command is taken when the hold ends, or two cycles after its
    // push when it arrives later than that. The processor takes the head in
    // its idle state and checks it in the next cycle (CMDP_CHECK), where the
    // cycle counts of the execution table begin.
    if (hold_first_result < 0) begin
      hold_first_result = after_reset;
      take = hold_first_push + 2 > ML_GEN_CLEAR_CYCLES ? hold_first_push + 2 : ML_GEN_CLEAR_CYCLES;
      latency = hold_latency(command.op, status);
      if (hold_first_push + 2 > ML_GEN_CLEAR_CYCLES) push_bound_rounds++;
      else hold_bound_rounds++;
      if (hold_first_push < 0) fail("result before any command was queued");
      else if (latency == 0 ? after_reset < take + 1 + HOLD_SLEW_CYCLES :
               after_reset != take + 1 + latency)
        fail($sformatf(
             "first result (op %0d status %0d) in cycle %0d after reset, expected %s%0d (push %0d)",
             command.op,
             status,
             after_reset,
             latency == 0 ? "at least " : "",
             take + 1 + (latency == 0 ? HOLD_SLEW_CYCLES : latency),
             hold_first_push
             ));
      else hold_exact_rounds++;
    end
  endtask

  task automatic hold_slew_finished();
    band_model.finish_slew();
  endtask

  // PORTS DURING THE HOLD
  always @(posedge clk) begin
    bit host_push;
    bit loop_push;
    if (hold_mode && rst_n) begin
      host_push = host_cmd_valid && host_cmd_ready;
      loop_push = loop_cmd_valid && loop_cmd_ready;

      // queueing
      if (after_reset < ML_GEN_CLEAR_CYCLES) begin
        if (host_cmd_valid && !host_cmd_ready && hold_host_accepts < CMD_QUEUE_HOST && !loop_push)
          fail($sformatf(
               "host port waits in cycle %0d with %0d host entries queued",
               after_reset,
               hold_host_accepts
               ));
        if (loop_cmd_valid && !loop_cmd_ready && hold_loop_accepts < CMD_QUEUE_LOOP)
          fail($sformatf(
               "loop port waits in cycle %0d with %0d loop entries queued",
               after_reset,
               hold_loop_accepts
               ));
        if (host_push && hold_host_accepts >= CMD_QUEUE_HOST)
          fail($sformatf("host entry %0d queued during the hold", hold_host_accepts + 1));
        if (loop_push && hold_loop_accepts >= CMD_QUEUE_LOOP)
          fail($sformatf("loop entry %0d queued during the hold", hold_loop_accepts + 1));
        if (host_cmd_valid && !host_cmd_ready && hold_host_accepts >= CMD_QUEUE_HOST)
          hold_host_waits++;
      end
      if (host_push) hold_host_accepts++;
      if (loop_push) hold_loop_accepts++;
      if ((host_push || loop_push) && hold_first_push < 0) hold_first_push = after_reset;

      // nothing taken
      if (after_reset <= ML_GEN_CLEAR_CYCLES) begin
        if (host_result_valid || loop_result_valid)
          fail($sformatf("result in cycle %0d after reset", after_reset));
        if (chan_event_valid)
          fail($sformatf("generation event in cycle %0d after reset", after_reset));
        if (slew_start || slew_load_valid)
          fail($sformatf("slew engine loaded in cycle %0d after reset", after_reset));
        if (sched_reject_event) fail($sformatf("reject in cycle %0d after reset", after_reset));
        if (sched_cmd_status != 0 || sched_reject_count != 0 || sched_stale_count != 0)
          fail($sformatf("command counters move in cycle %0d after reset", after_reset));
      end
      if (after_reset <= ML_GEN_CLEAR_CYCLES + 1 && status_word !== 32'd0)
        fail($sformatf("CH_STATUS %h in cycle %0d after reset", status_word, after_reset));

      if (chan_event_valid) begin
        hold_events.push_back('{after_reset, int'(chan_event_channel), int'(chan_event_generation)
                              });
        hold_event_total++;
      end
      if (slew_start) hold_slew_starts++;
    end
  end

  // COMMAND PLANS
  // After an INIT only commands whose status does not depend on the end of the
  // slew go to its channel, because the model finishes the slew at the end of
  // the bench's write-back and the design may see it a few cycles apart.
  function automatic logic [31:0] hold_cfg();
    int dump_choices[6] = '{1, 2, 4, 5, 10, 20};
    int profile;
    int dump_ms;
    int dither;
    profile = $urandom_range(0, 3);
    dump_ms = dump_choices[$urandom_range(0, 5)];
    dither  = $urandom_range(0, 8);
    return cfg_value(profile, dump_ms, dither);
  endfunction

  task automatic hold_loop_command(input int channel);
    logic [3:0] op;
    int generation;
    op = $urandom_range(0, 1) == 1 ? CMD_NCO : CMD_READ;
    generation = $urandom_range(0, 1);
    loop_command(op, channel, generation, $urandom_range(0, 32'hFFFF), $urandom, $urandom);
  endtask

  task automatic hold_plan_waiting(input int first_channel, input int second_channel,
                                   input int third_channel);
    int pick;
    int count;
    pick = $urandom_range(0, 5);
    case (pick)
      0: host(CMD_ENABLE, first_channel);
      1: host(CMD_READ, first_channel, CTX_LANE_CFG);
      2: host(CMD_PARK, third_channel);
      3: host(CMD_WRITE, first_channel, CTX_LANE_START, 32'd1);
      4: host(CMD_NCO, third_channel, 0, 32'h0000_0010, 32'h0100_0000, 32'h0400_0000);
      default: host(CMD_WRITE, first_channel, 5, {corr_field(), corr_field()});
    endcase
    if (pick != 0) host(CMD_ENABLE, first_channel);
    if ($urandom_range(0, 1) == 1) host(CMD_WRITE, first_channel, CTX_LANE_CFG, hold_cfg());
    if ($urandom_range(0, 1) == 1) host(CMD_READ, first_channel, CTX_LANE_CFG);
    if ($urandom_range(0, 1) == 1)
      host(CMD_WRITE, first_channel, CTX_LANE_INIT0, $urandom_range(0, 32'h07FF_FFFF));
    if ($urandom_range(0, 1) == 1)
      host(CMD_NCO, first_channel, 0, $urandom_range(0, 32'hFFFF), $urandom, $urandom);
    if ($urandom_range(0, 1) == 1) host(CMD_ENABLE, second_channel);
    if ($urandom_range(0, 1) == 1) host(CMD_READ, first_channel, CTX_LANE_PEND_CARRIER);
    if ($urandom_range(0, 1) == 1) host(CMD_DISABLE, second_channel);
    if ($urandom_range(0, 2) == 0) host(CMD_START, first_channel, 0, $urandom_range(0, 32'hFFFF));
    if ($urandom_range(0, 1) == 1) begin
      slew_expect_arg0 = $urandom;
      slew_expect_arg1 = $urandom;
      slew_expect_arg2 = $urandom;
      host(CMD_INIT, first_channel, 0, slew_expect_arg2, slew_expect_arg0, slew_expect_arg1);
      if ($urandom_range(0, 1) == 1) host(CMD_READ, first_channel, CTX_LANE_INIT0);
    end
    count = $urandom_range(0, 2);
    repeat (count) hold_loop_command(first_channel);
  endtask

  task automatic hold_plan_offset(input int first_channel, input int second_channel,
                                  input int third_channel, input bit waiting);
    int count;
    int pick;
    count = waiting ? $urandom_range(1, 2) : $urandom_range(1, 3);
    repeat (count) begin
      pick = $urandom_range(0, 5);
      case (pick)
        0: host(CMD_ENABLE, first_channel);
        1: host(CMD_READ, first_channel, CTX_LANE_CFG);
        2: host(CMD_WRITE, first_channel, 4, {corr_field(), corr_field()});
        3: host(CMD_PARK, second_channel);
        4: host(CMD_ENABLE, third_channel);
        default: host(CMD_NCO, first_channel, 0, $urandom_range(0, 32'hFFFF), $urandom, $urandom);
      endcase
    end
    if ($urandom_range(0, 1) == 1) hold_loop_command(first_channel);
  endtask

  // ONE ROUND
  task automatic hold_clear();
    host_queue.delete();
    loop_queue.delete();
    issued.delete();
    hold_events.delete();
    results_seen = 0;
    for (int status = 0; status < 6; status++) status_counts[status] = 0;
    for (int channel = 0; channel < CHANNELS; channel++) begin
      m_state[channel] = M_DISABLED;
      m_generation[channel] = 0;
      m_pending[channel] = 0;
      m_replaced[channel] = 0;
      m_disable_pending[channel] = 0;
      m_overrun[channel] = 0;
      m_activated[channel] = 0;
      m_profile[channel] = 0;
      m_tracked[channel] = 0;
      hold_changes[channel] = 0;
      for (int word = 0; word < WORDS; word++) shadow_known[channel][word] = '0;
      for (int lane = 0; lane < CTX_LANES; lane++) hold_lane_known[channel][lane] = 0;
    end
    m_slew_owner_valid = 0;
    slot_channel = -1;
    hold_first_push = -1;
    hold_first_result = -1;
    hold_host_accepts = 0;
    hold_loop_accepts = 0;
    band_model = new(0);
    band_model.defer_slew = 1;
    band_model.engine.set_profile_bus(profile_bus);
  endtask

  task automatic hold_round_end();
    int count;
    int last_generation;
    int guard;

    guard = 0;
    while ((m_slew_owner_valid || slew_busy) && guard < 10000) begin
      @(posedge clk);
      guard++;
    end
    if (guard >= 10000) fail("slew engine never finished");
    repeat (HOLD_EVENT_CYCLES + 8) @(posedge clk);

    // counters
    if (sched_reject_count != band_model.rejects)
      fail($sformatf("CMD_REJECTS %0d, model %0d", sched_reject_count, band_model.rejects));
    if (sched_stale_count != band_model.stale_drops)
      fail($sformatf("stale count %0d, model %0d", sched_stale_count, band_model.stale_drops));
    if (sched_cmd_status !== band_model.last_status)
      fail($sformatf("CMD_STATUS %h, model %h", sched_cmd_status, band_model.last_status));

    // generation events
    for (int channel = 0; channel < CHANNELS; channel++) begin
      count = 0;
      last_generation = -1;
      foreach (hold_events[index]) begin
        if (hold_events[index].channel != channel) continue;
        count++;
        last_generation = hold_events[index].generation;
        if (hold_changes[channel] == 0)
          fail($sformatf("generation event of unchanged channel %0d", channel));
        else if (hold_events[index].cycle > hold_change_last[channel] + HOLD_EVENT_CYCLES ||
                 hold_events[index].cycle < hold_change_first[channel] - 3)
          fail($sformatf(
               "channel %0d event in cycle %0d, changes seen in cycles %0d to %0d",
               channel,
               hold_events[index].cycle,
               hold_change_first[channel],
               hold_change_last[channel]
               ));
      end
      if (hold_changes[channel] > 0 && count == 0)
        fail($sformatf("no generation event for channel %0d", channel));
      if (count > hold_changes[channel])
        fail($sformatf(
             "%0d events for %0d changes of channel %0d", count, hold_changes[channel], channel));
      if (count > 0 && last_generation != int'(band_model.generation[channel]))
        fail($sformatf(
             "channel %0d last event generation %0d, model %0d",
             channel,
             last_generation,
             band_model.generation[channel]
             ));
    end

    // CH_STATUS of every channel
    for (int channel = 0; channel < CHANNELS; channel++) begin
      status_channel <= 5'(channel);
      @(posedge clk);
      @(posedge clk);
      #0;
      if (status_word !== band_model.status_word(channel))
        fail($sformatf(
             "CH_STATUS of channel %0d is %h, model %h",
             channel,
             status_word,
             band_model.status_word(
                 channel
             )
             ));
    end
  endtask

  task automatic hold_round(input int offset, input bit waiting);
    int first_channel;
    int second_channel;
    int third_channel;

    @(posedge clk);
    rst_n <= 1'b0;
    repeat (2) @(posedge clk);
    hold_clear();
    first_channel  = $urandom_range(0, CHANNELS - 1);
    second_channel = (first_channel + $urandom_range(1, CHANNELS - 2)) % CHANNELS;
    third_channel  = (second_channel + 1) % CHANNELS;
    if (third_channel == first_channel) third_channel = (third_channel + 1) % CHANNELS;
    status_channel <= 5'(first_channel);
    if (waiting) hold_plan_waiting(first_channel, second_channel, third_channel);
    repeat ($urandom_range(1, 3)) @(posedge clk);

    // Commands pushed at a falling edge are presented from the next rising
    // edge, so offset k means valid from the start of cycle k.
    @(negedge clk);
    if (offset == 0) hold_plan_offset(first_channel, second_channel, third_channel, waiting);
    @(posedge clk);
    rst_n <= 1'b1;
    if (offset > 0) begin
      repeat (offset - 1) @(posedge clk);
      @(negedge clk);
      hold_plan_offset(first_channel, second_channel, third_channel, waiting);
    end

    settle();
    hold_round_end();
    hold_rounds++;
  endtask

  task automatic run_reset_hold();
    hold_mode = 1;
    for (int offset = 0; offset <= HOLD_LAST_OFFSET; offset++) begin
      hold_round(offset, 1);
      hold_round(offset, 0);
    end

    // coverage of the case
    if (hold_exact_rounds != hold_rounds)
      fail($sformatf("first command on time in %0d of %0d rounds", hold_exact_rounds, hold_rounds));
    if (dut.u_ml_sched_checker.hold_waiting_cycles == 0)
      fail("checker never saw a command wait through the hold");
    if (hold_status_seen[CMD_OK] == 0 || hold_status_seen[CMD_BAD_STATE] == 0 ||
        hold_status_seen[CMD_BAD_VALUE] == 0 || hold_status_seen[CMD_STALE] == 0)
      fail("a status was never seen");
    if (hold_event_total == 0) fail("no generation event");
    if (hold_slew_starts == 0) fail("no INIT reached the slew engine");
    if (hold_host_waits == 0) fail("the host part never filled during the hold");
    if (hold_bound_rounds == 0 || push_bound_rounds == 0)
      fail("no round was timed by the hold or by a late push");
    $display(
        "reset hold: %0d rounds, first command on time in %0d (%0d held, %0d pushed after the hold), checker saw %0d waiting cycles",
        hold_rounds, hold_exact_rounds, hold_bound_rounds, push_bound_rounds,
        dut.u_ml_sched_checker.hold_waiting_cycles);
    $display(
        "reset hold: ok %0d, bad state %0d, bad value %0d, stale %0d, %0d events, %0d INIT starts, %0d host waits",
        hold_status_seen[CMD_OK], hold_status_seen[CMD_BAD_STATE], hold_status_seen[CMD_BAD_VALUE],
        hold_status_seen[CMD_STALE], hold_event_total, hold_slew_starts, hold_host_waits);
  endtask
