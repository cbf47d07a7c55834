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
    cmd.op = CMD_ENABLE;
    result = band.command(cmd);
    check(result[RESULT_STATUS_LSB+:3] == CMD_OK && band.generation[5] == 1, "ENABLE");
    cmd.op = CMD_WRITE;
    result = band.command(cmd);
    check(result[RESULT_STATUS_LSB+:3] == CMD_BAD_VALUE, "dump period 3 on L2C");
    cmd.data = 32'h0000_0001 | (4 << 2);
    result   = band.command(cmd);
    check(result[RESULT_STATUS_LSB+:3] == CMD_OK, "dump period 4 on L2C");
    cmd.lane = CTX_LANE_PEND_CODE;
    result   = band.command(cmd);
    check(result[RESULT_STATUS_LSB+:3] == CMD_BAD_VALUE, "WRITE to lane 10");
    cmd.lane = 4;
    cmd.data = 32'h0201_1E00;
    result   = band.command(cmd);
    check(result[RESULT_STATUS_LSB+:3] == CMD_BAD_VALUE, "offset 513");
    cmd.data = 32'h0000_2000;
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
    check(band.rejects == 7 && band.executed == 15, "reject and command counts");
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
    $display("model self-test: %0d checks, %0d errors", checks, errors);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end
endmodule
