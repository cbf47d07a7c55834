module ml_model_tb;
  import ml_model_pkg::*;

  int errors = 0;
  int checks = 0;

  function automatic void check(bit condition, string what);
    checks++;
    if (!condition) begin
      errors++;
      $display("ERROR: %s", what);
    end
  endfunction

  // Steps of a Galois register until it returns to its start
  function automatic int lfsr_period(bit [ML_LFSR_BITS-1:0] taps, int limit);
    bit [ML_LFSR_BITS-1:0] state = 1;
    for (int n = 1; n <= limit; n++) begin
      state = ml_cgen_model::galois_step(state, taps);
      if (state == 1) return n;
    end
    return -1;
  endfunction

  function automatic ml_ctx new_channel(int profile_index, bit [ML_LFSR_BITS-1:0] init_states[3]);
    ml_ctx c = new();
    c.set_cfg(profile_index, 1, 0, 64, 1'b0);
    c.lane[CTX_LANE_INIT0] = 32'(init_states[0]);
    c.lane[CTX_LANE_INIT1] = 32'(init_states[1]);
    c.lane[CTX_LANE_INIT2] = 32'(init_states[2]);
    return c;
  endfunction

  // GENERATOR POLYNOMIALS
  task automatic test_polynomials();
    check(lfsr_period(ml_test_profiles::g1_taps(), 2000) == 1023, "G1 not maximal");
    check(lfsr_period(ml_test_profiles::g2_taps(), 2000) == 1023, "G2 not maximal");
    check(lfsr_period(ml_test_profiles::xa_taps(), 9000) == 8191, "XA not maximal");
    check(lfsr_period(ml_test_profiles::xb_taps(), 9000) == 8191, "XB not maximal");
  endtask

  // COMPOSITE CODES
  // Data arm chips of the first periods, with the prompt stepped by slew.
  task automatic test_code_periods();
    bit [ML_LFSR_BITS-1:0] init_states[3];
    bit [31:0] args[3] = '{0, 0, 0};
    int chips[$];
    int pilot[$];
    ml_profile p;
    ml_ctx c;

    // C/A repeats every 1,023 chips with a start mark on chip 0
    p = ml_test_profiles::ca();
    init_states = '{27'h3FF, 27'h2A5, 27'h0};
    c = new_channel(ml_test_profiles::ProfileCa, init_states);
    ml_cgen_model::init(c, p, 0, 0, args);
    for (int n = 0; n < 3 * 1023; n++) begin
      bit [4:0] entry = ml_cgen_model::window_entry(c, 0);
      chips.push_back(ml_cgen_model::window_reference(c, 0, 0));
      check(entry[WIN_MS_START_BIT] == (n % 1023 == 0), $sformatf("C/A mark at chip %0d", n));
      check(ml_cgen_model::window_reference(c, 0, 1) == 0, "C/A pilot arm not zero");
      ml_cgen_model::gen_chip(c, p);
    end
    for (int n = 0; n < 2 * 1023; n++)
      check(chips[n] == chips[n+1023], $sformatf("C/A period broken at %0d", n));

    // L5 I5 and Q5 are primary chips times NH10 and NH20
    p = ml_test_profiles::l5();
    init_states = '{27'h1FFF, 27'h0B3C, 27'h1234};
    c = new_channel(ml_test_profiles::ProfileL5, init_states);
    ml_cgen_model::init(c, p, 2, 0, args);
    chips.delete();
    pilot.delete();
    for (int n = 0; n < 21 * 10230; n++) begin
      chips.push_back(ml_cgen_model::window_reference(c, 0, 0));
      pilot.push_back(ml_cgen_model::window_reference(c, 0, 1));
      ml_cgen_model::gen_chip(c, p);
    end
    for (int ms = 1; ms < 21; ms++) begin
      int data_sign = (p.sec_code[0][ms%10] == p.sec_code[0][0]) ? 1 : -1;
      int pilot_sign = (p.sec_code[1][ms%20] == p.sec_code[1][0]) ? 1 : -1;
      int data_errors = 0;
      int pilot_errors = 0;
      for (int n = 0; n < 10230; n++) begin
        if (chips[ms*10230+n] != data_sign * chips[n]) data_errors++;
        if (pilot[ms*10230+n] != pilot_sign * pilot[n]) pilot_errors++;
      end
      check(data_errors == 0 && pilot_errors == 0, $sformatf("L5 secondary code, ms %0d", ms));
    end
    // XA short cycle: chip 8190 repeats chip 0 of the XA sequence
    begin
      ml_ctx xa = new_channel(ml_test_profiles::ProfileL5, init_states);
      bit [ML_LFSR_BITS-1:0] seen[$];
      ml_cgen_model::init(xa, p, 2, 0, args);
      check(xa.gen_ms == 5 && xa.count[0] == 5, "L5 counters after INIT");
      ml_cgen_model::slew(xa, p, 8190 - 5 - 2 + 2);
      check(xa.lfsr[0] == init_states[0] && xa.count[0] == 0, "XA short cycle at 8,190");
      ml_cgen_model::slew(xa, p, 10230 - 8190);
      check(xa.gen_ms == 0 && xa.lfsr[1] == init_states[1] && xa.lfsr[2] == init_states[2],
            "XB restart at 10,230");
    end

    // CM short cycle: LFSR 1 back at its start after 10,230 of its clocks
    p = ml_test_profiles::l2c();
    init_states = '{27'h5A5A5A5, 27'h1234567, 0};
    c = new_channel(ml_test_profiles::ProfileL2c, init_states);
    ml_cgen_model::init(c, p, 1, 3, args);
    check(c.count[1] == 3 && c.count[0] == 2, "L2C counters after INIT");
    ml_cgen_model::slew(c, p, 2 * 10230 - 5);
    check(c.lfsr[1] == init_states[1] && c.count[1] == 0, "CM short cycle at 10,230");
    check(c.chip_count == 2 * 10230 - 5, "slew chip count");
    check(c.dump_ms == 0, "dump count wraps at period 1");
  endtask

  // INIT WINDOW
  task automatic test_init();
    bit [ML_LFSR_BITS-1:0] init_states[3] = '{27'h155, 27'h0F0, 27'h0};
    bit [31:0] args[3] = '{32'h1234_5678, 32'h8765_4321, 32'h0000_0100};
    ml_profile p = ml_test_profiles::ca();
    ml_ctx c = new_channel(ml_test_profiles::ProfileCa, init_states);
    ml_ctx reference = new_channel(ml_test_profiles::ProfileCa, init_states);
    int expected[5];

    // Expected chips straight from the two registers
    for (int n = 0; n < 5; n++) begin
      expected[n] = (reference.init_state(0) [0] ^ reference.init_state(1) [0]) ? -1 : 1;
      reference.lane[CTX_LANE_INIT0] =
          32'(ml_cgen_model::galois_step(reference.init_state(0), p.taps[0]));
      reference.lane[CTX_LANE_INIT1] =
          32'(ml_cgen_model::galois_step(reference.init_state(1), p.taps[1]));
    end
    c.lane[CTX_LANE_PEND_CARRIER] = 32'hFFFF_0000;
    c.lane[CTX_LANE_PEND_CODE] = 32'h0CCC_CCCD;
    ml_cgen_model::init(c, p, 2, 17, args);
    for (int e = 0; e < 5; e++) begin
      bit [4:0] entry = ml_cgen_model::window_entry(c, e);
      check(ml_cgen_model::window_reference(c, e, 0) == expected[e], $sformatf(
            "INIT window entry %0d", e));
      check(entry[WIN_MS_START_BIT] == (e == 0), $sformatf("INIT mark entry %0d", e));
    end
    check(c.gen_ms == 5 && c.parity == 1'b1, "INIT generator count and parity");
    check(c.dither == (ML_DITHER_SEED ^ 32'h51), "INIT dither seed");
    check(c.carrier_phase == args[0] && c.code_fraction == args[1] && c.chip_count == args[2],
          "INIT arguments");
    check(c.carrier_rate == 32'hFFFF_0000 && c.code_rate == 32'h0CCC_CCCD, "INIT rates");
  endtask

  // DUMP PERIOD TABLE
  task automatic test_dump_periods();
    ml_profile l2c = ml_test_profiles::l2c();
    ml_profile ca = ml_test_profiles::ca();
    for (int d = 0; d <= 21; d++) begin
      bit legal20 = (d == 1 || d == 2 || d == 4 || d == 5 || d == 10 || d == 20);
      check(l2c.dump_period_legal(d) == legal20, $sformatf("period 20 dump %0d", d));
      check(ca.dump_period_legal(d) == (d >= 1 && d <= 20), $sformatf("period 1 dump %0d", d));
    end
  endtask

  // CONTEXT AND PROFILE PACKING
  task automatic test_packing();
    ml_profile p = ml_test_profiles::l5();
    ml_profile q = new();
    bit [31:0] regs[PROF_USED_REGS];
    for (int r = 0; r < PROF_USED_REGS; r++) regs[r] = p.to_reg(r);
    q.from_regs(regs);
    check(q.to_bus() == p.to_bus(), "profile registers to bus");
    for (int trial = 0; trial < 200; trial++) begin
      ml_ctx a = new();
      ml_ctx b;
      for (int w = 0; w < ML_CTX_WORDS; w++) begin
        ml_word_t word = {$urandom, $urandom, $urandom, $urandom};
        if (w == CTX_W_ACC2) word[127:126] = 2'b00;
        a.unpack(w, word);
        check(a.pack(w) == word, $sformatf("word %0d round trip", w));
      end
      b = a.copy();
      check(b.compare(a) == -1, "context copy");
    end
  endtask

  // ENGINE ARITHMETIC
  task automatic test_engine_sample();
    ml_engine_model engine = new(0);
    ml_ctx c = new();
    int dither_seen[int];
    bit [31:0] x = ML_DITHER_SEED;
    engine.profiles[0] = ml_test_profiles::ca();

    // Window of +1 chips, one point correlator at the prompt
    c.set_cfg(0, 1, 0, 255, 1'b0);
    c.set_corr(0, 0, 0, 1'b0);
    c.set_corr(1, 0, 0, 1'b1);
    c.window = {5{5'b00001}};
    c.window[14:10] = 5'b00011;
    c.code_fraction = 32'h8000_0000;
    c.code_rate = 32'h1000_0000;
    c.carrier_rate = 32'hF000_0000;
    void'(engine.run_sample(c, {4'(3), 4'(-2)}));
    check(int'(signed'(c.acc_i[0])) == -4 && int'(signed'(c.acc_q[0])) == 7,
          "point correlator product");
    check(int'(signed'(c.acc_i[1])) == 8 && int'(signed'(c.acc_q[1])) == -14,
          "gated correlator product");
    check(c.carrier_cycles == 32'hFFFF_FFFF && c.carrier_phase == 32'hF000_0000, "carrier borrow");
    void'(engine.run_sample(c, 8'h81));
    void'(engine.run_sample(c, 8'h80));
    check(c.gap_count == 1 && c.blank_count == 1 && int'(signed'(c.acc_i[0])) == -4,
          "marked samples");

    // Dither values are odd, span 255 values and average near zero
    for (int n = 0; n < 100000; n++) begin
      x = ml_engine_model::dither_step(x);
      dither_seen[ml_engine_model::dither_value(x, 8)]++;
      check(ml_engine_model::dither_value(x, 0) == 0, "dither shift 0");
    end
    check(dither_seen.num() == 128 && dither_seen.exists(-127) && dither_seen.exists(127),
          "dither shift 8 range");
    foreach (dither_seen[value]) check(value % 2 != 0, "dither value odd");
  endtask

  // FRONT END
  task automatic test_front_end();
    ml_fe_model fe = new();
    bit [7:0] track[ML_BANDS];
    longint unsigned block;
    bit done;
    // DC removal disabled, constant level 1: z = 512 x 16, v = 1
    fe.bands[0].dc_enable = 1'b0;
    for (int n = 0; n < 40; n++) begin
      done = fe.push_slot(1'b0, 24'h000000, track, block);
      if (n >= 11 && n % 2 == 1) check(track[0] == 8'h11, $sformatf("DC path level %0d", n));
    end
    // Gap slot marks one tracking sample
    done = fe.push_slot(1'b1, 24'h000000, track, block);
    done = fe.push_slot(1'b0, 24'h000000, track, block);
    check(track[0] == 8'h81 && track[2] == 8'h81, "gap marking");
    // DC removal on a constant level settles to zero output
    for (int n = 0; n < 200000; n++) done = fe.push_slot(1'b0, 24'h333333, track, block);
    check(track[1] == 8'h00, "DC removal settles");
    check(fe.bands[1].dc[0] > 7 * 4096 - 1024 && fe.bands[1].dc[0] <= 7 * 4096, "DC estimate");
  endtask

  // CHANNEL CONTROL
  task automatic test_band();
    ml_band_model band = new(1);
    ml_command cmd = new();
    bit [RESULT_BITS-1:0] result;
    bit [7:0] samples[ML_BLOCK_SAMPLES];
    ml_dump dumps[$];

    band.engine.set_profile_bus(ml_test_profiles::bus());
    cmd.channel = 5;
    cmd.op = CMD_WRITE;
    cmd.lane = CTX_LANE_CFG;
    cmd.data = 32'h0000_0001 | (3 << 2);  // L2C, 3 ms
    result = band.command(cmd);
    check(result[RESULT_STATUS_LSB+:3] == CMD_BAD_VALUE, "dump period 3 on L2C, disabled");
    cmd.data = 32'h0000_0001 | (2 << 2);
    result   = band.command(cmd);
    check(result[RESULT_STATUS_LSB+:3] == CMD_OK, "profile change while disabled");
    cmd.op = CMD_ENABLE;
    result = band.command(cmd);
    check(result[RESULT_STATUS_LSB+:3] == CMD_OK && band.generation[5] == 1, "ENABLE");
    cmd.op   = CMD_WRITE;
    cmd.data = 32'h0000_0001 | (3 << 2);
    result   = band.command(cmd);
    check(result[RESULT_STATUS_LSB+:3] == CMD_BAD_VALUE, "dump period 3 on L2C");
    cmd.data = 32'h0000_0001 | (4 << 2);
    result   = band.command(cmd);
    check(result[RESULT_STATUS_LSB+:3] == CMD_OK, "dump period 4 on L2C");
    cmd.data = 32'h0000_0000 | (4 << 2);
    result   = band.command(cmd);
    check(result[RESULT_STATUS_LSB+:3] == CMD_OK, "profile change while parked, never active");
    cmd.data = 32'h0000_0001 | (4 << 2);
    result   = band.command(cmd);
    check(result[RESULT_STATUS_LSB+:3] == CMD_OK, "back to L2C");
    cmd.lane = CTX_LANE_PEND_CODE;
    result   = band.command(cmd);
    check(result[RESULT_STATUS_LSB+:3] == CMD_BAD_VALUE, "WRITE to lane 10");
    cmd.lane = 4;
    cmd.data = 32'h0201_1E00;
    result   = band.command(cmd);
    check(result[RESULT_STATUS_LSB+:3] == CMD_BAD_VALUE, "offset 513");
    cmd.data = 32'h0000_4000;
    result   = band.command(cmd);
    check(result[RESULT_STATUS_LSB+:3] == CMD_BAD_VALUE, "reserved correlator bit");
    cmd.data = 32'h0200_1E00;
    result   = band.command(cmd);
    check(result[RESULT_STATUS_LSB+:3] == CMD_OK, "offsets -512 and 512");
    cmd.op   = CMD_SLEW;
    cmd.data = 32'h0100_0000;
    result   = band.command(cmd);
    check(result[RESULT_STATUS_LSB+:3] == CMD_BAD_VALUE, "SLEW 2^24");
    cmd.op  = CMD_INIT;
    cmd.arg = '{1, 2, 3};
    result  = band.command(cmd);
    check(result[RESULT_STATUS_LSB+:3] == CMD_OK && band.state[5] == RUN_PARKED, "INIT");
    cmd.op   = CMD_START;
    cmd.data = 32'h0000_FFFF;
    result   = band.command(cmd);
    check(band.state[5] == RUN_READY, "START");
    band.pass(32'h0001_FFFE, samples, dumps);
    check(band.state[5] == RUN_READY, "start block not yet reached");
    band.pass(32'h0002_0000, samples, dumps);
    check(band.state[5] == RUN_ACTIVE && band.ctx[5].started && band.ctx[5].epoch == 0,
          "activation past the start block");
    cmd.op = CMD_PARK;
    result = band.command(cmd);
    cmd.op = CMD_WRITE;
    cmd.lane = CTX_LANE_CFG;
    cmd.data = 32'h0000_0000 | (4 << 2);
    result = band.command(cmd);
    check(result[RESULT_STATUS_LSB+:3] == CMD_BAD_STATE && band.state[5] == RUN_PARKED,
          "profile change while parked after activation");
    cmd.op   = CMD_START;
    cmd.data = 32'h0000_0000;
    result   = band.command(cmd);
    band.pass(32'h0002_0001, samples, dumps);
    check(band.state[5] == RUN_ACTIVE, "started again");
    cmd.op = CMD_INIT;
    result = band.command(cmd);
    check(result[RESULT_STATUS_LSB+:3] == CMD_BAD_STATE, "INIT of an active channel");
    cmd.op   = CMD_READ;
    cmd.lane = 12;
    result   = band.command(cmd);
    check(result[31:0] == band.ctx[5].carrier_phase, "READ lane 12");
    cmd.op = CMD_WRITE;
    cmd.lane = CTX_LANE_CFG;
    cmd.source = 1'b1;
    cmd.generation = 4'd0;
    result = band.command(cmd);
    check(result[RESULT_STATUS_LSB+:3] == CMD_STALE && band.stale_drops == 1, "stale loop command");
    cmd.source = 1'b0;
    band.in_engine[5] = 1'b1;
    cmd.op = CMD_DISABLE;
    result = band.command(cmd);
    check(band.state[5] == RUN_PARKING, "DISABLE inside the slot");
    band.slot_stored(5);
    check(band.state[5] == RUN_DISABLED && band.generation[5] == 2, "DISABLE after the store");
    check(band.rejects == 8 && band.executed == 21, "reject and command counts");
  endtask


  // L1C
  // Legendre symbol by Euler's criterion, independent of the table model
  function automatic bit euler_legendre(int k, int n);
    longint modulus = longint'(n);
    longint result = 1;
    longint base = longint'(k) % modulus;
    int e = (n - 1) / 2;
    if (base == 0) return 1'b0;
    while (e > 0) begin
      if (e % 2 != 0) result = (result * base) % modulus;
      base = (base * base) % modulus;
      e = e / 2;
    end
    return result == 1;
  endfunction

  // Chip t of a Weil arm written straight from the chip rule
  function automatic int direct_chip(bit legendre[], bit [6:0] pad, int w, int p, int t);
    int n = legendre.size();
    int u;
    if (t >= p - 1 && t <= p + 5) return pad[t-(p-1)] ? -1 : 1;
    u = t < p - 1 ? t : t - 7;
    return (legendre[u] ^ legendre[(u+w)%n]) ? -1 : 1;
  endfunction

  function automatic ml_ctx l1c_channel(int w0, int p0, int w1, int p1,
                                        bit [OVERLAY_BITS-1:0] taps0, bit [OVERLAY_BITS-1:0] init0);
    ml_ctx c = new();
    c.set_cfg(1, 10, 0, 64, 1'b0);
    c.set_weil(0, w0, p0);
    c.set_weil(1, w1, p1);
    c.set_overlay(0, init0, taps0);
    c.set_overlay(1, 11'h5A1, 11'h4A3);
    return c;
  endfunction

  task automatic test_legendre();
    ml_code_table code_table = new();
    bit symbols[];
    int ones = 0;
    int n = ml_test_profiles::L1cLength;
    ml_code_table::legendre(n, symbols);
    for (int k = 0; k < n; k++) begin
      ones += symbols[k];
      if (k % 97 == 0 || k < 64)
        check(symbols[k] == euler_legendre(k, n), $sformatf("Legendre bit %0d", k));
    end
    check(ones == (n - 1) / 2, $sformatf("Legendre symbols has %0d ones", ones));
    code_table.load_legendre(n);
    for (int k = 0; k < n + WEIL_EXTENSION; k++)
    check(code_table.table_bit(k) == symbols[k%n], $sformatf("table bit %0d", k));
    for (int k = n + WEIL_EXTENSION; k < TABLE_WORDS * 32; k++)
    check(code_table.table_bit(k) == 1'b0, $sformatf("table bit %0d past the extension", k));

    // Every Weil code of the prime 10,223 has 5,112 ones
    for (int trial = 0; trial < 6; trial++) begin
      int w = trial == 0 ? 1 : trial == 1 ? n - 1 : $urandom_range(1, n - 1);
      ones = 0;
      for (int k = 0; k < n; k++) if (symbols[k] != symbols[(k+w)%n]) ones++;
      check(ones == (n + 1) / 2, $sformatf("Weil code w %0d has %0d ones", w, ones));
    end
  endtask

  // Chips of both arms through INIT and the generator against the chip rule,
  // insertion indices at both code ends, with the overlay sign on the pilot
  task automatic test_weil_chips();
    ml_profile p = ml_test_profiles::l1c();
    ml_code_table code_table = new();
    bit symbols[];
    bit [31:0] args[3] = '{0, 0, 0};
    int n = ml_test_profiles::L1cLength;
    int inserts[4] = '{1, n, 2, 0};
    ml_code_table::legendre(n, symbols);
    code_table.load_legendre(n);
    inserts[3] = $urandom_range(3, n - 1);
    foreach (inserts[i]) begin
      int w0 = $urandom_range(1, 5111);
      int w1 = $urandom_range(1, 5111);
      ml_ctx c = l1c_channel(w0, inserts[i], w1, inserts[(i+1)%4], 11'h405, 11'h001);
      int errors_data = 0;
      int errors_pilot = 0;
      int errors_slot = 0;
      bit [OVERLAY_BITS-1:0] state = 11'h001;
      ml_cgen_model::init(c, p, 0, 3, args);
      check(c.code_index() == 0 && c.tmboc_slot() == 0 && c.gen_ms == 5 && c.parity,
            "Weil INIT counters");
      check(c.overlay_state(0) == 11'h001 && c.overlay_count() == 0, "Weil INIT overlay");
      for (int period = 0; period < 3; period++) begin
        int overlay_sign = state[0] ? -1 : 1;
        for (int t = 0; t < n + 7; t++) begin
          int data = ml_cgen_model::weil_reference(c, p, code_table, 0, 0);
          int pilot = ml_cgen_model::weil_reference(c, p, code_table, 0, 1);
          if (data != direct_chip(symbols, p.pad, w0, inserts[i], t)) errors_data++;
          if (pilot != overlay_sign * direct_chip(symbols, p.pad, w1, inserts[(i+1)%4], t))
            errors_pilot++;
          if (c.code_index() != t || c.tmboc_slot() != t % 33) errors_slot++;
          ml_cgen_model::gen_chip(c, p);
        end
        state = ml_cgen_model::overlay_step(state, 11'h405);
      end
      check(errors_data == 0 && errors_pilot == 0 && errors_slot == 0, $sformatf(
            "Weil chips, p %0d and %0d: %0d data, %0d pilot, %0d slot errors", inserts[i],
            inserts[(i+1)%4], errors_data, errors_pilot, errors_slot));
    end
  endtask

  // Overlay cut at 1,800, the phase state, and SLEW across the code end
  task automatic test_overlay();
    ml_profile p = ml_test_profiles::l1c(1'b1);
    bit [31:0] args[3] = '{0, 0, 0};
    ml_ctx c = l1c_channel(7, 9, 11, 13, 11'h4F3, 11'h2C9);
    ml_ctx g;
    bit bits[$];
    bit [OVERLAY_BITS-1:0] state0;
    bit [OVERLAY_BITS-1:0] state1;
    int overlay_count;
    ml_cgen_model::init(c, p, 0, 1, args);
    g = c.copy();
    for (int k = 0; k < 3700; k++) begin
      bits.push_back(ml_cgen_model::overlay_bit(g, p));
      ml_cgen_model::overlay_clock(g, p);
    end
    for (int k = 0; k < 1900; k++)
    check(bits[k] == bits[k+1800], $sformatf("overlay bit %0d repeats at 1,800", k));
    check(g.overlay_count() == 3700 % 1800, "overlay count after the cut");
    ml_cgen_model::overlay_phase_state(c, p, 1799, state0, state1, overlay_count);
    check(overlay_count == 1799, "overlay phase count");
    for (int k = 0; k < 1799; k++) ml_cgen_model::overlay_clock(c, p);
    check(c.overlay_state(0) == state0 && c.overlay_state(1) == state1, "overlay phase state");
    check(c.count[0] == 20'd1799 && c.lfsr[0][26:11] == 0, "overlay count field zero-extended");

    // SLEW: k code periods clock the overlay k times, and T stays at chip 0
    c = l1c_channel(7, 9, 11, 13, 11'h4F3, 11'h2C9);
    ml_cgen_model::init(c, p, 0, 1, args);
    ml_cgen_model::slew(c, p, 10230 - 5);
    check(c.code_index() == 10225 && c.overlay_count() == 0, "SLEW to the code end");
    ml_cgen_model::slew(c, p, 1);
    check(c.code_index() == 10226 && c.overlay_count() == 1, "overlay clocked at chip 0 in entry 4");
    ml_cgen_model::slew(c, p, 4 + 10230 * 1801);
    check(c.code_index() == 0 && c.tmboc_slot() == 0 && c.overlay_count() == 2 % 1800 + 0,
          $sformatf("SLEW of 1,801 periods: T %0d count %0d", c.code_index(), c.overlay_count()));
    check(c.chip_count == 32'(10230 * 1802), "SLEW chip count");
  endtask

  // Correlation of a noiseless L1C signal at 20 samples a chip. The data
  // arm is BOC(1,1): the prompt is large and half a chip away the reference
  // gives about minus half of it. The pilot's BOC(1,1)-only reference keeps
  // about 29/33 of the TMBOC power.
  task automatic test_subcarriers();
    ml_engine_model engine = new(0);
    ml_profile p = ml_test_profiles::l1c();
    bit symbols[];
    bit [31:0] args[3] = '{0, 0, 0};
    bit [7:0] samples[ML_BLOCK_SAMPLES];
    int n = ml_test_profiles::L1cLength;
    ml_ctx c = l1c_channel(1234, 4000, 4321, 77, 11'h4F3, 11'h2C9);
    ml_ctx signal;
    ml_slot_info slot = new();
    ml_dump dumps[$];
    longint unsigned phase;
    int prompt;
    int half_late;
    int half_early;
    real ratio;
    engine.profiles[1] = p;
    engine.code_table.load_legendre(n);
    ml_code_table::legendre(n, symbols);
    c.lane[CTX_LANE_PEND_CODE] = 32'h0CCC_CCCD;
    ml_cgen_model::init(c, p, 0, 4, args);
    c.set_corr(0, 0, 0, 1'b0);
    c.set_corr(1, 128, 0, 1'b0);
    c.set_corr(2, -128, 0, 1'b0);
    c.set_corr(3, 0, 1, 1'b0);
    c.set_corr(4, 0, 1, 1'b0, 1'b1);
    c.set_corr(5, 0, 1, 1'b1);
    c.set_corr(6, 24, 1, 1'b0);
    c.set_corr(7, 24, 1, 1'b0, 1'b1);

    // Data arm only, then pilot arm only; the carrier is 0, so yI = 2I + Q
    for (int arm = 0; arm < 2; arm++) begin
      ml_ctx run = c.copy();
      phase = 0;
      for (int b = 0; b < 4; b++) begin
        for (int k = 0; k < ML_BLOCK_SAMPLES; k++) begin
          longint unsigned position = phase + 2 * (longint'(1) << 32);
          int t = int'(position >> 32);
          int q = int'(position[31:24]);
          int chip = direct_chip(symbols, p.pad, arm == 0 ? 1234 : 4321, arm == 0 ? 4000 : 77, t);
          int sub = q[7] ? -1 : 1;
          if (arm == 1 && p.tmboc_mask[t%33]) sub = ((3 * q) / 64) % 2 != 0 ? -1 : 1;
          if (arm == 1 && c.overlay_init(0) [0]) sub = -sub;
          samples[k] = {4'(3 * chip * sub), 4'(0)};
          phase += 64'h0CCC_CCCD;
        end
        slot.channel = 3;
        slot.block = b;
        slot.activate = (b == 0);
        void'(engine.run_slot(run, slot, samples, dumps));
      end
      if (arm == 0) begin
        prompt = int'(signed'(run.acc_i[0]));
        half_late = int'(signed'(run.acc_i[1]));
        half_early = int'(signed'(run.acc_i[2]));
        check(prompt > 0 && real'(half_late) < -0.4 * prompt && real'(half_late) > -0.6 * prompt &&
              real'(half_early) < -0.4 * prompt && real'(half_early) > -0.6 * prompt, $sformatf(
              "BOC(1,1) correlation: prompt %0d, half a chip late %0d, early %0d", prompt,
              half_late, half_early));
      end else begin
        prompt = int'(signed'(run.acc_i[3]));
        ratio  = real'(int'(signed'(run.acc_i[4]))) / prompt;
        check(prompt == 6 * 4 * ML_BLOCK_SAMPLES, $sformatf("TMBOC prompt %0d", prompt));
        check(ratio > 29.0 / 33.0 - 0.03 && ratio < 29.0 / 33.0 + 0.03, $sformatf(
              "BOC(1,1)-only over TMBOC prompt %0.3f", ratio));
        check(int'(signed'(run.acc_i[6])) < int'(signed'(run.acc_i[7])),
              "TMBOC loses more than BOC(1,1)-only at 3/32 chip");
      end
    end
  endtask

  // Code moves: the integrated code phase moves by half a chip in the block
  // of the promotion, and the stored rate is the new rate.
  task automatic test_code_move();
    ml_engine_model engine = new(0);
    ml_profile p = ml_test_profiles::l1c();
    bit [31:0] args[3] = '{0, 32'h1234_5678, 32'd1000};
    bit [7:0] samples[ML_BLOCK_SAMPLES];
    ml_dump dumps[$];
    int moves[3] = '{0, 1, 3};
    longint phase[3];
    engine.profiles[1] = p;
    engine.code_table.load_legendre(ml_test_profiles::L1cLength);
    foreach (samples[k]) samples[k] = 8'h11;
    foreach (moves[i]) begin
      ml_ctx c = l1c_channel(5, 6, 7, 8, 11'h4F3, 11'h2C9);
      ml_slot_info slot = new();
      c.lane[CTX_LANE_PEND_CODE] = 32'h0CCC_CCCD;
      ml_cgen_model::init(c, p, 0, 4, args);
      c.lane[CTX_LANE_PEND_CODE] = 32'h0CCC_D000;
      c.lane[CTX_LANE_PEND_BLOCK] = {14'd0, 2'(moves[i]), 16'd7};
      slot.channel = 4;
      slot.block = 8;
      slot.pending = 1'b1;
      check(engine.run_slot(c, slot, samples, dumps), "move promoted");
      check(c.code_rate == 32'h0CCC_D000, "stored rate without the move");
      check(c.late, "late promotion flagged");
      phase[i] = longint'(c.chip_count) * 2 ** 32 + longint'(c.code_fraction);
      slot.block = 9;
      slot.pending = 1'b0;
      void'(engine.run_slot(c, slot, samples, dumps));
      check(c.code_rate == 32'h0CCC_D000, "rate after the block of the move");
    end
    check(phase[1] - phase[0] == 2 ** 31, "half a chip ahead");
    check(phase[0] - phase[2] == 2 ** 31, "half a chip back");
  endtask

  // Overlay entry installed at chip 0 of a slot with its epoch count
  task automatic test_overlay_entry();
    ml_engine_model engine = new(0);
    ml_profile p = ml_test_profiles::l1c();
    bit [31:0] args[3] = '{0, 0, 0};
    bit [7:0] samples[ML_BLOCK_SAMPLES];
    ml_dump dumps[$];
    bit [OVERLAY_BITS-1:0] state0;
    bit [OVERLAY_BITS-1:0] state1;
    int overlay_count;
    engine.profiles[1] = p;
    foreach (samples[k]) samples[k] = 8'h11;
    for (int offset = -1; offset <= 1; offset++) begin
      ml_ctx c = l1c_channel(5, 6, 7, 8, 11'h4F3, 11'h2C9);
      ml_slot_info slot = new();
      c.lane[CTX_LANE_PEND_CODE] = 32'h8000_0000;
      ml_cgen_model::init(c, p, 0, 4, args);
      ml_cgen_model::slew(c, p, 10230 - 5 - 100);
      c.epoch = 16'd40;
      ml_cgen_model::overlay_phase_state(c, p, 1234, state0, state1, overlay_count);
      slot.channel = 4;
      slot.block = 100;
      slot.cl_valid = 1'b1;
      slot.cl_epoch = 16'(40 + offset);
      slot.cl_state = ML_LFSR_BITS'(state0);
      slot.cl_state1 = state1;
      slot.cl_count = 20'(overlay_count);
      void'(engine.run_slot(c, slot, samples, dumps));
      if (offset == 0)
        check(c.cl_mark && c.overlay_state(0) == state0 && c.overlay_state(1) == state1 &&
              c.overlay_count() == 1234, "overlay entry installed");
      else
        check(!c.cl_mark && c.overlay_count() == 1, $sformatf("overlay entry for epoch %0d",
                                                              40 + offset));
    end
  endtask

  // Commands and the table page of an L1 band with a Weil profile
  task automatic test_band_l1c();
    ml_band_model band = new(0);
    ml_command cmd = new();
    bit [RESULT_BITS-1:0] result;
    bit [ML_PROFILES*PBUS_BITS-1:0] bus = ml_test_profiles::bus();
    bit [31:0] read_data;
    ml_profile l1c = ml_test_profiles::l1c();
    bus[PBUS_BITS*1+:PBUS_BITS] = l1c.to_bus();
    band.engine.set_profile_bus(bus);

    // Table page while no channel is on the Weil profile
    check(band.table_access(1'b1, TABLE_INDEX_OFFSET, 32'h0000_0FFE, read_data), "index write");
    check(band.table_access(1'b0, TABLE_INDEX_OFFSET, 0, read_data) && read_data == 32'h1FE,
          "index keeps 9 bits");
    check(band.table_access(1'b1, TABLE_DATA_OFFSET, 32'hDEAD_BEEF, read_data), "data write");
    check(band.table_access(1'b1, TABLE_DATA_OFFSET, 32'h0123_4567, read_data), "data write 2");
    check(band.table_access(1'b0, TABLE_INDEX_OFFSET, 0, read_data) && read_data == 0,
          "index wraps at 512");
    check(band.table_access(1'b1, TABLE_INDEX_OFFSET, 32'h1FE, read_data) &&
          band.table_access(1'b0, TABLE_DATA_OFFSET, 0, read_data) && read_data == 32'hDEAD_BEEF,
          "data read back");
    check(!band.table_access(1'b0, 16'h000C, 0, read_data), "unlisted table offset");

    cmd.channel = 2;
    cmd.op = CMD_WRITE;
    cmd.lane = CTX_LANE_CFG;
    cmd.data = 32'h0000_0001 | (10 << 2);
    result = band.command(cmd);
    check(result[RESULT_STATUS_LSB+:3] == CMD_OK, "CFG on the Weil profile while disabled");
    cmd.lane = CTX_LANE_INIT2;
    cmd.data = 32'h0000_0000;
    result   = band.command(cmd);
    check(result[RESULT_STATUS_LSB+:3] == CMD_BAD_VALUE, "w 0");
    cmd.data = {5'd0, 14'd10224, 13'd5};
    result   = band.command(cmd);
    check(result[RESULT_STATUS_LSB+:3] == CMD_BAD_VALUE, "p N + 1");
    cmd.data = {5'd0, 14'd10223, 13'd8191};
    result   = band.command(cmd);
    check(result[RESULT_STATUS_LSB+:3] == CMD_OK, "p N, w 8191");
    cmd.lane = CTX_LANE_WEIL;
    cmd.data = {5'd1, 14'd10223, 13'd1};
    result   = band.command(cmd);
    check(result[RESULT_STATUS_LSB+:3] == CMD_BAD_VALUE, "lane 40 bit 27");
    cmd.data = {5'd0, 14'd1, 13'd1};
    result   = band.command(cmd);
    check(result[RESULT_STATUS_LSB+:3] == CMD_OK && band.ctx[2].weil_lane == cmd.data, "lane 40");
    cmd.op = CMD_READ;
    result = band.command(cmd);
    check(result[31:0] == cmd.data, "READ lane 40");
    cmd.lane = CTX_LANES;
    result   = band.command(cmd);
    check(result[RESULT_STATUS_LSB+:3] == CMD_BAD_VALUE, "READ lane 41");
    cmd.op   = CMD_WRITE;
    cmd.lane = 5;
    cmd.data = 32'h0000_1000;
    result   = band.command(cmd);
    check(result[RESULT_STATUS_LSB+:3] == CMD_BAD_VALUE, "gated on the BOC(1,1) arm");
    cmd.data = 32'h0000_2000;
    result   = band.command(cmd);
    check(result[RESULT_STATUS_LSB+:3] == CMD_BAD_VALUE, "BOC(1,1)-only on the BOC(1,1) arm");
    cmd.data = 32'h2800_0000;
    result   = band.command(cmd);
    check(result[RESULT_STATUS_LSB+:3] == CMD_OK, "BOC(1,1)-only on the TMBOC arm");
    cmd.data = 32'h1800_0000;
    result   = band.command(cmd);
    check(result[RESULT_STATUS_LSB+:3] == CMD_BAD_VALUE, "gated on the TMBOC arm");

    // Enabled: the table refuses writes, the profile is fixed
    cmd.op = CMD_ENABLE;
    void'(band.command(cmd));
    check(band.weil_busy(), "Weil busy after ENABLE");
    check(!band.table_access(1'b1, TABLE_DATA_OFFSET, 32'h5555_5555, read_data), "refused write");
    check(band.table_access(1'b0, TABLE_INDEX_OFFSET, 0, read_data) && read_data == 32'h1FF,
          "refused write keeps the index");
    check(band.table_access(1'b0, TABLE_STATUS_OFFSET, 0, read_data) && read_data == 1,
          "table busy");
    check(band.table_access(1'b1, TABLE_STATUS_OFFSET, 0, read_data), "status write ignored");
    cmd.op   = CMD_WRITE;
    cmd.lane = CTX_LANE_CFG;
    cmd.data = 32'h0000_0000 | (10 << 2);
    result   = band.command(cmd);
    check(result[RESULT_STATUS_LSB+:3] == CMD_OK && !band.weil_busy(),
          "profile change while parked, never active");
    cmd.data = 32'h0000_0001 | (5 << 2);
    result   = band.command(cmd);
    check(result[RESULT_STATUS_LSB+:3] == CMD_OK && band.weil_busy(), "back on the Weil profile");
    band.activated[2] = 1'b1;
    cmd.data = 32'h0000_0000 | (10 << 2);
    result   = band.command(cmd);
    check(result[RESULT_STATUS_LSB+:3] == CMD_BAD_STATE, "profile change after an activation");
    band.activated[2] = 1'b0;

    // OVERLAY and NCO moves
    cmd.op   = CMD_OVERLAY;
    cmd.data = {16'd3, 16'd1800};
    result   = band.command(cmd);
    check(result[RESULT_STATUS_LSB+:3] == CMD_BAD_VALUE, "overlay bit 1,800");
    cmd.data = {16'd3, 16'h0800};
    result   = band.command(cmd);
    check(result[RESULT_STATUS_LSB+:3] == CMD_BAD_VALUE, "overlay bit 11");
    band.defer_slew = 1'b1;
    cmd.data = {16'd3, 16'd1799};
    result   = band.command(cmd);
    check(result[RESULT_STATUS_LSB+:3] == CMD_OK && band.cl_state == CL_COMPUTING, "OVERLAY");
    result = band.command(cmd);
    check(result[RESULT_STATUS_LSB+:3] == CMD_BUSY, "OVERLAY while computing");
    cmd.op = CMD_CL_PHASE;
    cmd.data = 32'h0003_0001;
    result = band.command(cmd);
    check(result[RESULT_STATUS_LSB+:3] == CMD_BUSY, "CL_PHASE while an overlay computes");
    check(ml_cgen_model::next_slot(32) == 0 && ml_cgen_model::next_slot(33) == 34 &&
          ml_cgen_model::next_slot(63) == 0, "slot wrap");
    band.finish_slew();
    check(band.cl_state == CL_WAITING && band.cl_count == 1799, "overlay entry ready");
    cmd.op = CMD_CL_PHASE;
    cmd.data = 32'h0003_0001;
    result = band.command(cmd);
    check(result[RESULT_STATUS_LSB+:3] == CMD_BUSY, "CL_PHASE while an overlay waits");
    check(band.status_word(2)[CL_STATUS_LSB+:3] == CL_WAITING, "overlay entry status");
    cmd.op = CMD_NCO;
    cmd.data = 32'h0002_0010;
    result = band.command(cmd);
    check(result[RESULT_STATUS_LSB+:3] == CMD_BAD_VALUE && !band.pending[2], "move value 2");
    cmd.data = 32'hFFFF_0010;
    result   = band.command(cmd);
    check(result[RESULT_STATUS_LSB+:3] == CMD_OK && band.ctx[2].lane[CTX_LANE_PEND_BLOCK] == 32'h0003_0010,
          "move back stored in lane 11");
    cmd.op = CMD_DISABLE;
    void'(band.command(cmd));
    check(band.cl_state == CL_DISCARDED && !band.weil_busy(), "DISABLE discards, table free");
    check(band.table_access(1'b1, TABLE_DATA_OFFSET, 32'h5555_5555, read_data), "write after DISABLE");
    cmd.op = CMD_ENABLE;
    void'(band.command(cmd));
    cmd.op = CMD_CL_PHASE;
    cmd.data = 32'h0003_0001;
    result = band.command(cmd);
    check(result[RESULT_STATUS_LSB+:3] == CMD_BAD_VALUE, "CL_PHASE on a Weil channel");

    // A non-Weil channel gets BAD_VALUE for OVERLAY
    cmd.channel = 3;
    cmd.op = CMD_ENABLE;
    void'(band.command(cmd));
    cmd.op = CMD_OVERLAY;
    cmd.data = {16'd3, 16'd5};
    result = band.command(cmd);
    check(result[RESULT_STATUS_LSB+:3] == CMD_BAD_VALUE, "OVERLAY on a C/A channel");
    cmd.op   = CMD_WRITE;
    cmd.lane = CTX_LANE_INIT2;
    cmd.data = 32'h0000_0000;
    result   = band.command(cmd);
    check(result[RESULT_STATUS_LSB+:3] == CMD_OK, "INIT2 0 outside Weil mode");
  endtask

  initial begin
    test_polynomials();
    test_code_periods();
    test_init();
    test_dump_periods();
    test_packing();
    test_engine_sample();
    test_front_end();
    test_band();
    test_legendre();
    test_weil_chips();
    test_overlay();
    test_subcarriers();
    test_code_move();
    test_overlay_entry();
    test_band_l1c();
    $display("model self-test: %0d checks, %0d errors", checks, errors);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end
endmodule
