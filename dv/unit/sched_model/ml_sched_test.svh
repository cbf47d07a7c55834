class ml_sched_test;
  ml_sched_bench bench;
  ml_band_model model;
  string name;

  function new(ml_sched_bench test_bench, string test_name);
    bench = test_bench;
    model = test_bench.model;
    name  = test_name;
  endfunction

  function void error(string message);
    bench.error(message);
  endfunction

  task run();
    case (name)
      "random": random_test();
      "park_slew": park_slew_test();
      "hold": hold_test();
      "full_load": full_load_test();
      "l1c": l1c_test();
      default: error($sformatf("unknown test %s", name));
    endcase
  endtask

  // COMMAND WORDS
  function bit [CMD_BITS-1:0] word(bit [CMD_OP_BITS-1:0] op, int channel, int lane = 0,
                                   bit [31:0] data = '0, bit [31:0] arg0 = '0, bit [31:0] arg1 = '0,
                                   bit source = 1'b0, bit [ML_GENERATION_BITS-1:0] generation = '0);
    bit [CMD_BITS-1:0] value = '0;
    value[CMD_ARG0_LSB+:32] = arg0;
    value[CMD_ARG1_LSB+:32] = arg1;
    value[CMD_ARG2_LSB+:32] = data;
    value[CMD_LANE_LSB+:CMD_LANE_BITS] = CMD_LANE_BITS'(lane);
    value[CMD_CHANNEL_LSB+:ML_CHANNEL_BITS] = ML_CHANNEL_BITS'(channel);
    value[CMD_OP_LSB+:CMD_OP_BITS] = op;
    value[CMD_GENERATION_LSB+:ML_GENERATION_BITS] = generation;
    value[CMD_SOURCE_BIT] = source;
    return value;
  endfunction

  function void host(bit [CMD_BITS-1:0] value);
    bench.host_queue.push_back(value);
  endfunction

  // WAITING
  task wait_cycles(int n);
    repeat (n) @(posedge bench.vif.clk);
  endtask

  task wait_idle();
    int limit = 400000;
    while (!bench.idle() && limit > 0) begin
      @(posedge bench.vif.clk);
      limit--;
    end
    if (limit == 0) error("commands did not finish");
  endtask

  task wait_passes(int n);
    int target = bench.passes + n;
    int limit = (n + 2) * ML_BLOCK_CYCLES * 2;
    while (bench.passes < target && limit > 0) begin
      @(posedge bench.vif.clk);
      limit--;
    end
    if (limit == 0) error($sformatf("%0d passes did not happen", n));
  endtask

  task wait_slot(int c, int sample);
    int limit = 4 * ML_BLOCK_CYCLES;
    while (!(bench.slot_busy && bench.slot_channel == c && bench.load_next == ML_CTX_WORDS &&
             bench.sample_next >= sample) && limit > 0) begin
      @(posedge bench.vif.clk);
      limit--;
    end
    if (limit == 0) error($sformatf("no slot of channel %0d came", c));
  endtask

  task wait_slot_end(int c);
    int limit = 4 * ML_BLOCK_CYCLES;
    while (bench.slot_busy && bench.slot_channel == c && limit > 0) begin
      @(posedge bench.vif.clk);
      limit--;
    end
  endtask

  // CHANNEL SETUP
  function bit [31:0] legal_cfg(int fixed_profile = -1);
    int profile = fixed_profile >= 0 ? fixed_profile : $urandom_range(ML_PROFILES - 1);
    int period;
    bit [31:0] value = '0;
    do
    period = $urandom_range(ML_DUMP_MS_MAX, 1);
    while (!model.engine.profiles[profile].dump_period_legal(
        period
    ));
    value[CFG_PROFILE_LSB+:ML_PROFILE_BITS] = ML_PROFILE_BITS'(profile);
    value[CFG_DUMP_MS_LSB+:ML_DUMP_MS_BITS] = ML_DUMP_MS_BITS'(period);
    value[CFG_DITHER_LSB+:CFG_DITHER_BITS] = CFG_DITHER_BITS'($urandom_range(ML_DITHER_SHIFT_MAX));
    value[CFG_GATE_LSB+:CFG_GATE_BITS] = CFG_GATE_BITS'($urandom);
    value[CFG_RAW_LOG_BIT] = 1'($urandom);
    return value;
  endfunction

  // Without a profile any kind is drawn. With one, gated only on BPSK arms and
  // BOC(1,1)-only only on TMBOC arms, as the subcarrier rules allow.
  function bit [31:0] legal_corr(int profile = -1);
    bit [31:0] value = '0;
    for (int half = 0; half < 2; half++) begin
      int offset = $urandom_range(2 * ML_OFFSET_LIMIT) - ML_OFFSET_LIMIT;
      int arm = $urandom_range(1);
      value[16*half+CORR_OFFSET_LSB+:ML_OFFSET_BITS] = ML_OFFSET_BITS'(offset);
      value[16*half+CORR_ARM_BIT] = 1'(arm);
      value[16*half+CORR_KIND_BIT] = 1'($urandom);
      if (profile >= 0) begin
        ml_profile p = model.engine.profiles[profile];
        if (p.boc(arm)) value[16*half+CORR_KIND_BIT] = 1'b0;
        if (p.tmboc(arm)) value[16*half+CORR_BOC11_BIT] = 1'($urandom);
      end
    end
    return value;
  endfunction

  function bit [31:0] code_rate();
    return 32'h0C00_0000 + ($urandom & 32'h01FF_FFFF);
  endfunction

  function bit [31:0] carrier_rate();
    return $urandom_range(1) == 1 ? $urandom & 32'h0FFF_FFFF : -($urandom & 32'h0FFF_FFFF);
  endfunction

  // Writes every command-owned lane and runs INIT, so that no lane holds the
  // unknown power-up contents of the context SRAM. The channel ends parked.
  // The profile changes only while the channel is disabled, so a parked
  // channel keeps its own.
  task prepare(int c, int fixed_profile = -1);
    bit disabled = model.state[c] == RUN_DISABLED;
    bit [31:0] cfg = legal_cfg(disabled ? fixed_profile : model.ctx[c].profile());
    int profile = int'(cfg[CFG_PROFILE_LSB+:ML_PROFILE_BITS]);
    ml_ctx weil = new();
    host(word(CMD_WRITE, c, CTX_LANE_CFG, cfg));
    if (disabled) host(word(CMD_ENABLE, c));
    if (model.engine.profiles[profile].weil_mode()) begin
      ml_test_profiles::random_l1c_channel(weil, int'(model.engine.profiles[profile].weil_length));
      host(word(CMD_WRITE, c, CTX_LANE_INIT0, weil.lane[CTX_LANE_INIT0]));
      host(word(CMD_WRITE, c, CTX_LANE_INIT1, weil.lane[CTX_LANE_INIT1]));
      host(word(CMD_WRITE, c, CTX_LANE_INIT2, weil.lane[CTX_LANE_INIT2]));
    end else begin
      host(word(CMD_WRITE, c, CTX_LANE_INIT0, 32'(ml_test_profiles::random_init(profile, 0))));
      host(word(CMD_WRITE, c, CTX_LANE_INIT1, 32'(ml_test_profiles::random_init(profile, 1))));
      host(word(CMD_WRITE, c, CTX_LANE_INIT2, 32'(ml_test_profiles::random_init(profile, 2))));
      ml_test_profiles::random_l1c_channel(weil);
    end
    host(word(CMD_WRITE, c, CTX_LANE_WEIL, weil.weil_lane));
    for (int l = 4; l < 8; l++) host(word(CMD_WRITE, c, l, legal_corr(profile)));
    host(word(CMD_NCO, c, 0, 32'(bench.filling_block()), carrier_rate(), code_rate()));
    host(word(CMD_START, c, 0, 32'(bench.filling_block() + 16'h4000)));
    host(word(CMD_PARK, c));
    host(word(CMD_INIT, c, 0, $urandom, $urandom, $urandom));
    wait_idle();
    if (model.state[c] != RUN_PARKED) error($sformatf("channel %0d not parked after setup", c));
  endtask

  task prepare_all();
    for (int c = 0; c < ML_CHANNELS; c++) prepare(c);
  endtask

  task activate(int c, int start_block);
    host(word(CMD_NCO, c, 0, 32'(start_block), carrier_rate(), code_rate()));
    host(word(CMD_START, c, 0, 32'(start_block)));
  endtask

  task read_all_lanes();
    for (int c = 0; c < ML_CHANNELS; c++) begin
      for (int l = 0; l < CTX_LANES; l++) begin
        host(word(CMD_READ, c, l));
        while (bench.host_queue.size() > 8) @(posedge bench.vif.clk);
      end
    end
    wait_idle();
  endtask

  // RANDOM COMMANDS
  // An NCO that meets an INIT of the same channel leaves the rates INIT takes
  // open, so the random mix never queues the two together.
  function bit queued(int c, bit [CMD_OP_BITS-1:0] op);
    ml_command cmd = new();
    bit [CMD_BITS-1:0] words[$];
    words = {bench.host_queue, bench.loop_queue, bench.pair_host, bench.pair_loop};
    if (bench.host_presenting) words.push_back(bench.host_current);
    if (bench.loop_presenting) words.push_back(bench.loop_current);
    foreach (words[i]) begin
      cmd.from_word(words[i]);
      if (cmd.op == op && cmd.channel == c) return 1'b1;
    end
    foreach (bench.expected[i])
    if (bench.expected[i].op == op && bench.expected[i].channel == c) return 1'b1;
    return 1'b0;
  endfunction

  function bit init_queued(int c);
    return model.state[c] == RUN_INITIALIZING || queued(c, CMD_INIT);
  endfunction

  function bit [31:0] random_write_value(int lane, int c = 0);
    int pick = $urandom_range(9);
    ml_profile active = model.engine.profiles[model.ctx[c].profile()];
    if ((lane == CTX_LANE_INIT2 || lane == CTX_LANE_WEIL) && active.weil_mode() && pick > 2) begin
      int n = int'(active.weil_length);
      int w = pick == 3 ? $urandom_range(1) * (n - 1) : $urandom_range(1, n - 1);
      int insert = pick == 4 ? n + $urandom_range(1) : $urandom_range(1, n);
      w = w > (1 << WEIL_INDEX_BITS) - 1 ? (1 << WEIL_INDEX_BITS) - 1 : w;
      return {5'd0, WEIL_INSERT_BITS'(insert), WEIL_INDEX_BITS'(w)};
    end
    if (lane == CTX_LANE_CFG) begin
      bit [31:0] value = legal_cfg(
          model.state[c] != RUN_DISABLED && pick > 4 ? model.ctx[c].profile() : -1);
      if (pick == 0) value[31:CFG_USED_BITS] = 12'($urandom_range(4095, 1));
      if (pick == 1) value[CFG_DITHER_LSB+:CFG_DITHER_BITS] = 4'($urandom_range(15, 9));
      if (pick == 2) value[CFG_DUMP_MS_LSB+:ML_DUMP_MS_BITS] = 5'($urandom_range(31));
      return value;
    end
    if (lane >= 4 && lane < 8) begin
      bit [31:0] value = legal_corr(pick > 5 ? model.ctx[c].profile() : -1);
      if (pick == 0) value[13+:3] = 3'($urandom_range(7, 1));
      if (pick == 1) value[16+:11] = 11'(ML_OFFSET_LIMIT + $urandom_range(500, 1));
      if (pick == 2) value[0+:11] = 11'(-ML_OFFSET_LIMIT - 1);
      return value;
    end
    if (pick == 0) return $urandom | 32'h0800_0000;
    return $urandom & 32'h07FF_FFFF;
  endfunction

  function bit [CMD_BITS-1:0] random_command(bit source);
    int c = $urandom_range(ML_CHANNELS - 1);
    int pick = $urandom_range(99);
    bit [RUN_STATE_BITS-1:0] s = model.state[c];
    bit [ML_GENERATION_BITS-1:0] generation = model.generation[c];
    int block = bench.filling_block();
    bit [CMD_OP_BITS-1:0] op;
    int lane = 0;
    bit [31:0] data = $urandom;
    bit [31:0] arg0 = $urandom;
    bit [31:0] arg1 = $urandom;
    int config_lanes[5] = '{
        CTX_LANE_CFG, CTX_LANE_INIT0, CTX_LANE_INIT1, CTX_LANE_INIT2, CTX_LANE_WEIL
    };

    if (source && $urandom_range(9) < 2) generation = generation + 4'($urandom_range(15, 1));
    if (pick < 4) begin
      op = CMD_OP_BITS'($urandom_range(15));
      lane = $urandom_range(63);
      c = $urandom_range(31);
      if (op == CMD_NCO && c < ML_CHANNELS && init_queued(c)) op = CMD_READ;
      if (op == CMD_INIT && c < ML_CHANNELS && queued(c, CMD_NCO)) op = CMD_READ;
      return word(op, c, lane, data, arg0, arg1, source, generation);
    end
    pick = $urandom_range(99);
    case (s)
      RUN_DISABLED: begin
        if (pick < 40) begin
          op   = CMD_WRITE;
          lane = config_lanes[$urandom_range(4)];
        end else if (pick < 60) op = CMD_ENABLE;
        else if (pick < 70) begin
          op   = CMD_WRITE;
          lane = $urandom_range(7, 4);
        end else if (pick < 85) begin
          op   = CMD_READ;
          lane = $urandom_range(CTX_LANES - 1);
        end else op = CMD_OP_BITS'($urandom_range(CMD_CL_PHASE, CMD_DISABLE));
      end
      RUN_PARKED: begin
        if (pick < 15) begin
          op   = CMD_WRITE;
          lane = $urandom_range(1) == 1 ? config_lanes[$urandom_range(4)] : $urandom_range(7, 4);
        end else if (pick < 30) op = CMD_INIT;
        else if (pick < 40) op = CMD_SLEW;
        else if (pick < 58) op = CMD_START;
        else if (pick < 68) op = CMD_NCO;
        else if (pick < 73) op = CMD_PARK;
        else if (pick < 77) op = CMD_DISABLE;
        else if (pick < 95) begin
          op   = CMD_READ;
          lane = $urandom_range(CTX_LANES - 1);
        end else op = CMD_CL_PHASE;
      end
      RUN_READY, RUN_ACTIVE: begin
        if (pick < 30) op = CMD_NCO;
        else if (pick < 50) begin
          op   = CMD_READ;
          lane = $urandom_range(CTX_LANES - 1);
        end else if (pick < 58) op = CMD_PARK;
        else if (pick < 61) op = CMD_DISABLE;
        else if (pick < 74) begin
          op   = CMD_WRITE;
          lane = $urandom_range(7, 4);
        end else if (pick < 80) begin
          int bad_lanes[5] = '{
              CTX_LANE_START,
              CTX_LANE_PEND_CARRIER,
              CTX_LANE_PEND_CODE,
              CTX_LANE_PEND_BLOCK,
              12
          };
          op   = CMD_WRITE;
          lane = bad_lanes[$urandom_range(4)];
          if (lane == 12) lane = $urandom_range(63, 12);
        end else if (pick < 86) begin
          op   = CMD_WRITE;
          lane = config_lanes[$urandom_range(4)];
        end else if (pick < 92) op = CMD_OP_BITS'($urandom_range(1) == 1 ? CMD_START : CMD_INIT);
        else if (pick < 96) op = CMD_CL_PHASE;
        else op = CMD_ENABLE;
      end
      default: begin
        if (pick < 40) begin
          op   = CMD_READ;
          lane = $urandom_range(CTX_LANES - 1);
        end else if (pick < 55) op = CMD_DISABLE;
        else if (pick < 75) op = CMD_OP_BITS'($urandom_range(1) == 1 ? CMD_INIT : CMD_SLEW);
        else if (pick < 90) op = CMD_START;
        else op = CMD_PARK;
      end
    endcase

    case (op)
      CMD_WRITE:
      if (lane < CTX_CONFIG_LANES || lane == CTX_LANE_WEIL) data = random_write_value(lane, c);
      CMD_SLEW: begin
        int size = $urandom_range(9);
        data = size < 7 ? $urandom_range(4000) :
            (size < 9 ? $urandom_range(60000) : 32'(1 << ML_SLEW_BITS) + ($urandom & 32'hFF));
      end
      CMD_START: data = 32'(block + $urandom_range(4)) - 2 + ($urandom & 32'hFFFF_0000);
      CMD_CL_PHASE: begin
        int pick_phase = $urandom_range(99);
        bit [15:0] epoch = model.ctx[c].epoch + 16'($urandom_range(2));
        data = {epoch, 16'(pick_phase < 80 ? $urandom_range(3) :
                           pick_phase < 85 ? CL_PHASE_LAST : $urandom_range(32'hFFFF))};
        if (model.engine.profiles[model.ctx[c].profile()].weil_mode() && $urandom_range(3) != 0) begin
          op   = CMD_OVERLAY;
          data = {epoch, 16'(pick_phase < 85 ? $urandom_range(1799) : $urandom_range(32'hFFFF))};
        end
      end
      CMD_NCO: begin
        if (init_queued(c)) begin
          op   = CMD_READ;
          lane = $urandom_range(CTX_LANES - 1);
        end
        arg0 = carrier_rate();
        arg1 = code_rate();
        data = 32'(block + $urandom_range(3)) - 2 + ($urandom & 32'hFFFF_0000);
        if (model.engine.profiles[model.ctx[c].profile()].weil_mode() && $urandom_range(1) == 0)
          data[NCO_MOVE_LSB+:2] = 2'($urandom_range(3));
      end
      CMD_INIT: begin
        if (model.ctx[c].dump_period() == 0 || queued(c, CMD_NCO)) begin
          op   = CMD_READ;
          lane = $urandom_range(CTX_LANES - 1);
        end
      end
      default:   ;
    endcase
    return word(op, c, lane, data, arg0, arg1, source, generation);
  endfunction

  task coverage_check(string what, int count, int least = 1);
    if (count < least)
      error($sformatf("coverage: %s seen %0d times, need %0d", what, count, least));
  endtask

  // TESTS
  task random_test();
    int commands = 4000;
    void'($value$plusargs("commands=%d", commands));
    prepare_all();
    for (int c = 0; c < ML_CHANNELS; c += 2) activate(c, bench.filling_block() + $urandom_range(1));
    for (int c = 1; c < ML_CHANNELS; c += 6) host(word(CMD_DISABLE, c));
    wait_idle();

    // Random mix from both sources
    for (int n = 0; n < commands; n++) begin
      int pick = $urandom_range(99);
      if (pick < 70) host(random_command(1'b0));
      else if (pick < 90) bench.loop_queue.push_back(random_command(1'b1));
      else begin
        bench.pair_loop.push_back(random_command(1'b1));
        bench.pair_host.push_back(random_command(1'b0));
      end
      while (bench.host_queue.size() > 2 || bench.loop_queue.size() > 1 || bench.pair_host.size() > 0)
      @(posedge bench.vif.clk);
      if ($urandom_range(9) == 0) wait_cycles($urandom_range(400));
    end
    wait_idle();

    // CL entry on an active channel, so the send path is covered whatever the mix did
    begin
      int c = bench.next_active(-1);
      if (c >= 0) begin
        host(word(CMD_CL_PHASE, c, 0, {model.ctx[c].epoch + 16'd4, 16'd1}));
        wait_idle();
        wait_passes(3);
      end
    end

    // Host part full, loop commands still enter
    bench.burst = 1'b1;
    for (int n = 0; n < 60; n++)
      host(word(CMD_READ, $urandom_range(ML_CHANNELS - 1), 0, '0, '0, '0));
    for (int n = 0; n < 12; n++) begin
      while (bench.host_queue.size() > 0 && !bench.loop_presenting && bench.cover_host_full == 0)
      @(posedge bench.vif.clk);
      bench.loop_queue.push_back(random_command(1'b1));
      wait_cycles($urandom_range(20, 2));
    end
    wait_idle();
    bench.burst = 1'b0;

    // Same-cycle pairs on one channel, the loop command first
    for (int n = 0; n < 20; n++) begin
      int c = $urandom_range(ML_CHANNELS - 1);
      int lane = $urandom_range(7, 4);
      bench.pair_loop.push_back(
          word(CMD_WRITE, c, lane, legal_corr(), '0, '0, 1'b1, model.generation[c]));
      bench.pair_host.push_back(word(CMD_WRITE, c, lane, legal_corr()));
      host(word(CMD_READ, c, lane));
      wait_idle();
    end

    // Park and disable inside a slot
    for (int n = 0; n < 2; n++) begin
      int c = bench.next_active(-1);
      if (c < 0) begin
        for (int k = 0; k < ML_CHANNELS && c < 0; k++) if (model.state[k] == RUN_PARKED) c = k;
        if (c < 0) begin
          host(word(CMD_ENABLE, 0));
          c = 0;
        end
        activate(c, bench.filling_block());
        wait_idle();
        wait_passes(2);
      end
      wait_slot(c, $urandom_range(300, 50));
      host(word(n == 0 ? CMD_PARK : CMD_DISABLE, c));
      wait_idle();
    end

    wait_passes(2);
    read_all_lanes();
    wait_passes(1);
    wait_idle();

    coverage_check("status OK", bench.cover_status[CMD_OK]);
    coverage_check("status BAD_STATE", bench.cover_status[CMD_BAD_STATE]);
    coverage_check("status BAD_VALUE", bench.cover_status[CMD_BAD_VALUE]);
    coverage_check("status BUSY", bench.cover_status[CMD_BUSY]);
    coverage_check("status STALE", bench.cover_status[CMD_STALE]);
    coverage_check("status UNSUPPORTED", bench.cover_status[CMD_UNSUPPORTED]);
    coverage_check("promotion", bench.cover_promoted);
    coverage_check("late promotion", bench.cover_late);
    coverage_check("replaced promotion", bench.cover_replaced);
    coverage_check("activation", bench.cover_activate);
    coverage_check("park in a slot", bench.cover_parking);
    coverage_check("disable in a slot", bench.cover_disable_parking);
    coverage_check("same-cycle host and loop commands", bench.cover_pairs);
    coverage_check("loop command taken while the host part was full", bench.cover_loop_host_full);
    coverage_check("SLEW", bench.cover_slews);
    coverage_check("CL state computed", bench.cover_cl_runs);
    coverage_check("CL entry sent to the engine", bench.cover_cl_sent);
    coverage_check("CL request while the entry is busy", bench.cover_cl_busy);
  endtask

  // L1C
  // Profiles 2 and 3 become Weil profiles, one with the 1,800-bit overlay cut
  // and one with two overlays, a cut of 20 and the reserved modulation 3 on
  // the data arm.
  task use_l1c_profiles();
    ml_profile one = ml_test_profiles::l1c();
    ml_profile two = ml_test_profiles::l1c(1'b1);
    two.overlay_length = OVERLAY_COUNT_BITS'(20);
    two.modulation[ML_ARM_DATA] = 2'd3;
    bench.profiles[PBUS_BITS*2+:PBUS_BITS] = one.to_bus();
    bench.profiles[PBUS_BITS*3+:PBUS_BITS] = two.to_bus();
    bench.vif.profile_bus <= bench.profiles;
    model.engine.set_profile_bus(bench.profiles);
    wait_cycles(2);
  endtask

  function bit [31:0] weil_value(int w, int insert, bit [4:0] top = '0);
    return {top, WEIL_INSERT_BITS'(insert), WEIL_INDEX_BITS'(w)};
  endfunction

  function bit [15:0] corr_half(int offset, int arm, bit gated, bit boc11);
    bit [15:0] field = '0;
    field[CORR_OFFSET_LSB+:ML_OFFSET_BITS] = ML_OFFSET_BITS'(offset);
    field[CORR_ARM_BIT] = arm[0];
    field[CORR_KIND_BIT] = gated;
    field[CORR_BOC11_BIT] = boc11;
    return field;
  endfunction

  // Lane checks of a parked Weil channel: w and p ranges, reserved bits,
  // subcarrier rules and the fixed profile
  task weil_lane_checks(int c);
    int n = ml_test_profiles::L1cLength;
    int lanes[2] = '{CTX_LANE_INIT2, CTX_LANE_WEIL};
    int other = model.ctx[c].profile() == 2 ? 3 : 2;
    foreach (lanes[i]) begin
      host(word(CMD_WRITE, c, lanes[i], weil_value(0, 5)));
      host(word(CMD_WRITE, c, lanes[i], weil_value(7, 0)));
      host(word(CMD_WRITE, c, lanes[i], weil_value(7, n + 1)));
      host(word(CMD_WRITE, c, lanes[i], weil_value(7, 9, 5'h10)));
      host(word(CMD_WRITE, c, lanes[i], weil_value(8191, n)));
      host(word(CMD_READ, c, lanes[i]));
      host(word(CMD_WRITE, c, lanes[i], weil_value(1, 1)));
      host(word(CMD_READ, c, lanes[i]));
      host(word(CMD_WRITE, c, lanes[i], weil_value($urandom_range(1, 5111), $urandom_range(1, n))));
    end
    host(word(CMD_WRITE, c, 4, {corr_half(-128, 1, 1'b0, 1'b1), corr_half(0, 0, 1'b1, 1'b0)}));
    host(word(CMD_WRITE, c, 4, {corr_half(-128, 1, 1'b1, 1'b0), corr_half(0, 0, 1'b0, 1'b0)}));
    host(word(CMD_WRITE, c, 5, {corr_half(12, 0, 1'b0, 1'b1), corr_half(0, 1, 1'b0, 1'b1)}));
    host(word(CMD_WRITE, c, 5, {corr_half(512, 1, 1'b0, 1'b1), corr_half(-512, 0, 1'b0, 1'b0)}));
    host(word(CMD_READ, c, 5));
    // Never active since its ENABLE, so the profile may still change
    host(word(CMD_WRITE, c, CTX_LANE_CFG, legal_cfg(other)));
    host(word(CMD_WRITE, c, CTX_LANE_CFG, legal_cfg(0)));
    host(word(CMD_WRITE, c, CTX_LANE_CFG, legal_cfg(model.ctx[c].profile())));
  endtask

  // Brings a parked Weil channel near its code end and starts it at a
  // quarter chip a sample, so chip 0 comes a few blocks after activation.
  task weil_track(int c);
    int chips = ml_test_profiles::L1cLength + WEIL_PAD_CHIPS - ML_WINDOW_CHIPS - 640;
    host(word(CMD_SLEW, c, 0, 32'(chips)));
    wait_idle();
    host(word(CMD_NCO, c, 0, 32'(bench.filling_block() + 1), carrier_rate(), 32'h4000_0000));
    host(word(CMD_START, c, 0, 32'(bench.filling_block() + 2)));
  endtask

  task wait_active(int c);
    int limit = 20;
    while (model.state[c] != RUN_ACTIVE && limit > 0) begin
      wait_passes(1);
      limit--;
    end
    if (limit == 0) error($sformatf("channel %0d never became active", c));
  endtask

  task l1c_test();
    int weil[$];
    int plain[$];
    int outcomes[8];
    int commands = 1500;
    void'($value$plusargs("commands=%d", commands));
    use_l1c_profiles();
    for (int c = 0; c < ML_CHANNELS; c++) begin
      prepare(c, c % 3 == 2 ? 0 : 2 + c % 2);
      if (c % 3 == 2) plain.push_back(c);
      else weil.push_back(c);
    end
    for (int i = 0; i < 4; i++) weil_lane_checks(weil[i]);
    wait_idle();

    // NCO moves, value 2 refused, lane 11 read back
    for (int n = 0; n < 8; n++) begin
      int c = weil[n];
      bit [31:0] data = 32'(bench.filling_block() + 40) & 32'hFFFF;
      data[NCO_MOVE_LSB+:2] = 2'(n % 4);
      host(word(CMD_NCO, c, 0, data, carrier_rate(), code_rate()));
      host(word(CMD_READ, c, CTX_LANE_PEND_BLOCK));
    end
    wait_idle();

    // OVERLAY checks on parked channels
    host(word(CMD_OVERLAY, plain[0], 0, {16'd0, 16'd5}));
    host(word(CMD_OVERLAY, weil[0], 0, {16'd0, 16'd1800}));
    host(word(CMD_OVERLAY, weil[1], 0, {16'd0, 16'd20}));
    host(word(CMD_OVERLAY, weil[0], 0, {16'd0, 16'h0805}));
    host(word(CMD_OVERLAY, weil[0], 0, {16'd0, 16'd1799}));
    host(word(CMD_OVERLAY, weil[1], 0, {16'd0, 16'd19}));
    host(word(CMD_CL_PHASE, weil[1], 0, {16'd0, 16'd3}));
    wait_idle();

    // Entries on tracking channels: installed, late and discarded
    for (int i = 0; i < 3; i++) weil_track(weil[i]);
    wait_idle();
    for (int i = 0; i < 3; i++) begin
      int c = weil[i];
      bit [15:0] epoch;
      wait_active(c);
      wait_passes(1);
      epoch = model.ctx[c].epoch;
      if (i == 1) epoch = epoch - 16'd1;
      if (i == 2) epoch = epoch + 16'd50;
      host(word(CMD_OVERLAY, c, 0, {
                epoch, 16'($urandom_range(model.engine.profiles[model.ctx[c].profile()].overlay_length - 1))
                }));
      wait_idle();
      if (i == 2) host(word(CMD_DISABLE, c));
      wait_passes(i == 0 ? 8 : 2);
      wait_idle();
      outcomes[model.cl_state]++;
      $display("l1c: channel %0d overlay entry for epoch %0d ends %0d", c, epoch, model.cl_state);
    end
    if (outcomes[CL_INSTALLED] != 1 || outcomes[CL_LATE] != 1 || outcomes[CL_DISCARDED] != 1)
      error("overlay entries did not end installed, late and discarded");

    // After an activation the profile is fixed until DISABLE and ENABLE
    begin
      int c = weil[0];
      int other = model.ctx[c].profile() == 2 ? 3 : 2;
      host(word(CMD_PARK, c));
      wait_idle();
      wait_passes(1);
      host(word(CMD_WRITE, c, CTX_LANE_CFG, legal_cfg(other)));
      host(word(CMD_WRITE, c, CTX_LANE_CFG, legal_cfg(model.ctx[c].profile())));
      wait_idle();
    end

    // Random mix with the Weil profiles
    for (int c = 0; c < ML_CHANNELS; c += 3)
    if (model.state[c] == RUN_PARKED) activate(c, bench.filling_block() + $urandom_range(1));
    wait_idle();
    for (int n = 0; n < commands; n++) begin
      if ($urandom_range(99) < 75) host(random_command(1'b0));
      else bench.loop_queue.push_back(random_command(1'b1));
      while (bench.host_queue.size() > 2 || bench.loop_queue.size() > 1) @(posedge bench.vif.clk);
      if ($urandom_range(9) == 0) wait_cycles($urandom_range(400));
    end
    wait_idle();
    wait_passes(2);
    read_all_lanes();
    wait_idle();

    // Every Weil channel disabled, then one enabled again: the table lock follows
    begin
      int low_before = bench.weil_busy_compared - bench.weil_busy_seen;
      for (int c = 0; c < ML_CHANNELS; c++)
      if (model.state[c] != RUN_DISABLED && model.engine.profiles[model.ctx[c].profile()].weil_mode())
        host(word(CMD_DISABLE, c));
      wait_idle();
      wait_passes(1);
      wait_cycles(300);
      coverage_check("sched_weil_busy low", bench.weil_busy_compared - bench.weil_busy_seen -
                     low_before, 100);
      if (model.engine.profiles[model.ctx[weil[0]].profile()].weil_mode())
        host(word(CMD_ENABLE, weil[0]));
      wait_idle();
      wait_cycles(300);
    end

    coverage_check("status OK", bench.cover_status[CMD_OK]);
    coverage_check("status BAD_STATE", bench.cover_status[CMD_BAD_STATE]);
    coverage_check("status BAD_VALUE", bench.cover_status[CMD_BAD_VALUE]);
    coverage_check("status BUSY", bench.cover_status[CMD_BUSY]);
    coverage_check("OVERLAY command", bench.cover_op[CMD_OVERLAY], 10);
    coverage_check("overlay state computed", bench.cover_overlay_runs, 3);
    coverage_check("Weil lane loaded", bench.cover_weil_loads, 20);
    coverage_check("CL or overlay entry sent to the engine", bench.cover_cl_sent);
  endtask

  task park_slew_test();
    int channels[4] = '{3, 7, 12, 20};
    int start_block;
    int mark;
    int pass_mark;
    int start_filling;
    int found = -1;
    bit parking_seen;
    bit disable_seen;
    prepare_all();
    foreach (channels[i]) activate(channels[i], bench.filling_block());
    wait_idle();
    wait_passes(2);

    // Park in the middle of the slot
    wait_slot(7, 200);
    bench.probe_channel = 7;
    bench.probe_seen.delete();
    host(word(CMD_PARK, 7));
    wait_idle();
    if (model.state[7] != RUN_PARKING)
      error("PARK in the slot of channel 7 did not wait for the store");
    wait_slot_end(7);
    wait_cycles(40);
    foreach (bench.probe_seen[i])
      if (bench.probe_seen[i][CHST_STATE_LSB+:RUN_STATE_BITS] == RUN_PARKING) parking_seen = 1'b1;
    if (!parking_seen) error("CH_STATUS of channel 7 never showed parking");
    if (bench.probe_seen[$][CHST_STATE_LSB+:RUN_STATE_BITS] != RUN_PARKED)
      error("channel 7 not parked after its store");
    bench.probe_channel = -1;
    for (int l = 12; l < CTX_LANES; l++) host(word(CMD_READ, 7, l));
    wait_idle();

    // Disable in the middle of the slot
    wait_slot(12, 300);
    bench.probe_channel = 12;
    bench.probe_seen.delete();
    host(word(CMD_DISABLE, 12));
    wait_idle();
    wait_slot_end(12);
    wait_cycles(40);
    foreach (bench.probe_seen[i])
      if (bench.probe_seen[i][CHST_STATE_LSB+:RUN_STATE_BITS] == RUN_PARKING &&
        bench.probe_seen[i][CHST_DISABLE_PENDING_BIT])
        disable_seen = 1'b1;
    if (!disable_seen) error("CH_STATUS of channel 12 never showed parking with disable pending");
    if (model.state[12] != RUN_DISABLED) error("channel 12 not disabled after its store");
    bench.probe_channel = -1;

    // Slew across a block boundary, then start at a block already passed
    start_block = bench.filling_block() + 1;
    host(word(CMD_SLEW, 7, 0, 32'd250000));
    wait_idle();
    if (bench.filling_block() <= start_block)
      error($sformatf("start block %0d did not pass during the slew", start_block));
    mark = bench.slot_log_channel.size();
    host(word(CMD_START, 7, 0, 32'(start_block)));
    wait_idle();
    start_filling = bench.filling_block();
    pass_mark = bench.pass_blocks.size();
    wait_passes(2);
    for (int i = mark; i < bench.slot_log_channel.size(); i++)
      if (bench.slot_log_channel[i] == 7) begin
        found = i;
        break;
      end
    if (found < 0) begin
      error("channel 7 was not processed after START");
    end else begin
      if (!bench.slot_log_activate[found])
        error("first slot of channel 7 after START without eng_activate");
      if (bench.slot_log_block[found] != bench.pass_blocks[pass_mark])
        error($sformatf(
              "channel 7 activated at block %0d, the next pass was over block %0d",
              bench.slot_log_block[found],
              bench.pass_blocks[pass_mark]
              ));
      $display("park_slew: start block %0d, START while block %0d filled, activated at block %0d",
               start_block, start_filling, bench.slot_log_block[found]);
    end
    wait_idle();
  endtask

  task hold_test();
    int channels[6] = '{1, 4, 9, 15, 16, 23};
    int held_block;
    int mark;
    int held_slots;
    int overrun_slots;
    prepare_all();
    foreach (channels[i]) activate(channels[i], bench.filling_block());
    wait_idle();
    wait_passes(2);

    wait_slot(9, 100);
    held_block = bench.pass_block;
    bench.vif.sched_hold <= 1'b1;
    while (bench.written_index < (held_block + 2) * ML_BLOCK_SAMPLES + 20) @(posedge bench.vif.clk);
    wait_cycles(300);
    mark = bench.slot_log_channel.size();
    bench.vif.sched_hold <= 1'b0;
    wait_passes(3);
    wait_idle();

    for (int i = mark; i < bench.slot_log_channel.size(); i++) begin
      if (bench.slot_log_block[i] == held_block) held_slots++;
      if (bench.slot_log_overrun[i]) overrun_slots++;
    end
    if (held_slots != 3)
      error($sformatf("%0d slots of the held block after the hold, expected 3", held_slots));
    if (overrun_slots != $size(channels))
      error($sformatf("%0d slots with eng_overrun, expected %0d", overrun_slots, $size(channels)));
    if (!bench.dropped.exists(held_block + 2) || bench.predicted_drops != 1)
      error($sformatf("block %0d was not the one dropped", held_block + 2));
    if (bench.overrun_pulses != 1 || bench.vif.sched_overrun_count != 1)
      error($sformatf(
            "%0d overrun pulses, count %0d", bench.overrun_pulses, bench.vif.sched_overrun_count));
    foreach (bench.pass_blocks[i])
      if (bench.pass_blocks[i] == held_block + 2) error("the dropped block was processed");
    if (!(held_block + 1 inside {bench.pass_blocks}) || !(held_block + 3 inside {bench.pass_blocks}))
      error("a block around the dropped one was not processed");
    $display("hold: held block %0d, dropped block %0d, %0d held slots, %0d overrun slots",
             held_block, held_block + 2, held_slots, overrun_slots);
  endtask

  task full_load_test();
    prepare_all();
    for (int c = 0; c < ML_CHANNELS; c++) activate(c, bench.filling_block());
    wait_idle();
    for (int n = 0; n < 40; n++) begin
      int c = $urandom_range(ML_CHANNELS - 1);
      host(word(CMD_NCO, c, 0, 32'(bench.filling_block() + 1), carrier_rate(), code_rate()));
      host(word(CMD_READ, c, $urandom_range(CTX_LANES - 1)));
      wait_cycles($urandom_range(800, 100));
    end
    wait_passes(4);
    wait_idle();
    if (bench.measured_passes < 4)
      error($sformatf("only %0d full passes measured", bench.measured_passes));
    if (bench.measured_slots < 4 * ML_CHANNELS)
      error($sformatf("only %0d slots measured", bench.measured_slots));
    $display("full_load: worst slot overhead %0d cycles, worst pass %0d cycles over %0d passes",
             bench.worst_overhead, bench.worst_pass, bench.measured_passes);
  endtask
endclass
