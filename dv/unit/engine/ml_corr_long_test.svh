class ml_corr_long_test extends ml_corr_test;
  localparam int MaxBlocks = 805;
  localparam int SweepPoints = 11;
  localparam int DitherShift = 8;
  localparam int FullScaleGated = 22;
  localparam int FullScalePoint = 23;
  localparam int Amplitude = 3;
  localparam bit [31:0] Rate = 32'd214748365;  // 20 samples a chip, zero code Doppler
  localparam longint SignalFraction = 214748365;  // 12.8/256 chip, one sample past the chip start

  bit [31:0] first_block;
  int code[1023];
  bit [31:0] sweep_fraction[SweepPoints];
  ml_ctx shadow[ML_CHANNELS];
  longint unsigned sample_count;

  function new(virtual ml_eng_if vif, int band_index, int unsigned seed);
    super.new("engine_long", vif, band_index, seed);
    profiles[ml_test_profiles::ProfileL5] = square_profile();
    apply_profiles();
    driver.idle_percent = 2;
    slot_gap_max = 0;
  endfunction

  // One LFSR of two stages toggling every chip, so that every chip edge is a transition
  static function ml_profile square_profile();
    ml_profile p = new();
    p.taps[0] = 27'b10;
    p.lfsr_slots[0] = 2'b11;
    p.arm_select[0] = 3'b001;
    p.arm_slots[0] = 2'b11;
    p.ms_chips = 1023;
    p.period_ms = 1;
    return p;
  endfunction

  // Channel whose next millisecond mark starts a 20 ms integration
  function void aligned_channel(ml_corr_channel ch, int profile_index, int dither_shift,
                                bit [31:0] fraction, bit [26:0] init0, bit [26:0] init1);
    bit [31:0] args[3];
    ml_ctx c = ch.ctx;
    args = '{32'd0, fraction, 32'd0};
    c.set_cfg(profile_index, 20, dither_shift, 255, 1'b0);
    for (int j = 0; j < ML_CORRELATORS; j++) c.set_corr(j, 0, 0, 1'b0);
    c.lane[CTX_LANE_INIT0] = 32'(init0);
    c.lane[CTX_LANE_INIT1] = 32'(init1);
    c.lane[CTX_LANE_PEND_CARRIER] = 32'd0;
    c.lane[CTX_LANE_PEND_CODE] = Rate;
    ch.init(profiles[profile_index], band, args, 1021);
    c.dump_ms = '0;
    c.dither = ML_DITHER_SEED;
    ch.active = 1'b1;
    ch.activate_due = 1'b1;
  endfunction

  // Signal chip of sample n since activation, the prompt at chip 1023 as for the replica
  function bit [7:0] signal_sample(longint unsigned n);
    longint unsigned position = (longint'(SignalFraction) + n * longint'(Rate)) >> 32;
    int chip = code[int'((1023+position)%1023)];
    return {4'(Amplitude * chip), 4'd0};
  endfunction

  // Sample of the largest product for correlator 0 of a full-scale channel
  function void full_scale_block(int channel, ref bit [7:0] samples[ML_BLOCK_SAMPLES]);
    int refs[ML_CORRELATORS];
    for (int n = 0; n < ML_BLOCK_SAMPLES; n++) begin
      ml_engine_model::peek_references(shadow[channel], refs);
      samples[n] = refs[0] > 0 ? 8'h77 : 8'h99;
      void'(driver.model.run_sample(shadow[channel], samples[n]));
    end
  endfunction

  function ml_dump first_dump_of(int channel);
    foreach (scoreboard.history[i])
    if (scoreboard.history[i].channel == channel) return scoreboard.history[i];
    return null;
  endfunction

  static function int acc_i(ml_dump dump, int k);
    return int'(signed'(dump.record[DUMP_CORR_LSB+DUMP_CORR_STRIDE*k+:ML_ACC_BITS]));
  endfunction

  function void check_full_scale(int channel, int per_sample);
    ml_dump dump = first_dump_of(channel);
    int samples_in;
    int value;
    if (dump == null) begin
      scoreboard.error($sformatf("full-scale channel %0d made no dump", channel));
      return;
    end
    samples_in = int'(16'(dump.record[DUMP_BLOCK_LSB+:16] - first_block[15:0])) * ML_BLOCK_SAMPLES +
        int'(dump.record[DUMP_SAMPLE_LSB+:ML_BLOCK_SAMPLE_BITS]);
    value = acc_i(dump, 0);
    $display("full scale, channel %0d: %0d samples, accumulator %0d (%0d a sample)", channel,
             samples_in, value, per_sample);
    if (value != per_sample * samples_in || samples_in < 409_000)
      scoreboard.error($sformatf(
                       "full-scale channel %0d: accumulator %0d, expected %0d x %0d",
                       channel,
                       value,
                       per_sample,
                       samples_in
                       ));
    if (per_sample == 42 && value < (1 << 24))
      scoreboard.error("full-scale sum does not reach bit 24");
  endfunction

  // Early minus late over the sweep, from the first 20 ms dump of each point
  function void check_dither();
    longint discriminator[2][SweepPoints];
    longint step;
    longint jump = 0;
    int nonzero[2] = '{0, 0};
    int rising[2] = '{0, 0};
    int falling[2] = '{0, 0};
    longint largest[2] = '{0, 0};
    for (int set = 0; set < 2; set++) begin
      for (int j = 0; j < SweepPoints; j++) begin
        ml_dump dump = first_dump_of(set * SweepPoints + j);
        if (dump == null) begin
          scoreboard.error($sformatf("dither sweep channel %0d made no dump", set * SweepPoints + j
                           ));
          return;
        end
        discriminator[set][j] = longint'(acc_i(dump, 0)) - longint'(acc_i(dump, 1));
      end
      for (int j = 0; j + 1 < SweepPoints; j++) begin
        step = discriminator[set][j+1] - discriminator[set][j];
        if (step != 0) nonzero[set]++;
        if (step > 0) rising[set]++;
        if (step < 0) falling[set]++;
        if ((step < 0 ? -step : step) > largest[set]) largest[set] = step < 0 ? -step : step;
      end
    end
    jump = largest[1];
    for (int j = 0; j < SweepPoints; j++)
    $display(
        "sweep %2d: fraction %h, E-L dither %0d: %0d, dither 0: %0d",
        j,
        sweep_fraction[j],
        DitherShift,
        discriminator[0][j],
        discriminator[1][j]
    );

    // Without dither the discriminator is a staircase of one whole-sample step
    if (nonzero[1] != 1 || jump == 0)
      scoreboard.error($sformatf("dither 0: %0d steps in one sample, expected one", nonzero[1]));
    // With dither it is monotonic, changes at nearly every point and has no large step
    if (rising[0] != 0 && falling[0] != 0)
      scoreboard.error("dither: early minus late not monotonic over the sweep");
    if (nonzero[0] < SweepPoints - 3)
      scoreboard.error($sformatf("dither: only %0d of %0d steps change", nonzero[0], SweepPoints - 1
                       ));
    if (largest[0] * 100 > jump * 35)
      scoreboard.error($sformatf(
                       "dither: step %0d against the whole-sample step %0d", largest[0], jump));
    step = discriminator[0][SweepPoints-1] - discriminator[0][0];
    if (step < 0) step = -step;
    if (step * 2 < jump || step * 10 > jump * 12)
      scoreboard.error($sformatf(
                       "dither: total change %0d against the whole-sample step %0d", step, jump));
  endfunction

  virtual task run();
    bit [7:0] samples[ML_BLOCK_SAMPLES];
    bit [7:0] own[ML_BLOCK_SAMPLES];
    ml_ctx replica = new();
    bit [31:0] args[3] = '{0, 0, 0};
    first_block = 32'h0000_FFF0;

    // C/A code of the sweep channels
    replica.lane[CTX_LANE_INIT0] = 32'h3FF;
    replica.lane[CTX_LANE_INIT1] = 32'h0A5;
    ml_cgen_model::init(replica, profiles[0], band, 0, args);
    for (int n = 0; n < 1023; n++) begin
      code[n] = ml_cgen_model::window_reference(replica, 0, 0);
      ml_cgen_model::gen_chip(replica, profiles[0]);
    end

    // Sweep of the code fraction over one sample, 12.2/256 chip around the signal
    for (int j = 0; j < SweepPoints; j++) begin
      sweep_fraction[j] = 32'(longint'(SignalFraction) - longint'(6.1 * 16777216.0) +
                              longint'(j * 12.2 / (SweepPoints - 1) * 16777216.0));
      aligned_channel(channels[j], ml_test_profiles::ProfileCa, DitherShift, sweep_fraction[j],
                      27'h3FF, 27'h0A5);
      aligned_channel(channels[SweepPoints+j], ml_test_profiles::ProfileCa, 0, sweep_fraction[j],
                      27'h3FF, 27'h0A5);
    end
    for (int c = 0; c < 2 * SweepPoints; c++) begin
      channels[c].ctx.set_corr(0, 128, 0, 1'b0);
      channels[c].ctx.set_corr(1, -128, 0, 1'b0);
      channels[c].ctx.set_corr(2, 0, 0, 1'b1);
    end

    // Full-scale channels on the square code
    aligned_channel(channels[FullScaleGated], ml_test_profiles::ProfileL5, 0, 32'd0, 27'd1, 27'd0);
    channels[FullScaleGated].ctx.set_corr(0, 0, 0, 1'b1);
    aligned_channel(channels[FullScalePoint], ml_test_profiles::ProfileL5, 0, 32'd0, 27'd1, 27'd0);
    shadow[FullScaleGated] = channels[FullScaleGated].ctx.copy();
    shadow[FullScalePoint] = channels[FullScalePoint].ctx.copy();

    for (int b = 0; b < MaxBlocks; b++) begin
      bit [31:0] block = first_block + b;
      bit all_dumped = 1'b1;
      for (int n = 0; n < ML_BLOCK_SAMPLES; n++)
      samples[n] = signal_sample(sample_count + longint'(n));
      sample_count += longint'(ML_BLOCK_SAMPLES);
      foreach (channels[c]) begin
        if (c >= FullScaleGated) begin
          full_scale_block(c, own);
          run_slot(channels[c], block, own);
        end else begin
          run_slot(channels[c], block, samples);
        end
        if (first_dump_of(c) == null) all_dumped = 1'b0;
      end
      if (all_dumped) break;
    end
    driver.finish();
    check_full_scale(FullScaleGated, 42);
    check_full_scale(FullScalePoint, 21);
    check_dither();
  endtask
endclass
