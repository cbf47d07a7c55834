  // WEIL PROFILES, LANE 40, THE NEW CHECKS AND THE OVERLAY ENTRY
  // Profile 0 is BPSK, profile 1 has a data arm of modulation 3 (BPSK) and a
  // TMBOC pilot, profile 2 is an L1C-like Weil profile and profile 3 a short
  // Weil code on the pilot only with no overlay cut.
  localparam int WeilLength2 = 10223;
  localparam int OverlayLength2 = 1800;
  localparam int WeilLength3 = 13;

  function automatic logic [31:0] weil_lane(input int w, input int p);
    return 32'(w) | 32'(p << WEIL_P_LSB);
  endfunction

  function automatic logic [15:0] corr(input int offset, input bit arm, input bit gated,
                                       input bit boc11);
    logic [15:0] field;
    field = 16'(offset) & 16'h07FF;
    field[CORR_ARM_BIT] = arm;
    field[CORR_KIND_BIT] = gated;
    field[CORR_BOC11_BIT] = boc11;
    return field;
  endfunction

  task automatic set_weil_profiles();
    logic [PBUS_BITS-1:0] bus;
    for (int profile = 0; profile < ML_PROFILES; profile++) begin
      bus = '0;
      bus[PBUS_PERIOD_MS_LSB+:5] = 5'(profile == 0 ? 1 : profile == 1 ? 20 : profile == 2 ? 10 : 0);
      case (profile)
        1: begin
          bus[PBUS_MOD0_LSB+:2] = 2'd3;
          bus[PBUS_MOD1_LSB+:2] = MOD_TMBOC;
        end
        2: begin
          bus[PBUS_WEIL_ARMS_LSB+:2] = 2'b11;
          bus[PBUS_MOD0_LSB+:2] = MOD_BOC11;
          bus[PBUS_MOD1_LSB+:2] = MOD_TMBOC;
          bus[PBUS_OVERLAY_LSB+:2] = 2'b01;
          bus[PBUS_WEIL_LENGTH_LSB+:WEIL_LENGTH_BITS] = WEIL_LENGTH_BITS'(WeilLength2);
          bus[PBUS_OVERLAY_LENGTH_LSB+:OVERLAY_COUNT_BITS] = OVERLAY_COUNT_BITS'(OverlayLength2);
        end
        3: begin
          bus[PBUS_WEIL_ARMS_LSB+:2] = 2'b10;
          bus[PBUS_MOD1_LSB+:2] = MOD_BOC11;
          bus[PBUS_WEIL_LENGTH_LSB+:WEIL_LENGTH_BITS] = WEIL_LENGTH_BITS'(WeilLength3);
        end
        default: ;
      endcase
      profile_bus[PBUS_BITS*profile+:PBUS_BITS] = bus;
    end
  endtask

  // The table lock from the mirror, compared two cycles after the commands settle
  int weil_busy_checks = 0;

  task automatic check_weil_busy(input string where);
    bit expected;
    repeat (3) @(posedge clk);
    expected = 0;
    for (int channel = 0; channel < CHANNELS; channel++) begin
      if (m_state[channel] != M_DISABLED && weil_profile(m_profile[channel])) expected = 1;
    end
    weil_busy_checks++;
    if (sched_weil_busy !== expected)
      fail($sformatf("%s: sched_weil_busy %b, expected %b", where, sched_weil_busy, expected));
  endtask

  int checks_weil = 0;

  // Lane 40 of channel c sits in lane c mod 4 of array word 240 + c / 4.
  function automatic logic [31:0] array_weil_lane(input int channel);
    logic [127:0] word;
    word = dut.u_context_ram.g_fakeram_256x128.u_macro.u_model.memory[CTX_WEIL_BASE+channel/4];
    return word[32*(channel%4)+:32];
  endfunction

  task automatic check_weil_array(input string where);
    for (int channel = 0; channel < CHANNELS; channel++) begin
      checks_weil++;
      if (shadow_weil_known[channel] && array_weil_lane(channel) !== shadow_weil[channel])
        fail($sformatf("%s: array lane of channel %0d is %h, expected %h", where, channel,
                       array_weil_lane(channel), shadow_weil[channel]));
    end
  endtask

  task automatic lane40_storage();
    int order[CHANNELS];
    for (int channel = 0; channel < CHANNELS; channel++) begin
      host(CMD_WRITE, channel, CTX_LANE_CFG, cfg_value(channel % 2, 20, 0), 0, 0, CMD_OK);
      host(CMD_ENABLE, channel, 0, 0, 0, 0, CMD_OK);
      host(CMD_WRITE, channel, CTX_LANE_INIT2, 32'h0123_0000 + channel, 0, 0, CMD_OK);
      order[channel] = channel;
    end
    order.shuffle();
    foreach (order[i]) begin
      host(CMD_WRITE, order[i], CTX_LANE_WEIL, 32'h0700_0000 | 32'(order[i] * 32'h0001_0203), 0, 0,
           CMD_OK);
    end
    settle();
    check_weil_array("all 24 written");
    for (int channel = 0; channel < CHANNELS; channel++) begin
      host(CMD_READ, channel, CTX_LANE_WEIL, 0, 0, 0, CMD_OK);
      host(CMD_READ, channel, CTX_LANE_INIT2, 0, 0, 0, CMD_OK);
      host(CMD_READ, channel, CTX_LANE_CFG, 0, 0, 0, CMD_OK);
    end
    settle();

    // One lane rewritten, its three neighbours in the word untouched
    for (int channel = 0; channel < CHANNELS; channel += 5) begin
      host(CMD_WRITE, channel, CTX_LANE_WEIL, 32'h0555_0000 | 32'(channel), 0, 0, CMD_OK);
      settle();
      check_weil_array($sformatf("channel %0d rewritten", channel));
    end
    for (int channel = 0; channel < CHANNELS; channel++) begin
      host(CMD_READ, channel, CTX_LANE_WEIL, 0, 0, 0, CMD_OK);
    end
    settle();

    // Lanes of the ten words and neighbouring channels are unchanged.
    for (int channel = 0; channel < CHANNELS; channel++) begin
      for (int word = 0; word < CTX_FIRST_DYNAMIC; word++) begin
        check_word("array", channel, word,
                   dut.u_context_ram.g_fakeram_256x128.u_macro.u_model.memory[WORDS*channel+word]);
      end
    end
  endtask

  // The sequencer's read of a Weil word, forced here because no slot reads it
  // yet: the read data register must hold lane c mod 4 in bits 31:0.
  task automatic weil_load_register();
    for (int channel = 0; channel < CHANNELS; channel++) begin
      @(negedge clk);
      force dut.sched_seq_ctx_read = 1'b1;
      force dut.sched_seq_ctx_address = 8'(CTX_WEIL_BASE + channel / 4);
      force dut.eng_channel = 5'(channel);
      @(negedge clk);
      release dut.sched_seq_ctx_read;
      release dut.sched_seq_ctx_address;
      @(negedge clk);
      @(negedge clk);
      release dut.eng_channel;
      checks_weil++;
      if (dut.sched_ctx_data_s2 !== {96'd0, shadow_weil[channel]})
        fail($sformatf("Weil load register of channel %0d is %h, expected %h", channel,
                       dut.sched_ctx_data_s2, shadow_weil[channel]));
    end
  endtask

  task automatic write_checks();
    // lane 40 and the lanes around it
    host(CMD_WRITE, 3, CTX_LANE_WEIL, 32'h0800_0000, 0, 0, CMD_BAD_VALUE);  // bit 27
    host(CMD_WRITE, 3, 39, 32'h0, 0, 0, CMD_BAD_VALUE);
    host(CMD_WRITE, 3, 41, 32'h0, 0, 0, CMD_BAD_VALUE);
    host(CMD_WRITE, 3, 12, 32'h0, 0, 0, CMD_BAD_VALUE);
    host(CMD_READ, 3, 39, 0, 0, 0, CMD_OK);
    host(CMD_READ, 3, 41, 0, 0, 0, CMD_BAD_VALUE);
    host(CMD_READ, 3, 63, 0, 0, 0, CMD_BAD_VALUE);
    host(CMD_WRITE, 3, CTX_LANE_WEIL, 32'h07FF_FFFF, 0, 0, CMD_OK);  // not a Weil profile
    host(CMD_WRITE, 3, CTX_LANE_INIT2, 32'h0000_0000, 0, 0, CMD_OK);

    // profile change in parked only before the first activation since ENABLE
    host(CMD_WRITE, 5, CTX_LANE_CFG, cfg_value(2, 10, 0), 0, 0, CMD_OK);
    host(CMD_WRITE, 5, CTX_LANE_CFG, cfg_value(1, 20, 0), 0, 0, CMD_OK);
    host(CMD_WRITE, 5, CTX_LANE_CFG, cfg_value(1, 20, 0), 0, 0, CMD_OK);  // same profile
    host(CMD_WRITE, 5, CTX_LANE_CFG, cfg_value(1, 3, 0), 0, 0, CMD_BAD_VALUE);
    host(CMD_DISABLE, 5, 0, 0, 0, 0, CMD_OK);
    host(CMD_WRITE, 5, CTX_LANE_CFG, cfg_value(2, 3, 0), 0, 0, CMD_BAD_VALUE);  // 3 ms on 10 ms
    host(CMD_WRITE, 5, CTX_LANE_CFG, cfg_value(2, 10, 0), 0, 0, CMD_OK);
    settle();
    check_weil_busy("Weil profile on a disabled channel");
    host(CMD_ENABLE, 5, 0, 0, 0, 0, CMD_OK);
    settle();
    check_weil_busy("Weil channel enabled");
    host(CMD_DISABLE, 5, 0, 0, 0, 0, CMD_OK);
    settle();
    check_weil_busy("Weil channel disabled");
    host(CMD_ENABLE, 5, 0, 0, 0, 0, CMD_OK);
    host(CMD_DISABLE, 6, 0, 0, 0, 0, CMD_OK);
    host(CMD_WRITE, 6, CTX_LANE_CFG, cfg_value(3, 13, 0), 0, 0, CMD_OK);
    host(CMD_ENABLE, 6, 0, 0, 0, 0, CMD_OK);
    settle();
    check_weil_busy("two Weil channels");

    // w from 1 to N - 1 and p from 1 to N on lanes 8 and 40. The 13-bit w
    // field holds every w of the N = 10,223 code that is in use, and the
    // short profile 3 reaches w = N.
    for (int lane = CTX_LANE_INIT2; lane <= CTX_LANE_WEIL; lane += CTX_LANE_WEIL - CTX_LANE_INIT2)
    begin
      host(CMD_WRITE, 5, lane, weil_lane(0, 1), 0, 0, CMD_BAD_VALUE);
      host(CMD_WRITE, 5, lane, weil_lane(1, 0), 0, 0, CMD_BAD_VALUE);
      host(CMD_WRITE, 5, lane, weil_lane(1, 1), 0, 0, CMD_OK);
      host(CMD_WRITE, 5, lane, weil_lane(8191, WeilLength2), 0, 0, CMD_OK);  // widest w
      host(CMD_WRITE, 5, lane, weil_lane(1, WeilLength2 + 1), 0, 0, CMD_BAD_VALUE);
      host(CMD_WRITE, 5, lane, weil_lane(8191, 16383), 0, 0, CMD_BAD_VALUE);
      host(CMD_WRITE, 5, lane, weil_lane(100, 200) | 32'h1000_0000, 0, 0, CMD_BAD_VALUE);
      host(CMD_WRITE, 5, lane, weil_lane(1234, 5678), 0, 0, CMD_OK);
      host(CMD_WRITE, 6, lane, weil_lane(WeilLength3 - 1, WeilLength3), 0, 0, CMD_OK);
      host(CMD_WRITE, 6, lane, weil_lane(WeilLength3, WeilLength3), 0, 0, CMD_BAD_VALUE);
      host(CMD_WRITE, 6, lane, weil_lane(1, WeilLength3 + 1), 0, 0, CMD_BAD_VALUE);
      host(CMD_WRITE, 4, lane, weil_lane(0, 0), 0, 0, CMD_OK);  // profile 0 is not Weil
      host(CMD_READ, 5, lane, 0, 0, 0, CMD_OK);
      host(CMD_READ, 6, lane, 0, 0, 0, CMD_OK);
    end

    // subcarrier rules, judged with the channel's own profile
    host(CMD_WRITE, 5, 4, {corr(-8, 1, 0, 1), corr(0, 0, 0, 0)}, 0, 0, CMD_OK);
    host(CMD_WRITE, 5, 5, {corr(8, 1, 0, 0), corr(0, 0, 1, 0)}, 0, 0, CMD_BAD_VALUE);
    host(CMD_WRITE, 5, 5, {corr(8, 1, 1, 0), corr(0, 0, 0, 0)}, 0, 0, CMD_BAD_VALUE);
    host(CMD_WRITE, 5, 6, {corr(0, 0, 0, 1), corr(0, 1, 0, 1)}, 0, 0, CMD_BAD_VALUE);
    host(CMD_WRITE, 5, 7, {corr(0, 0, 0, 0) | 16'h4000, corr(0, 1, 0, 0)}, 0, 0, CMD_BAD_VALUE);
    host(CMD_WRITE, 5, 7, {corr(512, 1, 0, 1), corr(-512, 0, 0, 0)}, 0, 0, CMD_OK);
    host(CMD_WRITE, 1, 4, {corr(0, 1, 0, 1), corr(64, 0, 1, 0)}, 0, 0, CMD_OK);  // modulation 3
    host(CMD_WRITE, 1, 4, {corr(0, 1, 1, 0), corr(64, 0, 1, 0)}, 0, 0, CMD_BAD_VALUE);
    host(CMD_WRITE, 1, 5, {corr(0, 0, 0, 1), corr(0, 0, 0, 0)}, 0, 0, CMD_BAD_VALUE);
    host(CMD_WRITE, 4, 4, {corr(0, 1, 1, 0), corr(64, 0, 1, 0)}, 0, 0, CMD_OK);
    host(CMD_WRITE, 4, 4, {corr(0, 1, 0, 1), corr(64, 0, 0, 0)}, 0, 0, CMD_BAD_VALUE);
    host(CMD_WRITE, 6, 4, {corr(0, 1, 0, 0), corr(64, 0, 1, 0)}, 0, 0, CMD_OK);  // data arm BPSK
    host(CMD_WRITE, 6, 4, {corr(0, 1, 1, 0), corr(64, 0, 0, 0)}, 0, 0, CMD_BAD_VALUE);
    host(CMD_WRITE, 6, 4, {corr(0, 1, 0, 1), corr(64, 0, 0, 0)}, 0, 0, CMD_BAD_VALUE);
    for (int lane = 4; lane < 8; lane++) host(CMD_READ, 5, lane, 0, 0, 0, CMD_OK);

    // code move of the NCO command
    host(CMD_NCO, 4, 0, 32'h0001_0123, 32'h1111_1111, 32'h2222_2222, CMD_OK);
    host(CMD_READ, 4, CTX_LANE_PEND_BLOCK, 0, 0, 0, CMD_OK);
    host(CMD_NCO, 4, 0, 32'hFFFF_0456, 32'h1111_1112, 32'h2222_2223, CMD_OK);  // move 3
    host(CMD_READ, 4, CTX_LANE_PEND_BLOCK, 0, 0, 0, CMD_OK);
    host(CMD_NCO, 4, 0, 32'h0002_0789, 32'h1111_1113, 32'h2222_2224, CMD_BAD_VALUE);
    host(CMD_NCO, 4, 0, 32'hFFFE_0789, 32'h1111_1113, 32'h2222_2224, CMD_BAD_VALUE);
    host(CMD_READ, 4, CTX_LANE_PEND_BLOCK, 0, 0, 0, CMD_OK);
    host(CMD_READ, 4, CTX_LANE_PEND_CODE, 0, 0, 0, CMD_OK);
    host(CMD_NCO, 4, 0, 32'h0000_0ABC, 32'h1111_1114, 32'h2222_2225, CMD_OK);
    host(CMD_READ, 4, CTX_LANE_PEND_BLOCK, 0, 0, 0, CMD_OK);
    host(CMD_DISABLE, 7, 0, 0, 0, 0, CMD_OK);
    host(CMD_NCO, 7, 0, 32'h0002_0000, 0, 0, CMD_BAD_STATE);  // state before value
    host(CMD_WRITE, 7, 4, {corr(0, 0, 0, 1), corr(0, 0, 0, 0)}, 0, 0, CMD_BAD_VALUE);
    settle();
  endtask

  // Runs one entry request and waits until it has left the computing state.
  task automatic entry_request(input logic [3:0] op, input int channel, input logic [31:0] data,
                               input logic [2:0] expect_status);
    int guard;
    host(op, channel, 0, data, 0, 0, expect_status);
    settle();
    guard = 0;
    while ((m_slew_owner_valid || e_state == int'(CL_COMPUTING)) && guard < 100000) begin
      @(posedge clk);
      guard++;
    end
  endtask

  task automatic wait_entry_state(input int state, input string what);
    int guard;
    guard = 0;
    while (e_state != state && guard < 20 * ML_BLOCK_CYCLES) begin
      @(posedge clk);
      guard++;
    end
    if (e_state != state) fail($sformatf("%s: entry state %0d, wanted %0d", what, e_state, state));
    check_status_words();
  endtask

  task automatic overlay_checks();
    int generation;

    // state, value and busy rules
    host(CMD_OVERLAY, 7, 0, 32'h0001_0000, 0, 0, CMD_BAD_STATE);  // disabled
    host(CMD_OVERLAY, 4, 0, 32'h0001_0000, 0, 0, CMD_BAD_VALUE);  // not a Weil profile
    host(CMD_OVERLAY, 5, 0, 32'h0001_0000 | OverlayLength2, 0, 0, CMD_BAD_VALUE);
    host(CMD_OVERLAY, 5, 0, 32'h0001_0800, 0, 0, CMD_BAD_VALUE);  // bit 11
    host(CMD_OVERLAY, 5, 0, 32'h0001_8000, 0, 0, CMD_BAD_VALUE);  // bit 15
    settle();
    slew_latency = 3000;
    host(CMD_OVERLAY, 5, 0, 32'h0003_0000 | (OverlayLength2 - 1), 0, 0, CMD_OK);
    host(CMD_OVERLAY, 6, 0, 32'h0003_0001, 0, 0, CMD_BUSY);
    host(CMD_CL_PHASE, 4, 0, 32'h0003_0001, 0, 0, CMD_BUSY);
    host(CMD_INIT, 4, 0, 0, 0, 0, CMD_BUSY);
    host(CMD_OVERLAY, 7, 0, 32'h0001_0000, 0, 0, CMD_BAD_STATE);  // state before busy
    generation = m_generation[6];
    loop_command(CMD_OVERLAY, 6, (generation + 1) % 16, 32'h0001_0000, 0, 0, CMD_STALE);
    loop_command(4'd11, 6, generation, 32'h0001_0000, 0, 0, CMD_UNSUPPORTED);
    loop_command(4'd15, 6, generation, 32'h0001_0000, 0, 0, CMD_UNSUPPORTED);
    settle();
    slew_latency = 0;
    wait_entry_state(int'(CL_WAITING), "overlay on a parked channel");
    host(CMD_CL_PHASE, 4, 0, 32'h0003_0001, 0, 0, CMD_BUSY);  // entry waiting
    host(CMD_OVERLAY, 6, 0, 32'h0003_0001, 0, 0, CMD_BUSY);
    host(CMD_INIT, 4, 0, 0, 0, 0, CMD_OK);  // the slew engine is free again
    settle();
    wait_parked(4);
    host(CMD_DISABLE, 5, 0, 0, 0, 0, CMD_OK);
    settle();
    wait_entry_state(int'(CL_DISCARDED), "overlay of a disabled channel");
    host(CMD_ENABLE, 5, 0, 0, 0, 0, CMD_OK);

    // no cut on profile 3: the highest bit index is accepted
    entry_request(CMD_OVERLAY, 6, 32'h0009_07FF, CMD_OK);
    wait_entry_state(int'(CL_WAITING), "overlay bit 2047");
    host(CMD_DISABLE, 6, 0, 0, 0, 0, CMD_OK);
    settle();
    check_status_words();
  endtask

  // Outcomes at the engine: installed, late while waiting, late while
  // computing, discarded, and a CL entry that carries no overlay state.
  task automatic entry_outcomes();
    int active_channels[3];
    active_channels = '{5, 1, 9};
    foreach (active_channels[i]) begin
      int channel;
      channel = active_channels[i];
      if (m_state[channel] == M_DISABLED) host(CMD_ENABLE, channel, 0, 0, 0, 0, CMD_OK);
      host(CMD_NCO, channel, 0, 0, 32'h0100_0000, 32'h0400_0000, CMD_OK);
      settle();
      slew_expect_arg0 = 32'h1111_0000 + channel;
      slew_expect_arg1 = 32'h2222_0000;
      slew_expect_arg2 = 32'h3333_0000 + channel;
      host(CMD_INIT, channel, 0, slew_expect_arg2, slew_expect_arg0, slew_expect_arg1, CMD_OK);
      settle();
      wait_parked(channel);
      host(CMD_START, channel, 0, (last_complete_block + 2) & 32'hFFFF, 0, 0, CMD_OK);
      settle();
      entry_control[channel] = 1;
      entry_install[channel] = 0;
      entry_epoch[channel] = 16'd5;
    end
    wait_blocks(3);

    // on time: sent with every slot while waiting, then installed
    entry_request(CMD_OVERLAY, 5, 32'h0007_0064, CMD_OK);
    wait_entry_state(int'(CL_WAITING), "overlay on time");
    wait_blocks(2);
    entry_install[5] = 1;
    entry_epoch[5] = 16'd7;
    wait_entry_state(int'(CL_INSTALLED), "overlay installed");
    entry_install[5] = 0;

    // late while waiting
    entry_epoch[5] = 16'd19;
    entry_request(CMD_OVERLAY, 5, 32'h0014_0003, CMD_OK);
    wait_entry_state(int'(CL_WAITING), "overlay waiting");
    entry_epoch[5] = 16'd21;
    wait_entry_state(int'(CL_LATE), "overlay late while waiting");

    // late while computing: the epoch has passed when the request is made
    slew_latency = 2 * ML_BLOCK_CYCLES;
    entry_epoch[5] = 16'd40;
    host(CMD_OVERLAY, 5, 0, 32'h0027_0005, 0, 0, CMD_OK);
    settle();
    wait_entry_state(int'(CL_LATE), "overlay late while computing");
    while (m_slew_owner_valid) @(posedge clk);
    slew_latency = 0;
    check_status_words();

    // an install mark on the epoch after a late report changes nothing
    entry_install[5] = 1;
    wait_blocks(2);
    if (e_state != int'(CL_LATE)) fail("late entry changed");
    entry_install[5] = 0;

    // discarded while waiting
    entry_epoch[9] = 16'd3;
    entry_request(CMD_OVERLAY, 9, 32'h0009_0010, CMD_BAD_VALUE);  // channel 9 is on profile 1
    entry_epoch[5] = 16'd50;
    entry_request(CMD_OVERLAY, 5, 32'h0033_0010, CMD_OK);
    wait_entry_state(int'(CL_WAITING), "overlay before a park");
    host(CMD_PARK, 5, 0, 0, 0, 0, CMD_OK);
    settle();
    wait_parked(5);
    check_status_words();
    host(CMD_DISABLE, 5, 0, 0, 0, 0, CMD_OK);
    settle();
    wait_entry_state(int'(CL_DISCARDED), "overlay discarded");

    // a CL entry leaves the overlay state field at 0, and CL reports late too
    entry_epoch[1] = 16'd8;
    entry_request(CMD_CL_PHASE, 1, 32'h0009_0002, CMD_OK);
    wait_entry_state(int'(CL_WAITING), "CL waiting");
    wait_blocks(2);
    entry_epoch[1] = 16'd10;
    wait_entry_state(int'(CL_LATE), "CL late");

    // a channel that has tracked changes its profile only under a new generation
    host(CMD_PARK, 9, 0, 0, 0, 0, CMD_OK);
    settle();
    wait_parked(9);
    host(CMD_WRITE, 9, CTX_LANE_CFG, cfg_value(0, 20, 0), 0, 0, CMD_BAD_STATE);
    host(CMD_WRITE, 9, CTX_LANE_CFG, cfg_value(2, 10, 0), 0, 0, CMD_BAD_STATE);
    host(CMD_WRITE, 9, CTX_LANE_CFG, cfg_value(1, 3, 0), 0, 0, CMD_BAD_VALUE);  // same profile
    host(CMD_WRITE, 9, CTX_LANE_CFG, cfg_value(1, 10, 0), 0, 0, CMD_OK);
    host(CMD_START, 9, 0, (last_complete_block + 2) & 32'hFFFF, 0, 0, CMD_OK);
    settle();
    wait_blocks(3);
    host(CMD_PARK, 9, 0, 0, 0, 0, CMD_OK);
    settle();
    wait_parked(9);
    host(CMD_WRITE, 9, CTX_LANE_CFG, cfg_value(2, 10, 0), 0, 0, CMD_BAD_STATE);
    host(CMD_DISABLE, 9, 0, 0, 0, 0, CMD_OK);
    host(CMD_ENABLE, 9, 0, 0, 0, 0, CMD_OK);
    host(CMD_WRITE, 9, CTX_LANE_CFG, cfg_value(2, 10, 0), 0, 0, CMD_OK);
    host(CMD_WRITE, 9, CTX_LANE_CFG, cfg_value(0, 7, 0), 0, 0, CMD_OK);
    settle();
    check_weil_busy("profile changes after a new ENABLE");
    check_status_words();
  endtask

  task automatic run_weil();
    repeat (5) @(posedge clk);
    set_weil_profiles();
    rst_n <= 1'b1;
    repeat (3) @(posedge clk);
    fe_enable = 1;
    check_weil_busy("after reset");

    lane40_storage();
    weil_load_register();
    $display("%0d: lane 40 of 24 channels stored and read back", cycle);
    write_checks();
    check_weil_array("after the write checks");
    $display("%0d: WRITE, NCO and subcarrier checks done", cycle);
    overlay_checks();
    $display("%0d: overlay request checks done", cycle);
    entry_outcomes();
    check_weil_busy("end");
    check_status_words();

    if (late_seen != late_expected)
      fail($sformatf("%0d late pulses, expected %0d", late_seen, late_expected));
    if (late_expected < 3) fail("fewer than three late reports");
    if (entries_delivered == 0) fail("no entry reached the engine");
    if (sched_reject_count != 32'(status_counts[CMD_BAD_STATE] + status_counts[CMD_BAD_VALUE] +
                                  status_counts[CMD_BUSY] + status_counts[CMD_UNSUPPORTED]))
      fail("reject count");
    $display(
        "results %0d: ok %0d, bad state %0d, bad value %0d, busy %0d, stale %0d, unsupported %0d",
        results_seen, status_counts[0], status_counts[1], status_counts[2], status_counts[3],
        status_counts[4], status_counts[5]);
    $display("entries sent %0d, late reports %0d, table lock checks %0d, array lane checks %0d",
             entries_delivered, late_seen, weil_busy_checks, checks_weil);
  endtask
