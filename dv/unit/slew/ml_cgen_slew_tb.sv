// Unit test of ml_cgen_slew against the chip-by-chip model.
module ml_cgen_slew_tb;

  import ml_slew_model_pkg::*;

  localparam int Band = 2;
  localparam int ProfileBits = PBUS_BITS;
  localparam int SlotCa = 0;
  localparam int SlotL2c = 1;
  localparam int SlotDetect = 2;
  localparam int SlotL5 = 3;
  localparam int ClMaxChips = (1 << ML_SLEW_BITS) - 1;
  localparam int ClPhaseLast = 74;

  // Test polynomials in Galois form, checked for maximal length below
  localparam logic [26:0] TapsCa0 = 27'h312;
  localparam logic [26:0] TapsCa1 = 27'h213;
  localparam logic [26:0] TapsCa2 = 27'h321;
  localparam logic [26:0] TapsLong0 = 27'h5d44e48;
  localparam logic [26:0] TapsLong1 = 27'h5041732;
  localparam logic [26:0] TapsL5A = 27'h1f29;
  localparam logic [26:0] TapsL5B = 27'h10fd;
  localparam logic [26:0] TapsL5C = 27'h10cb;
  localparam logic [19:0] Nh10 = 20'h002b0;  // bit 0 first
  localparam logic [19:0] Nh20 = 20'h72b20;

  logic clk = 1'b0;
  always #5 clk = ~clk;

  logic                               rst_n;
  logic [ML_PROFILES*ProfileBits-1:0] profile_bus;
  logic                               slew_load_valid;
  logic [                        3:0] slew_load_index;
  logic [                      127:0] slew_load_data;
  logic                               slew_start;
  logic                               slew_init;
  logic [                        4:0] slew_channel;
  logic [                       23:0] slew_count;
  logic [                       95:0] slew_args;
  logic                               slew_busy;
  logic                               slew_done;
  logic                               slew_store_request;
  logic [                        3:0] slew_store_index;
  logic [                      127:0] slew_store_data;

  ml_cgen_slew #(
      .BAND(Band)
  ) u_dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .profile_bus       (profile_bus),
      .slew_load_valid   (slew_load_valid),
      .slew_load_index   (slew_load_index),
      .slew_load_data    (slew_load_data),
      .slew_start        (slew_start),
      .slew_init         (slew_init),
      .slew_channel      (slew_channel),
      .slew_count        (slew_count),
      .slew_args         (slew_args),
      .slew_busy         (slew_busy),
      .slew_done         (slew_done),
      .slew_store_request(slew_store_request),
      .slew_store_index  (slew_store_index),
      .slew_store_data   (slew_store_data)
  );

  // CHECK COUNTERS
  int errors = 0;
  int checks = 0;
  int slews = 0;
  int inits = 0;
  int cl_runs = 0;
  int weil_runs = 0;
  int overlay_runs = 0;
  int code_ends = 0;
  int overlay_cuts = 0;
  int slow_runs = 0;
  longint chips_total = 0;

  function automatic void fail(string message);
    errors++;
    if (errors <= 20) $display("ERROR %0t: %s", $time, message);
  endfunction

  // PROFILES
  profile_t standard[ML_PROFILES];

  function automatic profile_t blank_profile();
    profile_t profile;
    foreach (profile.taps[k]) begin
      profile.taps[k] = '0;
      profile.short_count[k] = 0;
      profile.lfsr_slots[k] = 2'b00;
      profile.restart[k] = 1'b0;
    end
    foreach (profile.select[a]) begin
      profile.select[a] = '0;
      profile.arm_slots[a] = 2'b00;
      profile.sec_code[a] = '0;
      profile.sec_length[a] = 0;
    end
    profile.ms_chips = 1023;
    profile.period_ms = 1;
    profile.weil_arms = 2'b00;
    profile.overlay_select = 2'b00;
    profile.weil_length = 0;
    profile.overlay_length = 0;
    return profile;
  endfunction

  // The four signals of the specification's profile table
  function automatic void build_standard();
    profile_t ca, l2c, detect, l5;

    ca = blank_profile();
    ca.taps[0] = TapsCa0;
    ca.taps[1] = TapsCa1;
    ca.lfsr_slots[0] = 2'b11;
    ca.lfsr_slots[1] = 2'b11;
    ca.select[0] = 3'b011;
    ca.arm_slots[0] = 2'b11;

    l2c = blank_profile();
    l2c.taps[0] = TapsLong0;
    l2c.taps[1] = TapsLong1;
    l2c.short_count[0] = 767250;
    l2c.short_count[1] = 10230;
    l2c.lfsr_slots[0] = 2'b10;
    l2c.lfsr_slots[1] = 2'b01;
    l2c.select[0] = 3'b010;
    l2c.arm_slots[0] = 2'b01;
    l2c.select[1] = 3'b001;
    l2c.arm_slots[1] = 2'b10;
    l2c.period_ms = 20;

    detect = blank_profile();
    detect.taps[0] = TapsCa0;
    detect.taps[1] = TapsLong1;
    detect.taps[2] = TapsCa2;
    detect.short_count[1] = 10230;
    detect.lfsr_slots[0] = 2'b11;
    detect.lfsr_slots[1] = 2'b01;
    detect.lfsr_slots[2] = 2'b11;
    detect.select[0] = 3'b010;
    detect.arm_slots[0] = 2'b01;
    detect.select[1] = 3'b101;
    detect.arm_slots[1] = 2'b11;
    detect.period_ms = 20;

    l5 = blank_profile();
    l5.taps[0] = TapsL5A;
    l5.taps[1] = TapsL5B;
    l5.taps[2] = TapsL5C;
    l5.short_count[0] = 8190;
    foreach (l5.lfsr_slots[k]) begin
      l5.lfsr_slots[k] = 2'b11;
      l5.restart[k] = 1'b1;
    end
    l5.select[0] = 3'b011;
    l5.arm_slots[0] = 2'b11;
    l5.select[1] = 3'b101;
    l5.arm_slots[1] = 2'b11;
    l5.ms_chips = 10230;
    l5.sec_code[0] = Nh10;
    l5.sec_length[0] = 10;
    l5.sec_code[1] = Nh20;
    l5.sec_length[1] = 20;

    standard[SlotCa] = ca;
    standard[SlotL2c] = l2c;
    standard[SlotDetect] = detect;
    standard[SlotL5] = l5;
  endfunction

  function automatic int stages_of(logic [26:0] taps);
    for (int b = 26; b >= 0; b--) if (taps[b]) return b + 1;
    return 0;
  endfunction

  // Every test polynomial must give a sequence of 2^n - 1 states.
  function automatic void check_maximal(logic [26:0] taps);
    int            stages = stages_of(taps);
    logic   [26:0] state = 27'd1;
    longint        period = 0;
    longint        limit = (longint'(1) << stages) - 1;
    do begin
      state = galois(state, taps);
      period++;
    end while (state != 27'd1 && period <= limit);
    checks++;
    if (period != limit) fail($sformatf("taps %h give period %0d, not %0d", taps, period, limit));
  endfunction

  // A profile that runs one chip a cycle or sits at odd values.
  function automatic profile_t random_profile();
    profile_t profile = blank_profile();
    foreach (profile.taps[k]) begin
      profile.taps[k] = 27'($urandom);
      case ($urandom_range(
          3
      ))
        0: profile.short_count[k] = 0;
        1: profile.short_count[k] = $urandom_range(12, 1);
        2: profile.short_count[k] = $urandom_range(300, 1);
        default: profile.short_count[k] = wrap($urandom, CountBits[k]);
      endcase
      profile.lfsr_slots[k] = 2'($urandom);
      profile.restart[k] = 1'($urandom);
    end
    foreach (profile.select[a]) begin
      profile.select[a] = 3'($urandom);
      profile.arm_slots[a] = 2'($urandom);
      profile.sec_code[a] = 20'($urandom);
      profile.sec_length[a] = $urandom_range(20);
    end
    case ($urandom_range(
        3
    ))
      0: profile.ms_chips = $urandom_range(9, 1);
      1: profile.ms_chips = $urandom_range(100, 1);
      2: profile.ms_chips = 0;
      default: profile.ms_chips = $urandom_range(16383);
    endcase
    return profile;
  endfunction

  function automatic bit is_fast(profile_t profile);
    if (profile.ms_chips != 0 && profile.ms_chips < ML_SLEW_CHIPS_PER_CYCLE) return 0;
    if (is_weil(profile)) return profile.weil_length + 7 >= ML_SLEW_CHIPS_PER_CYCLE;
    foreach (profile.short_count[k]) begin
      if (profile.short_count[k] != 0 && profile.short_count[k] < ML_SLEW_CHIPS_PER_CYCLE &&
          profile.lfsr_slots[k] != 0)
        return 0;
    end
    return 1;
  endfunction

  function automatic void set_profile_bus(int slot, profile_t profile);
    profile_bus[slot*ProfileBits+:ProfileBits] = pack_profile(profile);
  endfunction

  // RANDOM CONTEXTS
  function automatic word_t random_word();
    return {$urandom, $urandom, $urandom, $urandom};
  endfunction

  function automatic int unsigned near_end(int unsigned length, int unsigned spread);
    int unsigned back = $urandom_range(spread);
    return back < length ? length - 1 - back : 0;
  endfunction

  function automatic void set_initial(ref context_t ctx, input int k, input logic [26:0] state);
    int number = (k == 0) ? CTX_LANE_INIT0 : (k == 1) ? CTX_LANE_INIT1 : CTX_LANE_INIT2;
    ctx[number/ML_CTX_LANES][ML_CTX_LANE_BITS*(number%ML_CTX_LANES)+:ML_LFSR_BITS] = state;
  endfunction

  function automatic context_t random_context(int slot, profile_t profile, bit legal);
    context_t    ctx;
    generator_t  gen;
    int unsigned period;
    foreach (ctx[w]) ctx[w] = random_word();

    period = legal ? $urandom_range(20, 1) : $urandom_range(31);
    ctx[CTX_W_CONFIG][CFG_PROFILE_LSB+:ML_PROFILE_BITS] = ML_PROFILE_BITS'(slot);
    ctx[CTX_W_CONFIG][CFG_DUMP_MS_LSB+:ML_DUMP_MS_BITS] = ML_DUMP_MS_BITS'(period);

    gen = unpack_generator(ctx);
    for (int k = 0; k < ML_LFSRS; k++) begin
      int stages = stages_of(profile.taps[k]);
      int unsigned short_count = profile.short_count[k];
      if (legal && stages > 0) begin
        gen.lfsr[k] = 27'($urandom_range((1 << stages) - 1, 1));
        set_initial(ctx, k, 27'($urandom_range((1 << stages) - 1, 1)));
      end
      if (legal && short_count != 0) begin
        gen.count[k] = ($urandom_range(1) == 1) ? near_end(short_count, 40) :
            $urandom_range(short_count - 1);
      end
    end
    if (legal) begin
      int unsigned ms_chips = profile.ms_chips;
      gen.ms_chip = ($urandom_range(1) == 1) ? near_end(ms_chips, 40) :
          $urandom_range(ms_chips - 1);

      // Sometimes a short-cycle reload falls due a few clocks after the restart.
      for (int k = 0; k < ML_LFSRS; k++) begin
        int unsigned short_count = profile.short_count[k];
        int unsigned ms_left = ms_chips - gen.ms_chip;
        int unsigned after = $urandom_range(7, 1);
        if (short_count > ms_left + after && profile.restart[k] && $urandom_range(1) == 0)
          gen.count[k] = short_count - ms_left - after;
      end
      foreach (gen.sec_index[a]) begin
        if (profile.sec_length[a] != 0)
          gen.sec_index[a] = $urandom_range(profile.sec_length[a] - 1);
      end
      gen.dump_ms = $urandom_range(period - 1);
    end
    // A count above ms_chips runs to the 14-bit wrap without a millisecond end.
    if (!legal && $urandom_range(2) == 0)
      gen.ms_chip = (1 << ML_MS_CHIP_BITS) - 1 - $urandom_range(40);
    pack_generator(ctx, gen);
    return ctx;
  endfunction

  // PORT DRIVERS
  // Inputs change and outputs are sampled on the falling edge.
  task automatic idle_cycles(int cycles);
    repeat (cycles) @(negedge clk);
  endtask

  task automatic load_context(context_t ctx);
    for (int w = 0; w < ML_CTX_WORDS; w++) begin
      if ($urandom_range(3) == 0) idle_cycles($urandom_range(3, 1));
      slew_load_valid = 1'b1;
      slew_load_index = 4'(w);
      slew_load_data  = ctx[w];
      @(negedge clk);
      slew_load_valid = 1'b0;
      slew_load_index = 4'($urandom);
      slew_load_data  = random_word();
    end
  endtask

  task automatic run_operation(bit init, int channel, int unsigned chips, logic [95:0] args,
                               output int cycles);
    if (slew_busy) fail("slew_busy before the start");
    slew_start = 1'b1;
    slew_init = init;
    slew_channel = 5'(channel);
    slew_count = 24'(chips);
    slew_args = args;
    @(negedge clk);
    slew_start = 1'b0;
    slew_init = 1'($urandom);
    slew_count = 24'($urandom);
    slew_args = {$urandom, $urandom, $urandom};
    cycles = 1;
    while (!slew_done) begin
      if (!slew_busy) fail("slew_busy low before slew_done");
      if (cycles > ClMaxChips + 8) begin
        fail("no slew_done");
        break;
      end
      @(negedge clk);
      cycles++;
    end
    @(negedge clk);
    if (slew_busy) fail("slew_busy high after slew_done");
  endtask

  task automatic store_and_compare(context_t expected, string what);
    int order[ML_CTX_WORDS - CTX_FIRST_DYNAMIC];
    foreach (order[i]) order[i] = CTX_FIRST_DYNAMIC + i;
    for (int i = $size(order) - 1; i > 0; i--) begin
      int j = $urandom_range(i);
      int swap = order[i];
      order[i] = order[j];
      order[j] = swap;
    end
    if ($urandom_range(1) == 1) idle_cycles($urandom_range(4));
    foreach (order[i]) begin
      slew_store_request = 1'b1;
      slew_store_index   = 4'(order[i]);
      @(negedge clk);
      slew_store_request = 1'b0;
      slew_store_index   = 4'($urandom);
      checks++;
      if (slew_store_data !== expected[order[i]]) begin
        fail($sformatf(
             "%s: word %0d is %h, expected %h (diff %h)",
             what,
             order[i],
             slew_store_data,
             expected[order[i]],
             slew_store_data ^ expected[order[i]]
             ));
      end
      if ($urandom_range(2) == 0) idle_cycles($urandom_range(2, 1));
    end
  endtask

  // ONE OPERATION
  function automatic int expected_cycles(bit init, int unsigned chips, profile_t profile);
    int unsigned fill = init ? 5 : chips;
    return 2 + (is_fast(profile) ? (fill + 7) / 8 : fill);
  endfunction

  task automatic check_operation(inout context_t ctx, input profile_t profile, input bit init,
                                 input int unsigned chips, input string what, output int cycles);
    context_t        expected = ctx;
    int              channel = $urandom_range(ML_CHANNELS - 1);
    logic     [95:0] args = {$urandom, $urandom, $urandom};

    if (init && is_weil(profile)) begin
      model_weil_init(expected, profile, Band, channel, args);
      inits++;
    end else if (init) begin
      model_init(expected, profile, Band, channel, args);
      inits++;
    end else if (is_weil(profile)) begin
      model_weil_slew(expected, profile, chips);
      slews++;
      chips_total += longint'(chips);
    end else begin
      model_slew(expected, profile, chips);
      slews++;
      chips_total += longint'(chips);
    end
    if (is_weil(profile)) weil_runs++;
    if (!is_fast(profile)) slow_runs++;

    load_context(ctx);
    if ($urandom_range(1) == 1) idle_cycles($urandom_range(3));
    run_operation(init, channel, chips, args, cycles);
    checks++;
    if (cycles != expected_cycles(init, chips, profile)) begin
      fail($sformatf(
           "%s: %0d cycles, expected %0d", what, cycles, expected_cycles(init, chips, profile)));
    end
    store_and_compare(expected, what);
    ctx = expected;
  endtask

  // CL PHASE
  // The whole of word 5 is compared with the chip model, and LFSR 0 also with
  // 10,230 j plain Galois steps from its initial state.
  task automatic check_cl(int phase);
    context_t                    ctx = random_context(SlotL2c, standard[SlotL2c], 1);
    word_t                       expected = model_cl(ctx, standard[SlotL2c], phase);
    logic     [ML_LFSR_BITS-1:0] direct = ML_LFSR_BITS'(lane(ctx, CTX_LANE_INIT0));
    int                          cycles;
    int                          want = 2 + (phase * 20460 + 7) / 8;
    string                       what = $sformatf("CL phase %0d", phase);

    for (int n = 0; n < phase * 10230; n++) direct = galois(direct, standard[SlotL2c].taps[0]);
    load_context(ctx);
    run_operation(1, $urandom_range(ML_CHANNELS - 1), (1 << 23) | (phase * 20460), {
                  $urandom, $urandom, $urandom}, cycles);
    checks++;
    if (cycles != want) fail($sformatf("%s: %0d cycles, expected %0d", what, cycles, want));
    slew_store_request = 1'b1;
    slew_store_index   = 4'(CTX_W_CODE);
    @(negedge clk);
    slew_store_request = 1'b0;
    checks += 3;
    if (slew_store_data !== expected)
      fail($sformatf("%s: word 5 is %h, expected %h", what, slew_store_data, expected));
    if (slew_store_data[CTX_LFSR0_LSB+:ML_LFSR_BITS] !== direct)
      fail($sformatf("%s: LFSR 0 is %h, expected %h", what,
                     slew_store_data[CTX_LFSR0_LSB+:ML_LFSR_BITS], direct));
    if (slew_store_data[CTX_COUNT0_LSB+:CTX_COUNT0_BITS] !== CTX_COUNT0_BITS'(phase * 10230))
      fail($sformatf("%s: counter 0 is %0d", what,
                     slew_store_data[CTX_COUNT0_LSB+:CTX_COUNT0_BITS]));
    cl_runs++;
    if (phase == ClPhaseLast) $display("CL phase %0d: %0d cycles", phase, cycles);
  endtask

  // WEIL MODE
  // An L1C-like profile with test values of its own: both arms Weil, a
  // short secondary code on the data arm in some runs, and LFSR settings
  // that must be ignored.
  function automatic profile_t weil_profile(int unsigned length, bit random_lfsrs);
    profile_t profile = random_lfsrs ? random_profile() : blank_profile();
    profile.weil_arms = random_lfsrs ? 2'($urandom_range(3, 1)) : 2'b11;
    profile.overlay_select = random_lfsrs ? 2'($urandom) : 2'b01;
    profile.weil_length = length;
    profile.overlay_length = random_lfsrs ? $urandom_range(40) : 1800;
    profile.arm_slots[0] = random_lfsrs ? 2'($urandom) : 2'b11;
    profile.arm_slots[1] = random_lfsrs ? 2'($urandom) : 2'b11;
    if (!random_lfsrs) begin
      profile.ms_chips = 1023;
      profile.period_ms = 10;
    end else if (profile.ms_chips == 0 || profile.ms_chips > 2000) begin
      profile.ms_chips = $urandom_range(2000, 8);
    end
    return profile;
  endfunction

  function automatic context_t weil_context(int slot, profile_t profile);
    context_t    ctx = random_context(slot, profile, 0);
    generator_t  gen = unpack_generator(ctx);
    weil_t       weil;
    int unsigned length = profile.weil_length + 7;
    int unsigned period = $urandom_range(20, 1);

    ctx[CTX_W_CONFIG][CFG_DUMP_MS_LSB+:ML_DUMP_MS_BITS] = ML_DUMP_MS_BITS'(period);
    gen.ms_chip = $urandom_range(1) == 1 ? near_end(profile.ms_chips, 20) :
        $urandom_range(profile.ms_chips - 1);
    foreach (gen.sec_index[a]) begin
      gen.sec_index[a] = profile.sec_length[a] != 0 ? $urandom_range(profile.sec_length[a] - 1) : 0;
    end
    gen.dump_ms = $urandom_range(period - 1);
    pack_generator(ctx, gen);

    // T near the code end in most runs, so the slew crosses chip 0
    weil.index = $urandom_range(2) != 0 ? (length - 5 - $urandom_range(12) + length) % length :
        $urandom_range(length - 1);
    weil.slot = $urandom_range(TMBOC_SLOTS - 1);
    weil.overlay[0] = 11'($urandom);
    weil.overlay[1] = 11'($urandom);
    weil.overlay_count = profile.overlay_length == 0 ? $urandom_range(2047) :
        $urandom_range(1) == 1 ? profile.overlay_length - 1 - $urandom_range(
        profile.overlay_length - 1 < 3 ? profile.overlay_length - 1 : 3) :
        $urandom_range(profile.overlay_length - 1);
    pack_weil(ctx, weil);
    // Bits outside the Weil fields must come back as 0.
    ctx[CTX_W_CODE] |= {$urandom, $urandom, $urandom, $urandom} &
        ~weil_field_mask();
    return ctx;
  endfunction

  function automatic word_t weil_field_mask();
    word_t mask = '0;
    mask[CTX_OVERLAY0_LSB+:11] = '1;
    mask[CTX_OVERLAY1_LSB+:11] = '1;
    mask[CTX_WEIL_INDEX_LSB+:WEIL_LENGTH_BITS] = '1;
    mask[CTX_WEIL_SLOT_LSB+:TMBOC_SLOT_BITS] = '1;
    mask[CTX_OVERLAY_COUNT_LSB+:OVERLAY_COUNT_BITS] = '1;
    return mask;
  endfunction

  // Chips until the overlay clock, and how many overlay clocks a slew makes
  function automatic int unsigned chips_to_code_start(context_t ctx, profile_t profile);
    int unsigned length = profile.weil_length + 7;
    weil_t weil = unpack_weil(ctx);
    return (length - (weil.index + 5) % length) % length;
  endfunction

  task automatic count_events(context_t ctx, profile_t profile, int unsigned chips);
    int unsigned length = profile.weil_length + 7;
    int unsigned first = chips_to_code_start(ctx, profile);
    weil_t weil = unpack_weil(ctx);
    if (chips > first) begin
      int unsigned clocks = 1 + (chips - first - 1) / length;
      code_ends++;
      if (profile.overlay_length != 0 && weil.overlay_count + clocks >= profile.overlay_length)
        overlay_cuts++;
    end
  endtask

  task automatic check_weil(int slot, profile_t profile, int unsigned chips, string what);
    context_t ctx = weil_context(slot, profile);
    int cycles;
    set_profile_bus(slot, profile);
    count_events(ctx, profile, chips);
    check_operation(ctx, profile, 0, chips, what, cycles);
    set_profile_bus(slot, standard[slot]);
  endtask

  // OVERLAY STATE FOR BIT K
  // The captured fields of word 5 against the model and against k plain
  // Galois steps of each LFSR from its initial state.
  task automatic check_overlay(int slot, profile_t profile, int bit_k);
    context_t ctx = weil_context(slot, profile);
    weil_t expected = model_overlay(ctx, profile, bit_k);
    logic [10:0] direct[2];
    logic [31:0] init_lane[2];
    int cycles;
    int want = 2 + (bit_k + 7) / 8;
    string what = $sformatf("overlay bit %0d", bit_k);

    init_lane[0] = lane(ctx, CTX_LANE_INIT0);
    init_lane[1] = lane(ctx, CTX_LANE_INIT1);
    for (int k = 0; k < 2; k++) begin
      direct[k] = init_lane[k][OVL_INIT_LSB+:11];
      for (int n = 0; n < bit_k; n++) direct[k] = galois11(direct[k], init_lane[k][OVL_TAPS_LSB+:11]);
    end
    set_profile_bus(slot, profile);
    load_context(ctx);
    run_operation(1, $urandom_range(ML_CHANNELS - 1), (1 << 23) | (1 << 22) | bit_k, {
                  $urandom, $urandom, $urandom}, cycles);
    checks++;
    if (cycles != want) fail($sformatf("%s: %0d cycles, expected %0d", what, cycles, want));
    slew_store_request = 1'b1;
    slew_store_index   = 4'(CTX_W_CODE);
    @(negedge clk);
    slew_store_request = 1'b0;
    checks += 4;
    if (slew_store_data[CTX_LFSR0_LSB+:ML_LFSR_BITS] !== {16'd0, expected.overlay[0]} ||
        slew_store_data[CTX_OVERLAY1_LSB+:11] !== expected.overlay[1])
      fail($sformatf("%s: states %h %h, expected %h %h", what,
                     slew_store_data[CTX_LFSR0_LSB+:ML_LFSR_BITS],
                     slew_store_data[CTX_OVERLAY1_LSB+:11], expected.overlay[0],
                     expected.overlay[1]));
    if (expected.overlay[0] !== direct[0] || expected.overlay[1] !== direct[1])
      fail($sformatf("%s: model and plain steps differ", what));
    if (slew_store_data[CTX_COUNT0_LSB+:CTX_COUNT0_BITS] !== CTX_COUNT0_BITS'(bit_k))
      fail($sformatf("%s: count %0d", what, slew_store_data[CTX_COUNT0_LSB+:CTX_COUNT0_BITS]));
    set_profile_bus(slot, standard[slot]);
    overlay_runs++;
    if (bit_k == 1799) $display("overlay bit %0d: %0d cycles", bit_k, cycles);
  endtask

  task automatic weil_tests(int count);
    profile_t l1c = weil_profile(10223, 0);
    profile_t profile;
    context_t ctx;
    int cycles;
    int slot;
    int unsigned chips;
    int unsigned length;

    // INIT, then SLEW from that state across the first code end
    for (int select = 0; select < 4; select++) begin
      l1c.overlay_select = 2'(select);
      set_profile_bus(SlotCa, l1c);
      ctx = weil_context(SlotCa, l1c);
      check_operation(ctx, l1c, 1, 0, $sformatf("L1C INIT, overlay select %0d", select), cycles);
      if (cycles != 3) fail($sformatf("L1C INIT took %0d cycles", cycles));
      check_operation(ctx, l1c, 0, 10230 - 5 + 3, "L1C SLEW over the code end after INIT", cycles);
      check_operation(ctx, l1c, 0, 3 * 10230 + 17, "L1C SLEW over three code periods", cycles);
      set_profile_bus(SlotCa, standard[SlotCa]);
    end
    l1c.overlay_select = 2'b01;

    // SLEW ending on every chip around the code end, and over the overlay cut
    for (int offset = -10; offset <= 10; offset++) begin
      for (int select = 1; select < 4; select++) begin
        l1c.overlay_select = 2'(select);
        ctx = weil_context(SlotL2c, l1c);
        // the chip 0 after the next one when the next is too close
        chips = chips_to_code_start(ctx, l1c) + 3 + offset;
        if (int'(chips_to_code_start(ctx, l1c)) + 3 + offset < 0) chips += 10230;
        set_profile_bus(SlotL2c, l1c);
        count_events(ctx, l1c, chips);
        check_operation(ctx, l1c, 0, chips, $sformatf("L1C SLEW %0d around the code end", chips),
                        cycles);
        if (cycles != 2 + (int'(chips) + 7) / 8)
          fail($sformatf("L1C SLEW %0d took %0d cycles", chips, cycles));
        set_profile_bus(SlotL2c, standard[SlotL2c]);
      end
    end
    l1c.overlay_select = 2'b01;
    for (int n = 0; n < 6; n++) check_weil(SlotL5, l1c, $urandom_range(2 * 10230 * 3), "L1C long SLEW");

    // Overlay states: first, last and random bits
    check_overlay(SlotDetect, l1c, 0);
    check_overlay(SlotDetect, l1c, 1);
    check_overlay(SlotDetect, l1c, 8);
    check_overlay(SlotDetect, l1c, 9);
    check_overlay(SlotDetect, l1c, 1799);
    for (int n = 0; n < 6; n++) check_overlay(SlotDetect, l1c, $urandom_range(1799));
    profile = l1c;
    profile.overlay_length = 0;
    check_overlay(SlotDetect, profile, 2047);

    // Random Weil profiles with short codes, cuts and secondary codes
    for (int test = 0; test < count; test++) begin
      length = $urandom_range(3) == 0 ? $urandom_range(8, 1) : $urandom_range(400, 1);
      profile = weil_profile(length, 1);
      slot = $urandom_range(ML_PROFILES - 1);
      set_profile_bus(slot, profile);
      ctx = weil_context(slot, profile);
      if ($urandom_range(4) == 0)
        check_operation(ctx, profile, 1, 0, $sformatf("Weil test %0d INIT", test), cycles);
      chips = $urandom_range(3) == 0 ? $urandom_range(3000) : $urandom_range(60);
      count_events(ctx, profile, chips);
      check_operation(ctx, profile, 0, chips, $sformatf("Weil test %0d SLEW %0d (N %0d)", test,
                                                         chips, length), cycles);
      set_profile_bus(slot, standard[slot]);
    end
  endtask

  // SLEW LENGTHS
  function automatic int unsigned random_chips(profile_t profile, context_t ctx);
    generator_t  gen = unpack_generator(ctx);
    int unsigned ms_left = profile.ms_chips - gen.ms_chip;
    case ($urandom_range(
        99
    )) inside
      [0 : 29]:  return $urandom_range(40);
      [30 : 54]: return $urandom_range(4000);
      [55 : 74]: return $urandom_range(40000);
      [75 : 79]: return $urandom_range(1600000);
      // Around the next millisecond end, the L5 XB restart included
      [80 : 89]: begin
        int target = int'(ms_left) + $urandom_range(16) - 8;
        return target < 0 ? 0 : target;
      end
      // Around the next short cycle of each LFSR
      default: begin
        int k = $urandom_range(ML_LFSRS - 1);
        int unsigned clocks = profile.short_count[k] - gen.count[k];
        int unsigned scale = profile.lfsr_slots[k] == 2'b11 ? 1 : 2;
        if (profile.short_count[k] == 0 || profile.lfsr_slots[k] == 0) return $urandom_range(100);
        return clocks * scale + $urandom_range(20);
      end
    endcase
  endfunction

  // SEQUENCE
  initial begin
    int          cycles;
    int          tests;
    int          cl_tests;
    int          slot;
    context_t    ctx;
    profile_t    profile;
    int unsigned chips;
    int unsigned report_chips[          7];
    string       names       [ML_PROFILES];
    bit          legal;

    if (!$value$plusargs("tests=%d", tests)) tests = 300;
    if (!$value$plusargs("cl_tests=%d", cl_tests)) cl_tests = 6;
    report_chips = '{0, 1, 7, 8, 9, 10230, 767250};
    names = '{"C/A", "L2C", "L2 detect", "L5"};

    rst_n = 1'b0;
    slew_load_valid = 1'b0;
    slew_load_index = '0;
    slew_load_data = '0;
    slew_start = 1'b0;
    slew_init = 1'b0;
    slew_channel = '0;
    slew_count = '0;
    slew_args = '0;
    slew_store_request = 1'b0;
    slew_store_index = 4'd3;

    build_standard();
    foreach (standard[p]) set_profile_bus(p, standard[p]);

    foreach (standard[p]) begin
      foreach (standard[p].taps[k])
      if (standard[p].taps[k] != 0) check_maximal(standard[p].taps[k]);
    end

    idle_cycles(3);
    rst_n = 1'b1;
    idle_cycles(2);

    // Directed: INIT, then the reported slew lengths in a row
    foreach (standard[p]) begin
      ctx = random_context(p, standard[p], 1);
      check_operation(ctx, standard[p], 1, 0, $sformatf("%s INIT", names[p]), cycles);
      $display("%s INIT: %0d cycles", names[p], cycles);
      foreach (report_chips[i]) begin
        check_operation(ctx, standard[p], 0, report_chips[i], $sformatf(
                        "%s SLEW %0d", names[p], report_chips[i]), cycles);
        $display("%s SLEW %0d: %0d cycles", names[p], report_chips[i], cycles);
      end
    end

    // Directed: the longest slew, over two CL short cycles
    ctx = random_context(SlotL2c, standard[SlotL2c], 1);
    check_operation(ctx, standard[SlotL2c], 0, ClMaxChips, "L2C longest SLEW", cycles);
    $display("L2C SLEW %0d: %0d cycles", ClMaxChips, cycles);

    // Directed: an L5 restart a few chips ahead of a due XA reload
    for (int ms_left = 1; ms_left <= 9; ms_left++) begin
      for (int after = 1; after < 8; after++) begin
        generator_t gen;
        ctx = random_context(SlotL5, standard[SlotL5], 1);
        gen = unpack_generator(ctx);
        gen.ms_chip = standard[SlotL5].ms_chips - ms_left;
        gen.count[0] = standard[SlotL5].short_count[0] - ms_left - after;
        pack_generator(ctx, gen);
        check_operation(ctx, standard[SlotL5], 0, 24, $sformatf(
                        "L5 restart %0d chips before an XA reload", after), cycles);
      end
    end

    // Directed: L5 slews ending just after a millisecond, so the chips that
    // follow the restart and the secondary code step are still in the window
    for (int ms_left = 1; ms_left <= 9; ms_left++) begin
      for (int extra = 0; extra < 5; extra++) begin
        generator_t gen;
        ctx = random_context(SlotL5, standard[SlotL5], 1);
        gen = unpack_generator(ctx);
        gen.ms_chip = standard[SlotL5].ms_chips - ms_left;
        pack_generator(ctx, gen);
        check_operation(ctx, standard[SlotL5], 0, ms_left + extra, $sformatf(
                        "L5 SLEW %0d over a millisecond end", ms_left + extra), cycles);
      end
    end

    // CL phases 0 and 74, then random ones
    check_cl(0);
    check_cl(ClPhaseLast);
    for (int i = 0; i < cl_tests; i++) check_cl($urandom_range(ClPhaseLast));

    // Weil mode
    weil_tests(tests);

    // Random operations
    for (int test = 0; test < tests; test++) begin
      legal = $urandom_range(99) < 85;
      slot = $urandom_range(ML_PROFILES - 1);
      profile = legal ? standard[slot] : random_profile();
      set_profile_bus(slot, profile);
      ctx = random_context(slot, profile, legal);
      if ($urandom_range(99) < 15) begin
        check_operation(ctx, profile, 1, 0, $sformatf("test %0d INIT", test), cycles);
      end
      chips = legal ? random_chips(profile, ctx) : $urandom_range(3000);
      check_operation(ctx, profile, 0, chips, $sformatf("test %0d SLEW %0d", test, chips), cycles);
      set_profile_bus(slot, standard[slot]);
    end

    $display("%0d SLEW, %0d INIT and %0d CL compared, %0d chips, %0d at one chip a cycle, %0d checks",
             slews, inits, cl_runs, chips_total, slow_runs, checks);
    $display("Weil mode: %0d runs, %0d over a code end, %0d over an overlay cut, %0d overlay states",
             weil_runs, code_ends, overlay_cuts, overlay_runs);
    if (code_ends == 0 || overlay_cuts == 0 || overlay_runs == 0) fail("a Weil case was not reached");
    if (errors == 0 && checks > 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
