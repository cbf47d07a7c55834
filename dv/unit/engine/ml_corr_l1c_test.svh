class ml_corr_l1c_test extends ml_corr_test;
  localparam int ProfileL1c = 1;
  localparam int ProfileL1cSwapped = 2;  // data TMBOC, pilot BOC(1,1), two overlays
  localparam int ProfilePilotOnly = 3;  // only the pilot a Weil arm, data BPSK, no cut
  localparam int CodeChips = 10230;

  ml_corr_l1c_driver l1c_driver;
  int blocks = 100;
  int table_accesses = 60;  // page accesses while the channels run
  int entry_channel = -1;
  int entry_offset;
  bit [OVERLAY_BITS-1:0] entry_state0;
  bit [OVERLAY_BITS-1:0] entry_state1;
  int entry_count;

  // COVERAGE
  int weil_slots;
  int code_ends;
  int pads_crossed;
  int installs;
  int entries_missed;
  int moves;
  int late_moves;
  int replaced_moves;
  int overlay_cuts;

  function new(virtual ml_eng_if vif, int band_index, int unsigned seed);
    super.new("engine_l1c", vif, band_index, seed);
    l1c_driver = new(vif, band_index, scoreboard);
    driver = l1c_driver;
    void'($value$plusargs("blocks=%d", blocks));
    void'($value$plusargs("table_accesses=%d", table_accesses));
    l1c_driver.follow_model = $test$plusargs("follow_model");
    // C/A with a TMBOC data arm: no slots outside Weil mode, so it acts as BOC(1,1)
    profiles[ml_test_profiles::ProfileCa].modulation[ML_ARM_DATA] = MOD_TMBOC;
    profiles[ProfileL1c] = ml_test_profiles::l1c();
    profiles[ProfileL1cSwapped] = swapped_profile();
    profiles[ProfilePilotOnly] = pilot_only_profile();
    apply_profiles();
  endfunction

  // PROFILES
  function ml_profile swapped_profile();
    ml_profile p = ml_test_profiles::l1c(1'b1);
    p.modulation[ML_ARM_DATA] = MOD_TMBOC;
    p.modulation[ML_ARM_PILOT] = MOD_BOC11;
    p.pad = WEIL_PAD_CHIPS'($urandom);
    p.tmboc_mask = {1'($urandom), $urandom};
    p.overlay_length = OVERLAY_COUNT_BITS'($urandom_range(2, 40));
    return p;
  endfunction

  function ml_profile pilot_only_profile();
    ml_profile p = ml_test_profiles::l1c();
    p.weil_arms = 2'b10;
    p.modulation[ML_ARM_DATA] = MOD_BPSK;
    p.modulation[ML_ARM_PILOT] = 2'd3;
    p.overlay_length = '0;
    p.sec_code[ML_ARM_PILOT] = ml_test_profiles::secondary("0110100");
    p.sec_length[ML_ARM_PILOT] = 7;
    return p;
  endfunction

  // CORRELATORS
  // Gated only on BPSK arms and BOC(1,1)-only only on TMBOC arms, as the
  // configuration command allows
  function bit [15:0] weil_corr_field(int profile_index);
    int offsets[14] = '{-512, 512, -256, 256, -128, 128, 0, 1, -1, 21, -22, 43, -384, 384};
    ml_profile p = profiles[profile_index];
    int offset = $urandom_range(99) < 50 ? offsets[$urandom_range(13)] : $urandom_range(1024) - 512;
    int arm = $urandom_range(1);
    bit [15:0] field = '0;
    field[CORR_OFFSET_LSB+:ML_OFFSET_BITS] = ML_OFFSET_BITS'(offset);
    field[CORR_ARM_BIT] = 1'(arm);
    if (!p.boc(arm)) field[CORR_KIND_BIT] = 1'($urandom_range(1));
    if (p.tmboc(arm)) field[CORR_BOC11_BIT] = 1'($urandom_range(1));
    return field;
  endfunction

  // Channels 0 and 1 sweep every offset from -512 to 512, eight a block,
  // on the data and pilot arms of the L1C profile.
  function void sweep_offsets(ml_corr_channel ch, int step);
    ml_profile p = profiles[ch.ctx.profile()];
    int arm = ch.index;
    for (int j = 0; j < ML_CORRELATORS; j++) begin
      int offset = (step * ML_CORRELATORS + j) % (2 * ML_OFFSET_LIMIT + 1) - ML_OFFSET_LIMIT;
      ch.ctx.set_corr(j, offset, arm, 1'b0, p.tmboc(arm) && j % 2 != 0);
    end
  endfunction

  // CHANNELS
  function int random_profile();
    int roll = $urandom_range(99);
    if (roll < 15) return ml_test_profiles::ProfileCa;
    if (roll < 65) return ProfileL1c;
    if (roll < 85) return ProfileL1cSwapped;
    return ProfilePilotOnly;
  endfunction

  function int random_multiplier();
    int choices[5] = '{1, 2, 4, 8, 16};
    return $urandom_range(1) != 0 ? 16 : choices[$urandom_range(4)];
  endfunction

  // Puts the overlay at bit k, as k clocks from the initial states leave it
  function void set_overlay_phase(ml_ctx c, ml_profile p, int k);
    bit [OVERLAY_BITS-1:0] state0;
    bit [OVERLAY_BITS-1:0] state1;
    int count;
    ml_cgen_model::overlay_phase_state(c, p, k, state0, state1, count);
    c.set_overlay_state(state0, state1, count);
  endfunction

  function void weil_channel(ml_corr_channel ch, int profile_index);
    bit [31:0] args[3];
    int unsigned slew_chips;
    int multiplier = random_multiplier();
    int doppler = $urandom_range(2000) - 1000;
    ml_profile p = profiles[profile_index];
    ml_ctx c = ch.ctx;
    c.set_cfg(profile_index, random_dump_period(profile_index), $urandom_range(8),
              $urandom_range(255), 1'($urandom_range(1)));
    for (int j = 0; j < ML_CORRELATORS; j++)
    c.lane[4+j/2][16*(j%2)+:16] = weil_corr_field(profile_index);
    if (p.weil_mode()) begin
      ml_test_profiles::random_l1c_channel(c);
    end else begin
      c.lane[CTX_LANE_INIT0] = 32'(ml_test_profiles::random_init(profile_index, 0));
      c.lane[CTX_LANE_INIT1] = 32'(ml_test_profiles::random_init(profile_index, 1));
      c.lane[CTX_LANE_INIT2] = 32'(ml_test_profiles::random_init(profile_index, 2));
      c.weil_lane = $urandom & 32'h07FF_FFFF;
    end
    c.lane[CTX_LANE_PEND_CARRIER] = 32'($urandom_range(20_000_000) - 10_000_000);
    c.lane[CTX_LANE_PEND_CODE] = nominal_code_rate(profile_index) * multiplier + 32'(doppler);
    c.lane[CTX_LANE_PEND_BLOCK] = $urandom & 32'hFFFF;
    args = '{$urandom, $urandom, $urandom};

    // Near the code end, far into the code, or a few chips in
    case ($urandom_range(3))
      0: slew_chips = $urandom_range(50);
      1: slew_chips = CodeChips - 5 - $urandom_range(2000);
      2: slew_chips = $urandom_range(3 * CodeChips);
      default: slew_chips = 2 * CodeChips - 5 - $urandom_range(600);
    endcase
    ch.init(p, band, args, slew_chips);

    if (p.weil_mode()) begin
      // Overlay at any bit, often just before its cut
      int length = int'(p.overlay_length);
      int k = $urandom_range(1) != 0 && length != 0 ? length - 1 - $urandom_range(1) :
          $urandom_range(length == 0 ? 2047 : length - 1);
      if (k < 0) k = 0;
      set_overlay_phase(c, p, k);
      // A pad just ahead of the prompt for some channels
      if ($urandom_range(2) == 0) begin
        int ahead = (c.code_index() + $urandom_range(5, 400)) % p.code_length();
        int arm = $urandom_range(1);
        int insert = ahead + 1 > int'(p.weil_length) ? int'(p.weil_length) : ahead + 1;
        c.set_weil(arm, c.weil_index(arm), insert);
      end
    end
    ch.generation = 4'($urandom);
    ch.active = 1'b1;
    ch.activate_due = 1'b1;
  endfunction

  // NCO update, a third of them with a half-chip move
  function void random_nco(ml_corr_channel ch, bit [31:0] block);
    bit [15:0] effective = block[15:0] + 16'($urandom_range(5)) - 16'd2;
    bit [31:0] code = ch.ctx.code_rate + 32'($urandom_range(2000) - 1000);
    bit [31:0] carrier = ch.ctx.carrier_rate + 32'($urandom_range(2000) - 1000);
    bit [1:0] move_values[3] = '{MOVE_NONE, MOVE_AHEAD, MOVE_BACK};
    ch.nco(carrier, code, effective);
    ch.ctx.lane[CTX_LANE_PEND_BLOCK][NCO_MOVE_LSB+:2] = move_values[$urandom_range(2)];
  endfunction

  // OVERLAY ENTRIES
  // One channel at a time gets an entry with every slot, for its own epoch
  // count or one next to it, as the scheduler sends the band's one entry.
  // The channel whose next chip 0 comes soonest gets the entry.
  function void choose_entry_channel();
    real soonest = 1.0e9;
    entry_channel = -1;
    foreach (channels[c]) begin
      ml_ctx ctx = channels[c].ctx;
      ml_profile p = profiles[ctx.profile()];
      if (channels[c].active && p.weil_mode() && ctx.code_rate != 0) begin
        int length = p.code_length();
        int chips = ((length - ML_WINDOW_CHIPS - ctx.code_index()) % length + length) % length;
        real blocks = real'(chips) / (real'(ctx.code_rate) / 4294967296.0 * ML_BLOCK_SAMPLES);
        if (blocks < soonest) begin
          soonest = blocks;
          entry_channel = c;
        end
      end
    end
    if (entry_channel < 0) return;
    entry_offset = $urandom_range(3) == 0 ? int'($urandom_range(1)) * 2 - 1 : 0;
    begin
      ml_ctx c = channels[entry_channel].ctx;
      ml_profile p = profiles[c.profile()];
      int length = int'(p.overlay_length);
      int k = $urandom_range(length == 0 ? 2047 : length - 1);
      ml_cgen_model::overlay_phase_state(c, p, k, entry_state0, entry_state1, entry_count);
    end
  endfunction

  function void set_entry(ml_corr_channel ch, bit [31:0] block);
    bit [15:0] count = ch.activate_due ? block[15:0] : ch.ctx.epoch;
    l1c_driver.cl_valid = 1'b0;
    if (ch.index != entry_channel) return;
    l1c_driver.cl_valid = 1'b1;
    l1c_driver.cl_epoch = count + 16'(entry_offset);
    l1c_driver.cl_state = ML_LFSR_BITS'(entry_state0);
    l1c_driver.cl_state1 = entry_state1;
    l1c_driver.cl_count = 20'(entry_count);
  endfunction

  // SLOT WITH COVERAGE
  task weil_slot(ml_corr_channel ch, bit [31:0] block, bit [7:0] samples[ML_BLOCK_SAMPLES]);
    ml_profile p = profiles[ch.ctx.profile()];
    int index_before = ch.ctx.code_index();
    int count_before = ch.ctx.overlay_count();
    bit [15:0] distance = block[15:0] - ch.ctx.lane[CTX_LANE_PEND_BLOCK][15:0];
    bit move = ch.pending && !distance[15] &&
        ch.ctx.lane[CTX_LANE_PEND_BLOCK][NCO_MOVE_LSB+:2] != MOVE_NONE;
    bit replacing = ch.replaced;
    set_entry(ch, block);
    l1c_driver.run_weil_slot(ch, block, samples);
    repeat ($urandom_range(slot_gap_max)) @(posedge driver.vif.clk);
    if (!p.weil_mode()) return;
    weil_slots++;
    if (move) moves++;
    if (move && distance != 0) late_moves++;
    if (move && replacing) replaced_moves++;
    begin
      ml_ctx after = l1c_driver.last_expected;
      if (after.code_index() < index_before) code_ends++;
      for (int a = 0; a < ML_ARMS; a++) begin
        int pad = after.weil_insert(a) - 1;
        if (index_before <= pad + 6 && after.code_index() + 4 >= pad) pads_crossed++;
      end
      if (after.cl_mark) begin
        installs++;
        entry_channel = -1;
      end else if (ch.index == entry_channel && after.code_index() < index_before) begin
        entries_missed++;
        entry_channel = -1;
      end else if (after.overlay_count() == 0 && count_before != 0) begin
        overlay_cuts++;
      end
    end
  endtask

  virtual task run();
    bit [31:0] block = 32'h0003_FF80 + $urandom_range(15);
    bit [7:0] samples[ML_BLOCK_SAMPLES];
    bit [31:0] image[TABLE_WORDS];

    bit traffic_done = 1'b0;

    if (band != ML_BAND_L1) scoreboard.error($sformatf("L1C test on band %0d", band));
    ml_code_table::load_words(ml_test_profiles::L1cLength, image);
    l1c_driver.load_table(image);
    fork
      begin
        l1c_driver.table_traffic(table_accesses);
        traffic_done = 1'b1;
      end
    join_none

    foreach (channels[c]) weil_channel(channels[c], c < 2 ? ProfileL1c : random_profile());

    for (int b = 0; b < blocks; b++) begin
      if ($urandom_range(49) == 0) begin
        block++;
        foreach (channels[c]) if (channels[c].active) channels[c].overrun_due = 1'b1;
      end
      signal.fill(samples, $urandom_range(ml_corr_signal::Modes - 1));
      if (entry_channel < 0 && $urandom_range(3) == 0) choose_entry_channel();

      foreach (channels[c]) begin
        ml_corr_channel ch = channels[c];
        if (!ch.active) begin
          if (--ch.idle_blocks > 0) continue;
          weil_channel(ch, c < 2 ? ProfileL1c : random_profile());
        end
        if (c < 2) sweep_offsets(ch, b);
        if ($urandom_range(99) < 8) random_nco(ch, block);
        if ($urandom_range(99) < 3)
          ch.ctx.lane[4+$urandom_range(3)] = {
            weil_corr_field(ch.ctx.profile()), weil_corr_field(ch.ctx.profile())
          };
        weil_slot(ch, block, samples);
        if ($urandom_range(199) == 0) begin
          ch.active = 1'b0;
          ch.idle_blocks = $urandom_range(1, 3);
          if (c == entry_channel) entry_channel = -1;
        end
      end
      block++;
    end
    wait (traffic_done);
    driver.finish();
  endtask

  virtual function bit passed();
    $display("l1c: %0d table page accesses, %0d refused, slowest answer %0d cycles",
             l1c_driver.table_accesses, l1c_driver.table_refusals, l1c_driver.table_slowest);
    if (l1c_driver.table_refusals == 0 && table_accesses > 0)
      scoreboard.error("no table access was refused");
    $display(
        "l1c: %0d Weil slots, %0d code ends, %0d pads crossed, %0d overlay cuts, %0d moves (%0d late, %0d replacing), %0d installs, %0d entries not installed",
        weil_slots, code_ends, pads_crossed, overlay_cuts, moves, late_moves, replaced_moves,
        installs, entries_missed);
    if (weil_slots == 0 || code_ends == 0 || pads_crossed == 0 || moves == 0 || installs == 0 ||
        late_moves == 0 || replaced_moves == 0)
      scoreboard.error("a Weil case was never reached");
    return super.passed();
  endfunction
endclass
