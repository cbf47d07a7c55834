class ml_slew_l1c_test extends ml_slew_model_test;
  localparam int ProfileL1c = 1;
  localparam int ProfileShortCut = 2;  // two overlays, a cut of a few bits
  localparam int ProfilePilotOnly = 3;
  localparam int CodeChips = 10230;
  localparam int OverlayFlagBit = 22;  // with the CL flag, k overlay clocks instead of chips

  int overlay_checks;
  int code_ends;
  int cuts;

  function new(virtual ml_slew_if slew_if, int band_index, int unsigned test_seed);
    bit [ML_PROFILES*PBUS_BITS-1:0] bus;
    super.new(slew_if, band_index, test_seed);
    profiles[ProfileL1c] = ml_test_profiles::l1c();
    profiles[ProfileShortCut] = ml_test_profiles::l1c(1'b1);
    profiles[ProfileShortCut].overlay_length = OVERLAY_COUNT_BITS'($urandom_range(2, 9));
    profiles[ProfilePilotOnly] = ml_test_profiles::l1c();
    profiles[ProfilePilotOnly].weil_arms = 2'b10;
    profiles[ProfilePilotOnly].overlay_length = '0;
    profiles[ProfilePilotOnly].sec_code[ML_ARM_PILOT] = ml_test_profiles::secondary("110");
    profiles[ProfilePilotOnly].sec_length[ML_ARM_PILOT] = 3;
    for (int p = 0; p < ML_PROFILES; p++) bus[PBUS_BITS*p+:PBUS_BITS] = profiles[p].to_bus();
    vif.profile_bus <= bus;
  endfunction

  // Weil lanes and overlay generators of a parked channel, garbage in the engine words
  function void configure_weil(int channel, int profile_index);
    ml_ctx c = contexts[channel];
    configure(channel, profile_index);
    if (profiles[profile_index].weil_mode()) ml_test_profiles::random_l1c_channel(c);
  endfunction

  // Slew count that puts chip 0 of the code just past entry 4, give or take a few
  function int unsigned to_code_end(int channel, int past);
    int length = profiles[contexts[channel].profile()].code_length();
    int index = contexts[channel].code_index();
    return ((length - ML_WINDOW_CHIPS - index) % length + length) % length + past;
  endfunction

  // Coverage is taken from the model, so it shows whatever the port returns.
  task check_slew(int channel, int unsigned count, bit [31:0] args[3]);
    ml_ctx expected = contexts[channel].copy();
    ml_cgen_model::slew(expected, profiles[expected.profile()], count);
    if (expected.code_index() < contexts[channel].code_index() || count >= CodeChips) code_ends++;
    if (expected.overlay_count() < contexts[channel].overlay_count()) cuts++;
    operate(channel, 1'b0, count, args);
  endtask

  // The slew engine loads the whole context, so the bench may put the overlay
  // at any bit between operations.
  function void set_overlay_phase(int channel, int k);
    ml_ctx c = contexts[channel];
    bit [OVERLAY_BITS-1:0] state0;
    bit [OVERLAY_BITS-1:0] state1;
    int count;
    ml_cgen_model::overlay_phase_state(c, profiles[c.profile()], k, state0, state1, count);
    c.set_overlay_state(state0, state1, count);
  endfunction

  // OVERLAY PHASE
  // INIT with the CL and overlay flags computes the overlay after k clocks
  // from the initial states into word 5.
  task overlay_phase(int channel, int k);
    ml_ctx c = contexts[channel];
    ml_profile p = profiles[c.profile()];
    bit [OVERLAY_BITS-1:0] state0;
    bit [OVERLAY_BITS-1:0] state1;
    int count;
    ml_word_t stored;
    int cycles = 0;
    int limit = 2 + (k + ML_SLEW_CHIPS_PER_CYCLE - 1) / ML_SLEW_CHIPS_PER_CYCLE;
    bit [31:0] args[3] = '{$urandom, $urandom, $urandom};
    ml_cgen_model::overlay_phase_state(c, p, k, state0, state1, count);
    operations++;

    for (int w = 0; w < ML_CTX_WORDS; w++) begin
      vif.slew_load_valid <= 1'b1;
      vif.slew_load_index <= 4'(w);
      vif.slew_load_data  <= c.pack(w);
      @(posedge vif.clk);
    end
    vif.slew_load_valid <= 1'b0;
    vif.slew_start <= 1'b1;
    vif.slew_init <= 1'b1;
    vif.slew_channel <= 5'(channel);
    vif.slew_count <= 24'(k) | (24'd1 << CL_SLEW_FLAG_BIT) | (24'd1 << OverlayFlagBit);
    vif.slew_args <= {args[2], args[1], args[0]};
    @(posedge vif.clk);
    vif.slew_start <= 1'b0;
    do begin
      @(posedge vif.clk);
      cycles++;
    end while (!vif.slew_done && cycles < limit + 1000);
    if (!vif.slew_done) error($sformatf("channel %0d overlay bit %0d: no slew_done", channel, k));
    if (cycles > limit + 4)
      error($sformatf("overlay bit %0d took %0d cycles, limit %0d", k, cycles, limit));

    vif.slew_store_request <= 1'b1;
    vif.slew_store_index   <= 4'(CTX_W_CODE);
    @(posedge vif.clk);
    vif.slew_store_request <= 1'b0;
    @(negedge vif.clk);
    stored = vif.slew_store_data;
    @(posedge vif.clk);
    overlay_checks++;
    if (stored[CTX_OVERLAY0_LSB+:OVERLAY_BITS] != state0 ||
        stored[CTX_OVERLAY1_LSB+:OVERLAY_BITS] != state1 ||
        int'(stored[CTX_OVERLAY_COUNT_LSB+:OVERLAY_COUNT_BITS]) != count)
      error($sformatf(
            "channel %0d overlay bit %0d: states %h %h count %0d, model %h %h count %0d",
            channel,
            k,
            stored[CTX_OVERLAY0_LSB+:OVERLAY_BITS],
            stored[CTX_OVERLAY1_LSB+:OVERLAY_BITS],
            stored[CTX_OVERLAY_COUNT_LSB+:OVERLAY_COUNT_BITS],
            state0,
            state1,
            count
            ));
  endtask

  virtual task run();
    bit [31:0] args[3];
    for (int c = 0; c < ML_CHANNELS; c++) begin
      int profile_index = c % ML_PROFILES == 0 ? ProfileL1c : c % ML_PROFILES;
      int length = int'(profiles[profile_index].overlay_length);
      configure_weil(c, profile_index);
      args = '{$urandom, $urandom, $urandom};
      operate(c, 1'b1, 0, args);

      // Small slews, then across the code end at each window entry
      operate(c, 1'b0, 0, args);
      operate(c, 1'b0, $urandom_range(1, 17), args);
      check_slew(c, to_code_end(c, int'($urandom_range(0, 9)) - 4), args);
      check_slew(c, to_code_end(c, $urandom_range(0, 4)), args);

      // Whole periods, with the overlay cut for the short profile
      check_slew(c, CodeChips * $urandom_range(1, 12) + $urandom_range(7), args);
      if (length != 0) begin
        set_overlay_phase(c, length - 1 - $urandom_range(1));
        check_slew(c, to_code_end(c, 0) + CodeChips * $urandom_range(0, 3) + $urandom_range(4),
                   args);
      end

      // Overlay phases, both ends of the range
      overlay_phase(c, 0);
      overlay_phase(c, length == 0 ? 2047 : length - 1);
      overlay_phase(c, $urandom_range(length == 0 ? 2047 : length - 1));

      // A second INIT over a slewed channel, sometimes from another profile
      if (c % 3 == 0) begin
        configure_weil(c, c % 6 == 0 ? ml_test_profiles::ProfileCa : profile_index);
        args = '{$urandom, $urandom, $urandom};
        operate(c, 1'b1, 0, args);
        check_slew(c, $urandom_range(30000), args);
      end
    end

    // Largest count on an L1C channel
    check_slew(4, (1 << ML_SLEW_BITS) - 1, args);
  endtask

  virtual function bit passed();
    $display("slew_l1c: %0d code ends, %0d overlay cuts, %0d overlay phases", code_ends, cuts,
             overlay_checks);
    if (code_ends == 0 || cuts == 0 || overlay_checks == 0) error("a Weil case was never reached");
    return super.passed();
  endfunction
endclass
