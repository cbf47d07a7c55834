class ml_cgen_model;
  static function int counter_bits(int k);
    case (k)
      0: return CTX_COUNT0_BITS;
      1: return CTX_COUNT1_BITS;
      default: return CTX_COUNT2_BITS;
    endcase
  endfunction

  static function bit [ML_LFSR_BITS-1:0] galois_step(bit [ML_LFSR_BITS-1:0] state,
                                                     bit [ML_LFSR_BITS-1:0] taps);
    return state[0] ? ((state >> 1) ^ taps) : (state >> 1);
  endfunction

  static function bit [1:0] reference_code(int value);
    case (value)
      1: return REF_PLUS;
      -1: return REF_MINUS;
      default: return REF_ZERO;
    endcase
  endfunction

  static function int reference_value(bit [1:0] code);
    case (code)
      REF_PLUS:  return 1;
      REF_MINUS: return -1;
      default:   return 0;
    endcase
  endfunction

  // One composite chip into window entry 4
  static function void gen_chip(ml_ctx c, ml_profile p);
    bit [ML_WINDOW_ENTRY_BITS-1:0] entry = '0;
    int pbit = int'(c.parity);
    bit [19:0] mask;
    bit cl_take = c.cl_armed && p.lfsr_slots[1][pbit] && c.count[1] == '0;

    if (p.weil_mode()) begin
      gen_weil_chip(c, p, 1'b0);
      return;
    end

    for (int a = 0; a < ML_ARMS; a++) begin
      int value = 0;
      if (p.arm_slots[a][pbit]) begin
        bit chip = 1'b0;
        for (int k = 0; k < ML_LFSRS; k++) if (p.arm_select[a][k]) chip ^= c.lfsr[k][0];
        value = chip ? -1 : 1;
        if (p.sec_length[a] != 0 && p.sec_code[a][c.sec_index[a]]) value = -value;
      end
      entry[WIN_ARM0_LSB+2*a+:2] = reference_code(value);
    end
    entry[WIN_MS_START_BIT] = (c.gen_ms == 0);
    c.window = {entry, c.window[ML_WINDOW_BITS-1:ML_WINDOW_ENTRY_BITS]};

    for (int k = 0; k < ML_LFSRS; k++) begin
      if (p.lfsr_slots[k][pbit]) begin
        mask = 20'((1 << counter_bits(k)) - 1);
        if (p.short_count[k] != 0 && ((c.count[k] + 20'd1) & mask) == p.short_count[k]) begin
          c.lfsr[k]  = c.init_state(k);
          c.count[k] = '0;
        end else begin
          c.lfsr[k]  = galois_step(c.lfsr[k], p.taps[k]);
          c.count[k] = (c.count[k] + 20'd1) & mask;
        end
      end
    end

    c.gen_ms = c.gen_ms + 1'b1;
    if (c.gen_ms == p.ms_chips) begin
      c.gen_ms = '0;
      for (int k = 0; k < ML_LFSRS; k++) begin
        if (p.restart[k]) begin
          c.lfsr[k]  = c.init_state(k);
          c.count[k] = '0;
        end
      end
      for (int a = 0; a < ML_ARMS; a++) begin
        if (p.sec_length[a] != 0) begin
          if (int'(c.sec_index[a]) + 1 >= int'(p.sec_length[a])) c.sec_index[a] = '0;
          else c.sec_index[a] = c.sec_index[a] + 1'b1;
        end
      end
    end

    if (cl_take) begin
      c.lfsr[0] = c.cl_state;
      c.count[0] = c.cl_count;
      c.cl_armed = 1'b0;
      c.cl_mark = 1'b1;
    end

    c.parity = ~c.parity;
  endfunction

  // WEIL MODE
  static function bit [OVERLAY_BITS-1:0] overlay_step(bit [OVERLAY_BITS-1:0] state,
                                                      bit [OVERLAY_BITS-1:0] taps);
    return state[0] ? ((state >> 1) ^ taps) : (state >> 1);
  endfunction

  // One overlay clock, both generators, with the cut at the overlay length
  static function void overlay_clock(ml_ctx c, ml_profile p);
    int next = (c.overlay_count() + 1) % (1 << OVERLAY_COUNT_BITS);
    if (p.overlay_length != 0 && next == int'(p.overlay_length))
      c.set_overlay_state(c.overlay_init(0), c.overlay_init(1), 0);
    else
      c.set_overlay_state(overlay_step(c.overlay_state(0), c.overlay_taps(0)),
                          overlay_step(c.overlay_state(1), c.overlay_taps(1)), next);
  endfunction

  static function bit overlay_bit(ml_ctx c, ml_profile p);
    return (p.overlay_select[0] & c.overlay_state(0)[0]) ^
        (p.overlay_select[1] & c.overlay_state(1)[0]);
  endfunction

  // Overlay states and count after k clocks from the initial states
  static function void overlay_phase_state(ml_ctx c, ml_profile p, int k,
                                           output bit [OVERLAY_BITS-1:0] state0,
                                           output bit [OVERLAY_BITS-1:0] state1,
                                           output int overlay_count);
    ml_ctx g = c.copy();
    g.set_overlay_state(g.overlay_init(0), g.overlay_init(1), 0);
    for (int i = 0; i < k; i++) overlay_clock(g, p);
    state0 = g.overlay_state(0);
    state1 = g.overlay_state(1);
    overlay_count = g.overlay_count();
  endfunction

  // One Weil-mode chip into window entry 4. The window keeps signs, and the
  // engine multiplies them by the table chips. An INIT fill never clocks the
  // overlay, because the first code period uses overlay bit 0.
  static function void gen_weil_chip(ml_ctx c, ml_profile p, bit fill);
    bit [ML_WINDOW_ENTRY_BITS-1:0] entry = '0;
    int pbit = int'(c.parity);
    int length = p.code_length();
    int t = (c.code_index() + ML_WINDOW_CHIPS) % length;

    // Word 5 keeps only the Weil fields.
    c.set_overlay_state(c.overlay_state(0), c.overlay_state(1), c.overlay_count());
    c.count[1] = '0;
    c.count[2] = '0;

    if (t == 0 && !fill) begin
      if (c.cl_armed) begin
        c.set_overlay_state(OVERLAY_BITS'(c.cl_state), c.cl_state1, int'(c.cl_count));
        c.cl_armed = 1'b0;
        c.cl_mark  = 1'b1;
      end else begin
        overlay_clock(c, p);
      end
    end

    for (int a = 0; a < ML_ARMS; a++) begin
      int value = 0;
      if (p.arm_slots[a][pbit] && p.weil_arm(a)) begin
        value = 1;
        if (p.sec_length[a] != 0 && p.sec_code[a][c.sec_index[a]]) value = -value;
        if (a == ML_ARM_PILOT && p.overlay_select != 0 && overlay_bit(c, p)) value = -value;
      end
      entry[WIN_ARM0_LSB+2*a+:2] = reference_code(value);
    end
    entry[WIN_MS_START_BIT] = (c.gen_ms == 0);
    c.window = {entry, c.window[ML_WINDOW_BITS-1:ML_WINDOW_ENTRY_BITS]};
    c.set_code_index((c.code_index() + 1) % length, next_slot(c.tmboc_slot()));

    c.gen_ms = c.gen_ms + 1'b1;
    if (c.gen_ms == p.ms_chips) begin
      c.gen_ms = '0;
      for (int a = 0; a < ML_ARMS; a++) begin
        if (p.sec_length[a] != 0) begin
          if (int'(c.sec_index[a]) + 1 >= int'(p.sec_length[a])) c.sec_index[a] = '0;
          else c.sec_index[a] = c.sec_index[a] + 1'b1;
        end
      end
    end
    c.parity = ~c.parity;
  endfunction

  // A slot at or above 33 runs on to its 6-bit wrap.
  static function int next_slot(int slot);
    return slot == TMBOC_SLOTS - 1 ? 0 : (slot + 1) % (1 << TMBOC_SLOT_BITS);
  endfunction

  // Generator of a Weil channel after INIT: T and the slot of entry 0 at 0,
  // the overlay at its initial states, chips 0 to 4 in the window.
  static function void weil_reset(ml_ctx c, ml_profile p);
    int length = p.code_length();
    c.set_overlay_state(c.overlay_init(0), c.overlay_init(1), 0);
    c.set_code_index((length - ML_WINDOW_CHIPS % length) % length,
                     TMBOC_SLOTS - ML_WINDOW_CHIPS);
    c.gen_ms = '0;
    c.parity = 1'b0;
    c.sec_index[0] = '0;
    c.sec_index[1] = '0;
    c.window = '0;
    c.cl_armed = 1'b0;
    for (int i = 0; i < ML_WINDOW_CHIPS; i++) gen_weil_chip(c, p, 1'b1);
  endfunction

  // Sign and TMBOC flag of window entry e
  static function bit tmboc_flag(ml_ctx c, ml_profile p, int e);
    if (!p.weil_mode()) return 1'b0;
    return p.tmboc_mask[(c.tmboc_slot()+e)%TMBOC_SLOTS];
  endfunction

  // Reference of window entry e in Weil mode, the sign times chip T + e
  static function int weil_reference(ml_ctx c, ml_profile p, ml_code_table code_table, int e,
                                     int arm);
    int sign = window_reference(c, e, arm);
    int t;
    if (sign == 0) return 0;
    t = (c.code_index() + e) % p.code_length();
    if (code_table == null) return sign;
    return code_table.weil_chip(p, c.weil_index(arm), c.weil_insert(arm), t) ? -sign : sign;
  endfunction

  // CL state for phase j: LFSR 0 and its counter after 20,460 j composite
  // chips from the reset generator.
  static function void cl_phase_state(ml_ctx c, ml_profile p, int phase,
                                      output bit [ML_LFSR_BITS-1:0] state, output bit [19:0] count);
    ml_ctx g = c.copy();
    cl_run(g, p, phase * CL_PHASE_CHIPS);
    state = g.lfsr[0];
    count = g.count[0];
  endfunction

  // Generator reset and the given number of chips, as the slew engine runs it
  static function void cl_run(ml_ctx c, ml_profile p, int unsigned chips);
    for (int k = 0; k < ML_LFSRS; k++) begin
      c.lfsr[k]  = c.init_state(k);
      c.count[k] = '0;
    end
    c.gen_ms = '0;
    c.parity = 1'b0;
    c.sec_index[0] = '0;
    c.sec_index[1] = '0;
    c.window = '0;
    c.cl_armed = 1'b0;
    for (int unsigned i = 0; i < chips; i++) gen_chip(c, p);
  endfunction

  static function bit [ML_WINDOW_ENTRY_BITS-1:0] window_entry(ml_ctx c, int e);
    return c.window[ML_WINDOW_ENTRY_BITS*e+:ML_WINDOW_ENTRY_BITS];
  endfunction

  static function int window_reference(ml_ctx c, int e, int arm);
    bit [ML_WINDOW_ENTRY_BITS-1:0] entry = window_entry(c, e);
    return reference_value(entry[WIN_ARM0_LSB+2*arm+:2]);
  endfunction

  // Prompt advance, returns 1 when the dump period completes
  static function bit prompt_advance(ml_ctx c, ml_profile p);
    bit [ML_WINDOW_ENTRY_BITS-1:0] prompt;
    c.chip_count = c.chip_count + 1;
    gen_chip(c, p);
    prompt = window_entry(c, 2);
    if (prompt[WIN_MS_START_BIT]) begin
      c.dump_ms = c.dump_ms + 1'b1;
      if (int'(c.dump_ms) == c.dump_period()) begin
        c.dump_ms = '0;
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // INIT, arguments are carrier phase, code fraction and chip count
  static function void init(ml_ctx c, ml_profile p, int band, int channel, bit [31:0] args[3]);
    if (p.weil_mode()) begin
      weil_reset(c, p);
    end else begin
      for (int k = 0; k < ML_LFSRS; k++) begin
        c.lfsr[k]  = c.init_state(k);
        c.count[k] = '0;
      end
      c.gen_ms = '0;
      c.parity = 1'b0;
      c.sec_index[0] = '0;
      c.sec_index[1] = '0;
      c.window = '0;
      for (int i = 0; i < ML_WINDOW_CHIPS; i++) gen_chip(c, p);
    end

    c.dump_ms = '0;
    c.carrier_phase = args[0];
    c.code_fraction = args[1];
    c.chip_count = args[2];
    c.carrier_cycles = '0;
    c.carrier_rate = c.lane[CTX_LANE_PEND_CARRIER];
    c.code_rate = c.lane[CTX_LANE_PEND_CODE];
    c.dither = ML_DITHER_SEED ^ {25'd0, 2'(band), 5'(channel)};
    for (int j = 0; j < ML_CORRELATORS; j++) begin
      c.acc_i[j] = '0;
      c.acc_q[j] = '0;
    end
    c.gap_count = '0;
    c.blank_count = '0;
    c.epoch = '0;
    c.started = 1'b0;
    c.late = 1'b0;
    c.replaced = 1'b0;
    c.overrun = 1'b0;
    c.last_block = '0;
    c.cl_mark = 1'b0;
  endfunction

  static function void slew(ml_ctx c, ml_profile p, int unsigned chips);
    for (int unsigned i = 0; i < chips; i++) void'(prompt_advance(c, p));
  endfunction
endclass
