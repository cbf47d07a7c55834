// Each case slews an L2C channel to a few hundred chips before a CM epoch and sends a CL
// entry with every slot. The entry names the epoch count of the slot, or one just before
// or after it. Stored words and dumps are compared with the model, and the CL counter and
// LFSR are checked against the CM counter after the epoch.
class ml_corr_cl_test extends ml_corr_test;
  int cases = 16;
  int installs;
  int misses;

  function new(virtual ml_eng_if vif, int band_index, int unsigned seed);
    super.new("engine_cl", vif, band_index, seed);
    void'($value$plusargs("cl_cases=%d", cases));
  endfunction

  function bit [ML_LFSR_BITS-1:0] galois_power(bit [ML_LFSR_BITS-1:0] state,
                                               bit [ML_LFSR_BITS-1:0] taps, int unsigned steps);
    for (int unsigned n = 0; n < steps; n++) state = (state >> 1) ^ (state[0] ? taps : '0);
    return state;
  endfunction

  task run_case(int number);
    int profile_index = ml_test_profiles::ProfileL2c;
    ml_profile p = profiles[profile_index];
    ml_corr_channel ch = channels[$urandom_range(ML_CHANNELS - 1)];
    int periods[6] = '{1, 2, 4, 5, 10, 20};
    int phase = number == 0 ? 0 : number == 1 ? CL_PHASE_LAST : $urandom_range(CL_PHASE_LAST);
    int offset = int'($urandom_range(2)) - 1;  // epoch named relative to the slot's count
    int marks = 0;
    int reload_block = -1;
    int mark_block = -1;
    bit [31:0] block = $urandom & 32'h00FF_FFF0;
    bit [7:0] samples[ML_BLOCK_SAMPLES];
    int natural_phase;

    // Sixteen times the nominal rate, about 410 chips a block
    plain_channel(ch, profile_index, periods[$urandom_range(5)], $urandom_range(8),
                  nominal_code_rate(profile_index) * 16);
    ml_cgen_model::slew(ch.ctx, p, 20460 - 5 - $urandom_range(2, 900));
    ml_cgen_model::cl_phase_state(ch.ctx, p, phase, driver.cl_state, driver.cl_count);

    for (int b = 0; b < 4; b++) begin
      bit [CTX_COUNT1_BITS-1:0] cm_before = CTX_COUNT1_BITS'(ch.ctx.count[1]);
      bit [15:0] count = ch.activate_due ? block[15:0] : ch.ctx.epoch;
      signal.fill(samples, ml_corr_signal::Mode_uniform);
      driver.cl_valid = 1'b1;
      driver.cl_epoch = count + 16'(offset);
      run_slot(ch, block, samples);
      if (ch.ctx.cl_mark) begin
        marks++;
        mark_block = b;
      end
      if (CTX_COUNT1_BITS'(ch.ctx.count[1]) < cm_before && reload_block < 0) reload_block = b;
      block++;
    end
    driver.cl_valid = 1'b0;

    // Install only in the slot of the CM epoch, and only for its own epoch count
    if (offset == 0) begin
      installs++;
      if (marks != 1 || mark_block != reload_block)
        scoreboard.error($sformatf(
                         "case %0d: %0d install marks, last in block %0d, CM epoch in block %0d",
                         number, marks, mark_block, reload_block));
    end else begin
      misses++;
      if (marks != 0)
        scoreboard.error($sformatf("case %0d: install with epoch offset %0d", number, offset));
    end
    if (reload_block < 0) scoreboard.error($sformatf("case %0d: no CM epoch", number));

    // CL counter is 10,230 j ahead of the CM counter, less one before an odd chip
    natural_phase = offset == 0 ? phase : 1;
    if (int'(ch.ctx.count[0]) != 10230 * natural_phase + int'(ch.ctx.count[1]) - int'(ch.ctx.parity))
      scoreboard.error($sformatf(
                       "case %0d: CL counter %0d, CM counter %0d, parity %0d, phase %0d",
                       number, ch.ctx.count[0], ch.ctx.count[1], ch.ctx.parity, natural_phase));
    if (ch.ctx.lfsr[0] != galois_power(ch.ctx.init_state(0), p.taps[0], 32'(ch.ctx.count[0])))
      scoreboard.error($sformatf("case %0d: CL LFSR off its counter", number));
  endtask

  virtual task run();
    for (int number = 0; number < cases; number++) run_case(number);
    driver.finish();
  endtask

  virtual function bit passed();
    if (installs == 0 || misses == 0)
      scoreboard.error($sformatf("%0d installs and %0d misses", installs, misses));
    $display("%0d CL installs and %0d entries for other epochs checked", installs, misses);
    return super.passed();
  endfunction
endclass
