// Chip-by-chip model of the code generator, written from the specification.
package ml_slew_model_pkg;

  `include "ml_sizes.vh"
  `include "ml_ctx.vh"
  `include "ml_profile.vh"

  localparam int CountBits[ML_LFSRS] = '{CTX_COUNT0_BITS, CTX_COUNT1_BITS, CTX_COUNT2_BITS};
  localparam int CountLsb[ML_LFSRS] = '{CTX_COUNT0_LSB, CTX_COUNT1_LSB, CTX_COUNT2_LSB};
  localparam int LfsrLsb[ML_LFSRS] = '{CTX_LFSR0_LSB, CTX_LFSR1_LSB, CTX_LFSR2_LSB};
  localparam int ShortLsb[ML_LFSRS] = '{PBUS_SHORT0_LSB, PBUS_SHORT1_LSB, PBUS_SHORT2_LSB};
  localparam int TapsLsb[ML_LFSRS] = '{PBUS_TAPS0_LSB, PBUS_TAPS1_LSB, PBUS_TAPS2_LSB};

  typedef logic [ML_CTX_WORD_BITS-1:0] word_t;
  typedef word_t context_t[ML_CTX_WORDS];

  typedef struct {
    logic [ML_LFSR_BITS-1:0] taps[ML_LFSRS];
    int unsigned             short_count[ML_LFSRS];
    logic [1:0]              lfsr_slots[ML_LFSRS];
    logic                    restart[ML_LFSRS];
    logic [2:0]              select[ML_ARMS];
    logic [1:0]              arm_slots[ML_ARMS];
    int unsigned             ms_chips;
    int unsigned             period_ms;
    logic [ML_SEC_BITS-1:0]  sec_code[ML_ARMS];
    int unsigned             sec_length[ML_ARMS];
    logic [1:0]              weil_arms;
    logic [1:0]              overlay_select;
    int unsigned             weil_length;
    int unsigned             overlay_length;
  } profile_t;

  // Weil-mode code state, from word 5
  typedef struct {
    int unsigned      index;
    int unsigned      slot;
    logic [10:0]      overlay[2];
    int unsigned      overlay_count;
  } weil_t;

  typedef struct {
    logic [ML_LFSR_BITS-1:0] lfsr[ML_LFSRS];
    int unsigned             count[ML_LFSRS];
    int unsigned             ms_chip;
    logic                    parity;
    int unsigned             sec_index[ML_ARMS];
    logic [4:0]              window[ML_WINDOW_CHIPS];
    int unsigned             dump_ms;
    logic [31:0]             chip_count;
  } generator_t;

  // PROFILE BUS
  function automatic logic [PBUS_BITS-1:0] pack_profile(profile_t profile);
    logic [PBUS_BITS-1:0] bus = '0;
    for (int k = 0; k < ML_LFSRS; k++) begin
      bus[TapsLsb[k]+:ML_LFSR_BITS] = profile.taps[k];
      for (int b = 0; b < CountBits[k]; b++) bus[ShortLsb[k]+b] = profile.short_count[k][b];
      bus[PBUS_CLOCK_LSB+2*k+:2] = profile.lfsr_slots[k];
      bus[PBUS_CLOCK_LSB+6+k] = profile.restart[k];
    end
    bus[PBUS_ARM_LSB+:3] = profile.select[0];
    bus[PBUS_ARM_LSB+3+:2] = profile.arm_slots[0];
    bus[PBUS_ARM_LSB+5+:3] = profile.select[1];
    bus[PBUS_ARM_LSB+8+:2] = profile.arm_slots[1];
    bus[PBUS_MS_CHIPS_LSB+:ML_MS_CHIP_BITS] = ML_MS_CHIP_BITS'(profile.ms_chips);
    bus[PBUS_PERIOD_MS_LSB+:5] = 5'(profile.period_ms);
    bus[PBUS_SEC0_LSB+:ML_SEC_BITS] = profile.sec_code[0];
    bus[PBUS_SEC0_LENGTH_LSB+:5] = 5'(profile.sec_length[0]);
    bus[PBUS_SEC1_LSB+:ML_SEC_BITS] = profile.sec_code[1];
    bus[PBUS_SEC1_LENGTH_LSB+:5] = 5'(profile.sec_length[1]);
    bus[PBUS_WEIL_ARMS_LSB+:2] = profile.weil_arms;
    bus[PBUS_OVERLAY_LSB+:2] = profile.overlay_select;
    bus[PBUS_WEIL_LENGTH_LSB+:WEIL_LENGTH_BITS] = WEIL_LENGTH_BITS'(profile.weil_length);
    bus[PBUS_OVERLAY_LENGTH_LSB+:OVERLAY_COUNT_BITS] = OVERLAY_COUNT_BITS'(profile.overlay_length);
    return bus;
  endfunction

  // ONE COMPOSITE CHIP
  function automatic logic [ML_LFSR_BITS-1:0] galois(logic [ML_LFSR_BITS-1:0] state,
                                                     logic [ML_LFSR_BITS-1:0] taps);
    return state[0] ? (state >> 1) ^ taps : state >> 1;
  endfunction

  function automatic int unsigned wrap(int unsigned value, int bits);
    return value & ((1 << bits) - 1);
  endfunction

  function automatic void generate_chip(ref generator_t gen, const ref profile_t profile,
                                        const ref logic [ML_LFSR_BITS-1:0] init[ML_LFSRS]);
    logic [1:0] reference   [ML_ARMS];
    logic       chip;
    bit         restart_now;

    // Arm references
    for (int a = 0; a < ML_ARMS; a++) begin
      if (profile.arm_slots[a][gen.parity]) begin
        chip = 0;
        for (int k = 0; k < ML_LFSRS; k++) if (profile.select[a][k]) chip ^= gen.lfsr[k][0];
        if (profile.sec_length[a] != 0 && gen.sec_index[a] < ML_SEC_BITS &&
            profile.sec_code[a][gen.sec_index[a]])
          chip ^= 1;
        reference[a] = chip ? REF_MINUS : REF_PLUS;
      end else begin
        reference[a] = REF_ZERO;
      end
    end

    // Window shift
    for (int e = 0; e < ML_WINDOW_CHIPS - 1; e++) gen.window[e] = gen.window[e+1];
    gen.window[ML_WINDOW_CHIPS-1] = {gen.ms_chip == 0, reference[1], reference[0]};

    // LFSR clocks
    for (int k = 0; k < ML_LFSRS; k++) begin
      if (profile.lfsr_slots[k][gen.parity]) begin
        if (profile.short_count[k] != 0 && wrap(
                gen.count[k] + 1, CountBits[k]
            ) == profile.short_count[k]) begin
          gen.lfsr[k]  = init[k];
          gen.count[k] = 0;
        end else begin
          gen.lfsr[k]  = galois(gen.lfsr[k], profile.taps[k]);
          gen.count[k] = wrap(gen.count[k] + 1, CountBits[k]);
        end
      end
    end

    // Millisecond
    gen.ms_chip = wrap(gen.ms_chip + 1, ML_MS_CHIP_BITS);
    restart_now = (gen.ms_chip == profile.ms_chips);
    if (restart_now) begin
      gen.ms_chip = 0;
      for (int k = 0; k < ML_LFSRS; k++) begin
        if (profile.restart[k]) begin
          gen.lfsr[k]  = init[k];
          gen.count[k] = 0;
        end
      end
      for (int a = 0; a < ML_ARMS; a++) begin
        if (profile.sec_length[a] != 0) begin
          gen.sec_index[a] = wrap(gen.sec_index[a] + 1, ML_SEC_INDEX_BITS);
          if (gen.sec_index[a] == profile.sec_length[a]) gen.sec_index[a] = 0;
        end
      end
    end

    gen.parity = !gen.parity;
  endfunction

  // PROMPT ADVANCE
  function automatic void prompt_advance(ref generator_t gen, const ref profile_t profile,
                                         const ref logic [ML_LFSR_BITS-1:0] init[ML_LFSRS],
                                         input int unsigned dump_period);
    gen.chip_count++;
    generate_chip(gen, profile, init);
    if (gen.window[2][WIN_MS_START_BIT]) begin
      gen.dump_ms = wrap(gen.dump_ms + 1, ML_DUMP_MS_BITS);
      if (gen.dump_ms == dump_period) gen.dump_ms = 0;
    end
  endfunction

  // CONTEXT FIELDS
  function automatic generator_t unpack_generator(context_t ctx);
    generator_t gen;
    for (int k = 0; k < ML_LFSRS; k++) begin
      gen.lfsr[k]  = ctx[CTX_W_CODE][LfsrLsb[k]+:ML_LFSR_BITS];
      gen.count[k] = 0;
      for (int b = 0; b < CountBits[k]; b++) gen.count[k][b] = ctx[CTX_W_CODE][CountLsb[k]+b];
    end
    gen.ms_chip = 32'(ctx[CTX_W_ACC0][CTX_GEN_MS_CHIP_LSB+:ML_MS_CHIP_BITS]);
    gen.parity = ctx[CTX_W_ACC0][CTX_GEN_PARITY_BIT];
    gen.sec_index[0] = 32'(ctx[CTX_W_ACC0][CTX_SEC_INDEX0_LSB+:ML_SEC_INDEX_BITS]);
    gen.sec_index[1] = 32'(ctx[CTX_W_ACC3][CTX_SEC_INDEX1_LSB+:ML_SEC_INDEX_BITS]);
    for (int e = 0; e < ML_WINDOW_CHIPS; e++)
    gen.window[e] = ctx[CTX_W_RATE][CTX_WINDOW_LSB+5*e+:5];
    gen.dump_ms = 32'(ctx[CTX_W_RATE][CTX_DUMP_MS_COUNT_LSB+:ML_DUMP_MS_BITS]);
    gen.chip_count = ctx[CTX_W_PHASE][CTX_CHIP_COUNT_LSB+:32];
    return gen;
  endfunction

  function automatic void pack_generator(ref context_t ctx, input generator_t gen);
    for (int k = 0; k < ML_LFSRS; k++) begin
      ctx[CTX_W_CODE][LfsrLsb[k]+:ML_LFSR_BITS] = gen.lfsr[k];
      for (int b = 0; b < CountBits[k]; b++) ctx[CTX_W_CODE][CountLsb[k]+b] = gen.count[k][b];
    end
    ctx[CTX_W_ACC0][CTX_GEN_MS_CHIP_LSB+:ML_MS_CHIP_BITS] = ML_MS_CHIP_BITS'(gen.ms_chip);
    ctx[CTX_W_ACC0][CTX_GEN_PARITY_BIT] = gen.parity;
    ctx[CTX_W_ACC0][CTX_SEC_INDEX0_LSB+:ML_SEC_INDEX_BITS] = ML_SEC_INDEX_BITS'(gen.sec_index[0]);
    ctx[CTX_W_ACC3][CTX_SEC_INDEX1_LSB+:ML_SEC_INDEX_BITS] = ML_SEC_INDEX_BITS'(gen.sec_index[1]);
    for (int e = 0; e < ML_WINDOW_CHIPS; e++)
    ctx[CTX_W_RATE][CTX_WINDOW_LSB+5*e+:5] = gen.window[e];
    ctx[CTX_W_RATE][CTX_DUMP_MS_COUNT_LSB+:ML_DUMP_MS_BITS] = ML_DUMP_MS_BITS'(gen.dump_ms);
    ctx[CTX_W_PHASE][CTX_CHIP_COUNT_LSB+:32] = gen.chip_count;
  endfunction

  function automatic logic [31:0] lane(context_t ctx, int number);
    return ctx[number/ML_CTX_LANES][ML_CTX_LANE_BITS*(number%ML_CTX_LANES)+:ML_CTX_LANE_BITS];
  endfunction

  function automatic void initial_states(context_t ctx,
                                         output logic [ML_LFSR_BITS-1:0] init[ML_LFSRS]);
    init[0] = ML_LFSR_BITS'(lane(ctx, CTX_LANE_INIT0));
    init[1] = ML_LFSR_BITS'(lane(ctx, CTX_LANE_INIT1));
    init[2] = ML_LFSR_BITS'(lane(ctx, CTX_LANE_INIT2));
  endfunction

  function automatic int unsigned dump_period_of(context_t ctx);
    return 32'(ctx[CTX_W_CONFIG][CFG_DUMP_MS_LSB+:ML_DUMP_MS_BITS]);
  endfunction

  // SLEW N
  function automatic void model_slew(ref context_t ctx, input profile_t profile,
                                     input int unsigned chips);
    generator_t                     gen = unpack_generator(ctx);
    logic        [ML_LFSR_BITS-1:0] init                         [ML_LFSRS];
    int unsigned                    period = dump_period_of(ctx);
    initial_states(ctx, init);
    for (int unsigned n = 0; n < chips; n++) prompt_advance(gen, profile, init, period);
    pack_generator(ctx, gen);
  endfunction

  // CL PHASE
  // Word 5 after 20,460 j composite chips from the reset generator.
  function automatic word_t model_cl(context_t ctx, input profile_t profile, input int phase);
    generator_t                    gen;
    logic       [ML_LFSR_BITS-1:0] init[ML_LFSRS];
    context_t                      result = ctx;
    initial_states(ctx, init);
    for (int k = 0; k < ML_LFSRS; k++) begin
      gen.lfsr[k]  = init[k];
      gen.count[k] = 0;
    end
    gen.ms_chip = 0;
    gen.parity = 0;
    gen.sec_index = '{0, 0};
    foreach (gen.window[e]) gen.window[e] = '0;
    gen.dump_ms = 0;
    gen.chip_count = 0;
    for (int c = 0; c < phase * 20460; c++) generate_chip(gen, profile, init);
    pack_generator(result, gen);
    return result[CTX_W_CODE];
  endfunction

  // INIT
  function automatic void model_init(ref context_t ctx, input profile_t profile, input int band,
                                     input int channel, input logic [95:0] args);
    generator_t                    gen;
    logic       [ML_LFSR_BITS-1:0] init[ML_LFSRS];
    initial_states(ctx, init);
    for (int w = CTX_FIRST_DYNAMIC; w < ML_CTX_WORDS; w++) ctx[w] = '0;
    for (int k = 0; k < ML_LFSRS; k++) begin
      gen.lfsr[k]  = init[k];
      gen.count[k] = 0;
    end
    gen.ms_chip = 0;
    gen.parity = 0;
    gen.sec_index = '{0, 0};
    foreach (gen.window[e]) gen.window[e] = '0;
    for (int c = 0; c < 5; c++) generate_chip(gen, profile, init);
    gen.dump_ms = 0;
    gen.chip_count = args[64+:32];
    pack_generator(ctx, gen);
    ctx[CTX_W_PHASE][CTX_CARRIER_PHASE_LSB+:32] = args[0+:32];
    ctx[CTX_W_PHASE][CTX_CODE_FRACTION_LSB+:32] = args[32+:32];
    ctx[CTX_W_RATE][CTX_CARRIER_RATE_LSB+:32] = lane(ctx, CTX_LANE_PEND_CARRIER);
    ctx[CTX_W_RATE][CTX_CODE_RATE_LSB+:32] = lane(ctx, CTX_LANE_PEND_CODE);
    ctx[CTX_W_RATE][CTX_DITHER_STATE_LSB+:32] = ML_DITHER_SEED ^ ((band << 5) | channel);
  endfunction

  // WEIL MODE
  // The chip rule of the specification, one composite chip at a time, with T
  // and the slot kept as plain counters and the overlay clocked at chip 0.
  function automatic bit is_weil(profile_t profile);
    return profile.weil_arms != 2'b00;
  endfunction

  function automatic logic [10:0] galois11(logic [10:0] state, logic [10:0] taps);
    return state[0] ? (state >> 1) ^ taps : state >> 1;
  endfunction

  function automatic weil_t unpack_weil(context_t ctx);
    weil_t weil;
    weil.index = 32'(ctx[CTX_W_CODE][CTX_WEIL_INDEX_LSB+:WEIL_LENGTH_BITS]);
    weil.slot = 32'(ctx[CTX_W_CODE][CTX_WEIL_SLOT_LSB+:TMBOC_SLOT_BITS]);
    weil.overlay[0] = ctx[CTX_W_CODE][CTX_OVERLAY0_LSB+:11];
    weil.overlay[1] = ctx[CTX_W_CODE][CTX_OVERLAY1_LSB+:11];
    weil.overlay_count = 32'(ctx[CTX_W_CODE][CTX_OVERLAY_COUNT_LSB+:OVERLAY_COUNT_BITS]);
    return weil;
  endfunction

  // Every bit of word 5 outside the Weil fields is 0.
  function automatic void pack_weil(ref context_t ctx, input weil_t weil);
    ctx[CTX_W_CODE] = '0;
    ctx[CTX_W_CODE][CTX_WEIL_INDEX_LSB+:WEIL_LENGTH_BITS] = WEIL_LENGTH_BITS'(weil.index);
    ctx[CTX_W_CODE][CTX_WEIL_SLOT_LSB+:TMBOC_SLOT_BITS] = TMBOC_SLOT_BITS'(weil.slot);
    ctx[CTX_W_CODE][CTX_OVERLAY0_LSB+:11] = weil.overlay[0];
    ctx[CTX_W_CODE][CTX_OVERLAY1_LSB+:11] = weil.overlay[1];
    ctx[CTX_W_CODE][CTX_OVERLAY_COUNT_LSB+:OVERLAY_COUNT_BITS] =
        OVERLAY_COUNT_BITS'(weil.overlay_count);
  endfunction

  function automatic void overlay_clock(ref weil_t weil, input profile_t profile,
                                        input context_t ctx);
    logic [10:0] taps[2];
    logic [10:0] start[2];
    logic [31:0] init0 = lane(ctx, CTX_LANE_INIT0);
    logic [31:0] init1 = lane(ctx, CTX_LANE_INIT1);
    taps[0] = init0[OVL_TAPS_LSB+:11];
    taps[1] = init1[OVL_TAPS_LSB+:11];
    start[0] = init0[OVL_INIT_LSB+:11];
    start[1] = init1[OVL_INIT_LSB+:11];
    if (profile.overlay_length != 0 && weil.overlay_count + 1 == profile.overlay_length) begin
      weil.overlay = start;
      weil.overlay_count = 0;
    end else begin
      for (int k = 0; k < 2; k++) weil.overlay[k] = galois11(weil.overlay[k], taps[k]);
      weil.overlay_count = (weil.overlay_count + 1) % (1 << OVERLAY_COUNT_BITS);
    end
  endfunction

  function automatic logic [10:0] overlay_start(context_t ctx, int k);
    logic [31:0] init = lane(ctx, k == 0 ? CTX_LANE_INIT0 : CTX_LANE_INIT1);
    return init[OVL_INIT_LSB+:11];
  endfunction

  function automatic logic overlay_bit(weil_t weil, profile_t profile);
    return (profile.overlay_select[0] & weil.overlay[0][0]) ^
        (profile.overlay_select[1] & weil.overlay[1][0]);
  endfunction

  function automatic void weil_chip(ref generator_t gen, ref weil_t weil, input profile_t profile,
                                    input context_t ctx, input bit clock_allowed);
    int unsigned length = profile.weil_length + 7;
    int unsigned t = (weil.index + 5) % length;
    logic [1:0] reference[ML_ARMS];
    logic minus;

    if (t == 0 && clock_allowed) overlay_clock(weil, profile, ctx);
    for (int a = 0; a < ML_ARMS; a++) begin
      if (profile.arm_slots[a][gen.parity] && profile.weil_arms[a]) begin
        minus = 0;
        if (profile.sec_length[a] != 0 && gen.sec_index[a] < ML_SEC_BITS &&
            profile.sec_code[a][gen.sec_index[a]])
          minus ^= 1;
        if (a == 1) minus ^= overlay_bit(weil, profile);
        reference[a] = minus ? REF_MINUS : REF_PLUS;
      end else begin
        reference[a] = REF_ZERO;
      end
    end
    for (int e = 0; e < ML_WINDOW_CHIPS - 1; e++) gen.window[e] = gen.window[e+1];
    gen.window[ML_WINDOW_CHIPS-1] = {gen.ms_chip == 0, reference[1], reference[0]};

    weil.index = (weil.index + 1) % length;
    weil.slot = (weil.slot + 1) % TMBOC_SLOTS;

    gen.ms_chip = wrap(gen.ms_chip + 1, ML_MS_CHIP_BITS);
    if (gen.ms_chip == profile.ms_chips) begin
      gen.ms_chip = 0;
      for (int a = 0; a < ML_ARMS; a++) begin
        if (profile.sec_length[a] != 0) begin
          gen.sec_index[a] = wrap(gen.sec_index[a] + 1, ML_SEC_INDEX_BITS);
          if (gen.sec_index[a] == profile.sec_length[a]) gen.sec_index[a] = 0;
        end
      end
    end
    gen.parity = !gen.parity;
  endfunction

  function automatic void model_weil_slew(ref context_t ctx, input profile_t profile,
                                          input int unsigned chips);
    generator_t  gen = unpack_generator(ctx);
    weil_t       weil = unpack_weil(ctx);
    int unsigned period = dump_period_of(ctx);
    for (int unsigned n = 0; n < chips; n++) begin
      gen.chip_count++;
      weil_chip(gen, weil, profile, ctx, 1);
      if (gen.window[2][WIN_MS_START_BIT]) begin
        gen.dump_ms = wrap(gen.dump_ms + 1, ML_DUMP_MS_BITS);
        if (gen.dump_ms == period) gen.dump_ms = 0;
      end
    end
    pack_generator(ctx, gen);
    pack_weil(ctx, weil);
  endfunction

  // INIT in Weil mode ends with T = 0, slot 0, the overlay at its initial
  // states and chips 0 to 4 in the window. The fill starts five chips before
  // the code start and does not clock the overlay at chip 0.
  function automatic void model_weil_init(ref context_t ctx, input profile_t profile,
                                          input int band, input int channel,
                                          input logic [95:0] args);
    generator_t gen;
    weil_t      weil;
    for (int w = CTX_FIRST_DYNAMIC; w < ML_CTX_WORDS; w++) ctx[w] = '0;
    gen = unpack_generator(ctx);
    weil.index = profile.weil_length + 7 - 5;
    weil.slot = TMBOC_SLOTS - 5;
    weil.overlay[0] = overlay_start(ctx, 0);
    weil.overlay[1] = overlay_start(ctx, 1);
    weil.overlay_count = 0;
    for (int c = 0; c < 5; c++) weil_chip(gen, weil, profile, ctx, 0);
    gen.dump_ms = 0;
    gen.chip_count = args[64+:32];
    pack_generator(ctx, gen);
    pack_weil(ctx, weil);
    ctx[CTX_W_PHASE][CTX_CARRIER_PHASE_LSB+:32] = args[0+:32];
    ctx[CTX_W_PHASE][CTX_CODE_FRACTION_LSB+:32] = args[32+:32];
    ctx[CTX_W_RATE][CTX_CARRIER_RATE_LSB+:32] = lane(ctx, CTX_LANE_PEND_CARRIER);
    ctx[CTX_W_RATE][CTX_CODE_RATE_LSB+:32] = lane(ctx, CTX_LANE_PEND_CODE);
    ctx[CTX_W_RATE][CTX_DITHER_STATE_LSB+:32] = ML_DITHER_SEED ^ ((band << 5) | channel);
  endfunction

  // Overlay state for bit k: k clocks from the initial states, count k
  function automatic weil_t model_overlay(context_t ctx, input profile_t profile, input int bit_k);
    weil_t weil;
    weil.index = 0;
    weil.slot = 0;
    weil.overlay[0] = overlay_start(ctx, 0);
    weil.overlay[1] = overlay_start(ctx, 1);
    weil.overlay_count = 0;
    for (int c = 0; c < bit_k; c++) overlay_clock(weil, profile, ctx);
    return weil;
  endfunction

endpackage
