// Tests of ml_loop closed through the correlation-domain model
class ml_loop_tests;
  localparam real BlockSeconds = 512.0 / 20.46e6;
  ml_loop_rtl_processor proc;
  ml_loop_scenario scenario;
  int errors;
  string test_name;

  function new(ml_loop_rtl_processor p);
    proc = p;
    scenario = new(p);
    errors = 0;
  endfunction

  function void check(bit condition, string message);
    if (!condition) begin
      errors++;
      $display("error: %s", message);
    end
  endfunction

  // SETUP
  // The image is assembled from the source at the start of every test, into a
  // temporary file that is removed once read.
  task start(string tag);
    bit [31:0] image[$];
    bit [31:0] word;
    string path;
    int fd;
    if (!$value$plusargs("image=%s", path)) begin
      path = {"/tmp/ml_loop_", tag, $sformatf("_%0d.hex", $urandom)};
      check($system({"python3 scripts/ml_loop_asm.py sw/loop/ml_loop.s -o ", path}) == 0,
            "assembler failed");
    end
    fd = $fopen(path, "r");
    check(fd != 0, {"no image ", path});
    if (fd != 0) begin
      while ($fscanf(fd, "%h", word) == 1) image.push_back(word);
      $fclose(fd);
    end
    if (!$test$plusargs("image=")) void'($system({"rm -f ", path}));
    check(image.size() > 16, "image too short");
    proc.load_program(image);
    scenario.setup_globals();
    proc.run_processor();
  endtask

  task add(ml_loop_corr_channel c, int routine, int param_set, int flags, real carrier_hz,
           real dll_bandwidth, real code_error, real phase_error, ml_loop_stats s);
    proc.generation_event(c.band, c.channel, c.generation);
    scenario.add_channel(c, routine, param_set, flags, carrier_hz, dll_bandwidth, code_error,
                         phase_error, s);
  endtask

  task finish_checks();
    proc.check_counters();
    foreach (scenario.channels[i])
      proc.check_ram(ml_loop_firmware::address(
                     scenario.channels[i].band, scenario.channels[i].channel, 0), 16);
  endtask

  function real costas_theory(real bandwidth, real cn0, real dump_s, ml_loop_motion m, real t0,
                              real t1);
    return 57.29578 * $sqrt(
        ml_loop_theory::thermal_jitter(
            bandwidth, cn0 - 0.2451, dump_s
        ) + ml_loop_theory::dynamic_mean_square(
            m, bandwidth, t0, t1
        )
    );
  endfunction

  // USE CASE 2
  // CL held through the acceleration and jerk. The CL arm has half of the
  // power, and the wipe-off loses 0.245 dB.
  task test_dynamics(real cn0, real seconds);
    ml_loop_corr_channel c = new(ML_BAND_L2, 5, SIGNAL_L2C);
    ml_loop_stats s = new(1.0, 1.0);
    real dyn, thermal, theory;
    c.motion   = ml_loop_motion::swing(1500.0, 29.8, 9.6, 2.0, seconds + 1.0, 0.5);
    c.dump_ms  = 10;
    c.cn0_dbhz = cn0;
    set_standard_layout(c, 128, 26);
    add(c, ml_loop_firmware::RoutinePll, ml_loop_firmware::SetCl, ml_loop_firmware::ModeSoft,
        1500.0, 1.0, 0.05, 0.02, s);
    scenario.run_until(scenario.block * BlockSeconds + seconds);
    dyn = ml_loop_theory::dynamic_mean_square(c.motion, 8.0, 1.0, seconds);
    thermal = ml_loop_theory::thermal_jitter(8.0, cn0 - 3.0103 - 0.2451, 0.010);
    theory = 57.29578 * $sqrt(thermal + dyn);
    $display(
        "uc2 %.1f dB-Hz %.0f s: %0d dumps, rms %.2f deg, theory %.2f deg (thermal %.2f, dynamic %.2f), ratio %.3f, slips %0d, max error %.1f deg, code rms %.4f chip",
        cn0, seconds, s.dumps, s.rms_degrees(), theory, 57.29578 * $sqrt(thermal), 57.29578 * $sqrt
        (dyn), s.rms_degrees() / theory, s.slips, 360.0 * s.max_error, s.code_rms());
    check(s.slips == 0, "cycle slip");
    check(s.rms_degrees() <= 1.2 * theory && s.rms_degrees() >= 0.8 * theory,
          "RMS phase error not within 20% of theory");
  endtask

  // NOISE BANDWIDTH OF THE CL LOOP
  // Without noise, a phase step at a dump epoch gives the closed-loop impulse
  // response as the change of the truth less the change of the phase error, and
  // BL is its sum of squares over 2 T. A run with noise gives BL again from the
  // phase error variance at a known C/N0, with a spread of about 8 % in 20 s.
  task test_bandwidth(real noise_seconds);
    localparam real Step = 0.05;  // cycles
    localparam int PeriodSamples = 204600;
    ml_loop_corr_channel c = new(ML_BAND_L2, 5, SIGNAL_L2C);
    ml_loop_stats s = new(1.0, 1.0);
    ml_loop_dump d;
    real previous = 0.0, previous_truth = 0.0, sum = 0.0, response;
    real step_bandwidth, noise_bandwidth, cn0, variance;
    longint start, step_sample;
    int first = 0, count = 0;
    c.motion   = new(0.0, 1500.0, 0.0);
    c.dump_ms  = 10;
    c.cn0_dbhz = 45.0;
    c.noise_on = 1'b0;
    set_standard_layout(c, 128, 26);
    add(c, ml_loop_firmware::RoutinePll, ml_loop_firmware::SetCl, ml_loop_firmware::ModeSoft,
        1500.0, 1.0, 0.05, 0.02, s);
    scenario.keep_history = 1'b1;
    scenario.run_until(3.0);

    // Step two samples before the next epoch, so that the integration starting
    // there is the first to hold it.
    d = scenario.dump_history[$];
    start = longint'(d.block) * ML_BLOCK_SAMPLES + d.position;
    step_sample = start + PeriodSamples - 2;
    c.motion.add_phase_step(real'(step_sample) / 20.46e6, Step);
    first = scenario.dump_history.size();
    previous = d.phase_error;
    scenario.run_until(real'(step_sample) / 20.46e6 + 4.0);
    for (int k = first; k < scenario.dump_history.size(); k++) begin
      real e = scenario.dump_history[k].phase_error;
      real truth = (start > step_sample) ? Step : 0.0;
      response = (truth - previous_truth) - (e - previous);
      sum += response * response;
      previous = e;
      previous_truth = truth;
      start = longint'(scenario.dump_history[k].block) * ML_BLOCK_SAMPLES +
          scenario.dump_history[k].position;
      count++;
    end
    step_bandwidth = sum / (Step * Step) / (2.0 * 0.010);
    $display("bandwidth: step response over %0d dumps, last error %.2e cycle, BL %.3f Hz",
             count, previous, step_bandwidth);
    check(count >= 390, "too few dumps after the step");
    check(step_bandwidth >= 0.95 * 8.0 && step_bandwidth <= 1.05 * 8.0,
          "noise bandwidth from the step response not within 5% of 8 Hz");

    // Noise only, after the step has settled
    if (noise_seconds > 0.0) begin
      ml_loop_stats n = new(real'(step_sample) / 20.46e6 + 5.0, 1.0);
      scenario.stats[0] = n;
      scenario.keep_history = 1'b0;
      c.noise_on = 1'b1;
      scenario.run_until(real'(step_sample) / 20.46e6 + 5.0 + noise_seconds);
      cn0 = $pow(10.0, (c.cn0_dbhz - 3.0103 - 0.2451) / 10.0);
      variance = $pow(n.rms_degrees() / 57.29578, 2.0);
      noise_bandwidth = variance * cn0 / (1.0 + 1.0 / (2.0 * 0.010 * cn0));
      $display("bandwidth: noise run %0d dumps, rms %.3f deg, slips %0d, BL %.3f Hz", n.dumps,
               n.rms_degrees(), n.slips, noise_bandwidth);
      check(n.slips == 0, "cycle slip in the noise run");
      check(noise_bandwidth >= 0.8 * 8.0 && noise_bandwidth <= 1.2 * 8.0,
            "noise bandwidth from the phase error variance not within 20% of 8 Hz");
    end
  endtask

  // Costas on C/A with the carrier crossing zero Doppler
  task test_zero_doppler();
    ml_loop_corr_channel c = new(ML_BAND_L1, 2, SIGNAL_CA);
    ml_loop_stats s = new(2.5, 0.5);
    real theory;
    real start_hz = -90.0;
    real accel = 29.8;
    void'($value$plusargs("start_hz=%f", start_hz));
    void'($value$plusargs("accel=%f", accel));
    c.motion   = ml_loop_motion::ramp(start_hz, accel);
    c.dump_ms  = 1;
    c.cn0_dbhz = 40.0;
    void'($value$plusargs("cn0=%f", c.cn0_dbhz));
    set_standard_layout(c, 128, 26);
    add(c, ml_loop_firmware::RoutineCostas, ml_loop_firmware::SetCa, ml_loop_firmware::ModeSoft,
        start_hz, 1.0, 0.0, 0.01, s);
    scenario.run_until(4.5);
    theory = costas_theory(10.0, c.cn0_dbhz, 0.001, c.motion, 2.5, 4.5);
    $display("zero Doppler: %0d dumps, rms %.2f deg, theory %.2f deg, slips %0d", s.dumps,
             s.rms_degrees(), theory, s.slips);
    check(s.slips == 0, "cycle slip through zero Doppler");
    check(s.rms_degrees() <= 1.2 * theory && s.rms_degrees() >= 0.8 * theory,
          "RMS phase error not within 20% of theory");
  endtask

  // First-order code loop at 0.1 Hz: the code error decays with 1 / (4 BL)
  task test_code_loop(bit gated);
    ml_loop_corr_channel c = new(ML_BAND_L2, 7, SIGNAL_L2C);
    ml_loop_stats s = new(1.0, 1.0);
    ml_loop_dump dumps[$];
    real early = 0.0, late = 0.0, tau;
    int n_early = 0, n_late = 0;
    c.motion   = new(0.0, 800.0, 0.0);
    c.dump_ms  = 10;
    c.cn0_dbhz = 45.0;
    set_standard_layout(c, 128, 52);
    add(c, ml_loop_firmware::RoutinePll, ml_loop_firmware::SetCl,
        gated ? ml_loop_firmware::ModeGated : 0, 800.0, 0.1, 0.1, 0.0, s);
    scenario.keep_history = 1'b1;
    scenario.run_until(6.0);
    foreach (scenario.dump_history[i]) begin
      real t = scenario.dump_history[i].block * BlockSeconds;
      if (t > 0.9 && t < 1.1) begin
        early += scenario.dump_history[i].code_error;
        n_early++;
      end
      if (t > 4.9 && t < 5.1) begin
        late += scenario.dump_history[i].code_error;
        n_late++;
      end
    end
    early /= n_early;
    late /= n_late;
    tau = 4.0 / $ln(early / late);
    $display(
        "code loop 0.1 Hz %s: error %.4f chip at 1 s, %.4f chip at 5 s, time constant %.2f s, theory 2.50 s",
        gated ? "gated" : "early-late", early, late, tau);
    check(tau > 2.0 && tau < 3.0, "code loop time constant not within 20% of 1 / (4 BL)");
    scenario.keep_history = 1'b0;
  endtask

  // FLL pull-in on the Q5 pilot from 300 Hz
  task test_pull_in();
    ml_loop_corr_channel c = new(ML_BAND_L5, 4, SIGNAL_L5);
    ml_loop_stats s = new(0.8, 1.0);
    bit [31:0] word;
    real freq_error;
    s.phase_offset = 0.25;
    c.motion = new(0.0, -1200.0, 0.0);
    c.dump_ms = 1;
    c.cn0_dbhz = 42.0;
    set_standard_layout(c, 128, 26);
    add(c, ml_loop_firmware::RoutinePll, ml_loop_firmware::SetPilotPullIn,
        ml_loop_firmware::ModeDataQ, -1500.0, 2.0, 0.0, 0.3, s);
    scenario.keep_history = 1'b1;
    scenario.run_until(0.4);
    freq_error = scenario.dump_history[$].freq_error;
    scenario.run_until(1.2);
    proc.read_ram(ml_loop_firmware::address(c.band, c.channel, ml_loop_firmware::WordCn0), word);
    $display(
        "pull-in from 300 Hz: frequency error %.2f Hz after 0.4 s, rms %.2f deg, slips %0d, flags %02x",
        freq_error, s.rms_degrees(), s.slips, word[23:16]);
    check(freq_error < 5.0 && freq_error > -5.0, "FLL left more than 5 Hz");
    check(s.slips == 0, "cycle slip after pull-in");
    check(s.rms_degrees() < 15.0, "phase error after pull-in above 15 degrees RMS");
    check((word[23:16] & ml_loop_firmware::FlagPhase) != 0, "no phase lock after pull-in");
    scenario.keep_history = 1'b0;
  endtask

  // DETECTORS AGAINST REAL ARITHMETIC
  // The same estimators in real arithmetic on the same dumps
  task test_detectors();
    ml_loop_corr_channel c[2];
    ml_loop_stats s[2];
    real power[2], noise[2], nbd[2], dump_s[2];
    int shift[2];
    real worst_cn0 = 0.0;
    real truth_sum[2] = '{0.0, 0.0};
    real truth_square[2] = '{0.0, 0.0};
    int truth_count = 0;
    int flag_errors = 0;
    c[0] = new(ML_BAND_L1, 0, SIGNAL_CA);
    c[1] = new(ML_BAND_L2, 1, SIGNAL_L2C);
    c[0].motion = new(0.0, 2100.0, 0.0);
    c[1].motion = new(0.0, -900.0, 0.0);
    c[0].dump_ms = 1;
    c[1].dump_ms = 10;
    c[0].cn0_dbhz = 40.0;
    c[1].cn0_dbhz = 33.0;
    dump_s = '{0.001, 0.010};
    shift = '{6, 4};
    foreach (c[i]) begin
      s[i] = new(0.3, (i == 0) ? 0.5 : 1.0);
      set_standard_layout(c[i], 128, 26);
      power[i] = 0.0;
      noise[i] = 0.0;
      nbd[i]   = 0.0;
    end
    add(c[0], ml_loop_firmware::RoutineCostas, ml_loop_firmware::SetCa, ml_loop_firmware::ModeSoft,
        2100.0, 1.0, 0.0, 0.0, s[0]);
    add(c[1], ml_loop_firmware::RoutinePll, ml_loop_firmware::SetCl, ml_loop_firmware::ModeSoft,
        -900.0, 1.0, 0.0, 0.0, s[1]);
    scenario.keep_history = 1'b1;
    for (int step = 1; step <= 20; step++) begin
      scenario.run_until(0.1 * step);
      foreach (scenario.dump_history[k]) begin
        ml_loop_dump d = scenario.dump_history[k];
        int i = (d.band == ML_BAND_L1) ? 0 : 1;
        real pi = dump_corr_i(d.record, CorrPrompt), pq = dump_corr_q(d.record, CorrPrompt);
        real ni = dump_corr_i(d.record, CorrNoise), nq = dump_corr_q(d.record, CorrNoise);
        power[i] += ((pi * pi + pq * pq) / 32.0 - power[i]) / (2.0 ** shift[i]);
        noise[i] += ((ni * ni + nq * nq) / 32.0 - noise[i]) / (2.0 ** shift[i]);
        nbd[i] += ((pi * pi - pq * pq) / 32.0 - nbd[i]) / (2.0 ** shift[i]);
      end
      scenario.dump_history.delete();
      scenario.history.delete();
      foreach (c[i]) begin
        bit [31:0] word;
        real ratio = (power[i] - noise[i]) / noise[i];
        real cn0_real = 10.0 * $log10(ratio / dump_s[i]);
        real cn0_program;
        real pld = nbd[i] / power[i];
        real truth = c[i].cn0_dbhz - 0.2451 - ((i == 1) ? 3.0103 : 0.0);
        proc.read_ram(ml_loop_firmware::address(c[i].band, c[i].channel, ml_loop_firmware::WordCn0),
                      word);
        cn0_program = real'(word[15:0]) / 256.0;
        if (step >= 10) begin
          if ((cn0_program - cn0_real > worst_cn0) || (cn0_real - cn0_program > worst_cn0))
            worst_cn0 = (cn0_program > cn0_real) ? cn0_program - cn0_real : cn0_real - cn0_program;
          truth_sum[i] += cn0_program - truth;
          truth_square[i] += (cn0_program - truth) ** 2;
          if (i == 1) truth_count++;
          if ((pld > 0.51 && (word[16] == 1'b0)) || (pld < 0.49 && (word[16] == 1'b1)))
            flag_errors++;
        end
        if (step % 5 == 0)
          $display(
              "detectors %s at %.1f s: C/N0 program %.2f real %.2f truth %.2f dB-Hz, PLD real %.3f, flags %02x",
              (i == 0) ? "C/A" : "CL",
              0.1 * step,
              cn0_program,
              cn0_real,
              truth,
              pld,
              word[23:16]
          );
      end
    end
    foreach (c[i]) begin
      real mean = truth_sum[i] / truth_count;
      $display("detectors %s: C/N0 estimate minus truth %.2f dB mean, %.2f dB RMS",
               (i == 0) ? "C/A" : "CL", mean, $sqrt(truth_square[i] / truth_count));
      check(mean < 1.0 && mean > -1.0, "mean C/N0 estimate 1 dB or more from the truth");
    end
    $display("detectors: worst C/N0 difference to real arithmetic %.3f dB, flag errors %0d",
             worst_cn0, flag_errors);
    check(worst_cn0 < 0.1, "C/N0 differs from real arithmetic by 0.1 dB or more");
    check(flag_errors == 0, "phase lock flag disagrees with real arithmetic");
    scenario.keep_history = 1'b0;
  endtask

  // CROSS-CORRELATION
  // Channel 1 starts on the cross-correlation line of the strong channel 0, a
  // whole kHz away. Channel 2 is a true weak signal and must not be flagged.
  task test_xcorr();
    ml_loop_corr_channel c[3];
    ml_loop_stats s[3];
    bit [31:0] word[3];
    int flagged[3] = '{0, 0, 0};
    real worst_hz = 0.0;
    int flags = ml_loop_firmware::ModeSoft | ml_loop_firmware::ModeXcorrCheck;
    real strong_hz = 1234.0;
    for (int i = 0; i < 3; i++) begin
      c[i] = new(ML_BAND_L1, i, SIGNAL_CA);
      c[i].dump_ms = 1;
      set_standard_layout(c[i], 128, 26);
      s[i] = new(0.2, 0.5);
    end
    c[0].motion = new(0.0, strong_hz, 0.0);
    c[0].cn0_dbhz = 51.0;
    c[1].motion = new(0.0, strong_hz + 2470.0, 0.0);
    c[1].cn0_dbhz = 30.0;
    c[1].cross_ratio_db = 21.0;
    c[1].cross_offset_hz = -1470.0;
    for (int lag = 0; lag < 64; lag++)
      if (c[1].cross_value(lag) > 0.05 || c[1].cross_value(lag) < -0.05) begin
        c[1].cross_lag = lag + 0.3;
        break;
      end
    c[2].motion   = new(0.0, strong_hz - 1710.0, 0.0);
    c[2].cn0_dbhz = 31.0;
    add(c[0], ml_loop_firmware::RoutineCostas, ml_loop_firmware::SetCa, flags, strong_hz, 1.0, 0.0,
        0.0, s[0]);
    add(c[1], ml_loop_firmware::RoutineCostas, ml_loop_firmware::SetCa, flags, strong_hz + 1000.0,
        1.0, 0.0, 0.0, s[1]);
    add(c[2], ml_loop_firmware::RoutineCostas, ml_loop_firmware::SetCa, flags, strong_hz - 1710.0,
        1.0, 0.0, 0.0, s[2]);
    scenario.run_until(0.5);

    // The flags of the latest dump, every 10 ms over the last 0.5 s, and the
    // pulled channel's distance from the line in frequency
    for (int step = 0; step < 50; step++) begin
      real distance;
      scenario.run_until(0.5 + 0.01 * (step + 1));
      for (int i = 0; i < 3; i++) begin
        word[i] = channel_word(c[i], ml_loop_firmware::WordCn0);
        if ((word[i][23:16] & ml_loop_firmware::FlagXcorr) != 0) flagged[i]++;
      end
      distance = real'($signed(channel_word(c[1], ml_loop_firmware::WordXfreq)) -
                        $signed(channel_word(c[0], ml_loop_firmware::WordXfreq))) / 2097.152 - 1000.0;
      if ((distance < 0 ? -distance : distance) > worst_hz)
        worst_hz = (distance < 0 ? -distance : distance);
    end
    for (int i = 0; i < 3; i++)
      $display("xcorr channel %0d: C/N0 %.2f dB-Hz, flags %02x, flagged at %0d of 50 samples", i,
               real'(word[i][15:0]) / 256.0, word[i][23:16], flagged[i]);
    $display("xcorr: pulled channel at most %.2f Hz from the line, tolerance 5 Hz, margin %.2f dB",
             worst_hz, real'(word[0][15:0]) / 256.0 - real'(word[1][15:0]) / 256.0 - 15.0);
    check(flagged[1] == 50, "pulled channel not flagged at every sample");
    check(flagged[0] == 0, "strong channel flagged");
    check(flagged[2] == 0, "true weak channel flagged");
  endtask

  // REFUSALS
  // Each receiver is not ready for a stretch of dumps, and the model sees the
  // same readiness. The first word of a stretch waits in its slot, later ones
  // are refused, and refused work is done again at the channel's next dump.
  task test_refusals();
    ml_loop_corr_channel c = new(ML_BAND_L5, 9, SIGNAL_L5);
    ml_loop_stats s = new(0.3, 1.0);
    bit [31:0] value;
    int jobs_before;
    int refused_before_loss;
    c.motion   = new(0.0, 500.0, 0.0);
    c.dump_ms  = 1;
    c.cn0_dbhz = 44.0;
    set_standard_layout(c, 128, 26);
    add(c, ml_loop_firmware::RoutinePll, ml_loop_firmware::SetCa,
        ml_loop_firmware::ModeSoft | ml_loop_firmware::ModeDataQ, 500.0, 1.0, 0.0, 0.0, s);
    scenario.run_until(0.1);

    proc.cmd_ready[ML_BAND_L5] = 1'b0;
    scenario.run_until(0.105);
    proc.cmd_ready[ML_BAND_L5] = 1'b1;
    proc.soft_ready = 1'b0;
    scenario.run_until(0.110);
    proc.soft_ready   = 1'b1;
    proc.record_ready = 1'b0;
    scenario.run_until(0.200);
    proc.record_ready = 1'b1;
    scenario.run_until(0.202);

    // Signal lost: the job becomes wanted, is accepted into its slot and
    // waits there until the port is ready, so it is never refused.
    c.cn0_dbhz = 0.0;
    proc.job_ready = 1'b0;
    refused_before_loss = proc.model.refusals;
    scenario.run_until(1.2);
    jobs_before = proc.model.refusals;
    check(proc.vif.loop_job_valid === 1'b1, "no job waiting at the port that is not ready");
    proc.job_ready = 1'b1;
    scenario.keep_history = 1'b1;
    scenario.run_until(1.21);
    begin
      int jobs = 0;
      foreach (scenario.history[i]) jobs += scenario.history[i].jobs.size();
      $display("refusals: %0d refused in all, %0d jobs after the port became ready",
               proc.model.refusals, jobs);
      check(jobs == 1, "the wanted job was not posted exactly once when the port became ready");
    end
    proc.reg_read(REG_LOOP_REFUSALS, value);
    $display("refusals: LOOP_REFUSALS %0d, %0d of them while the job was wanted", value,
             jobs_before - refused_before_loss);
    check(jobs_before == refused_before_loss, "a job was refused while the first one waited");
    scenario.keep_history = 1'b0;
  endtask

  // 72 DUMPS IN ONE BLOCK
  // Every engine emits one dump a slot for its 24 channels, and the three bands
  // deliver beats in the same cycles. Each NCO update must be accepted before the
  // channel's slot in the pass over the effective block. In the L1C run every L1
  // channel is an L1C channel on a side peak with the scan bit, which the program
  // must clear, and a side-peak count of 1, and every band dumps at 10 ms. The
  // models leave the code where it is, so the routines of the first two bursts
  // move the code and send a status record, and the third holds the move back
  // while its sign check waits.
  // The channels start on Costas with an overlay epoch of 0 in X3, so the second
  // burst runs the FLL, the move and the change to the PLL in one routine. They
  // also want an acquisition job that the port refuses, which takes the job path
  // at every dump.
  task test_burst(bit l1c = 1'b0);
    ml_loop_corr_channel c[ML_BANDS][ML_CHANNELS];
    ml_loop_stats s;
    ml_loop_dump pending[ML_BANDS][ML_CHANNELS];
    ml_loop_outputs expected[ML_BANDS][ML_CHANNELS];
    longint worst = 0;
    longint budget = 8 * ML_BLOCK_CYCLES - 552;
    bit [31:0] value;
    int bursts = 3;
    int soft_total = 0;
    int longest[ML_BANDS] = '{0, 0, 0};  // model cycles of each band's routines
    string label;
    int moves = 0;
    proc.check_cycles = 1'b0;
    if (l1c) begin
      scenario.setup_l1c();
      proc.write_ram(ml_loop_firmware::L1cBase, 32'd1);
      proc.job_ready = 1'b0;
      proc.ready.job = 1'b0;
      proc.drive_ready();
    end
    for (int b = 0; b < ML_BANDS; b++)
      for (int k = 0; k < ML_CHANNELS; k++) begin
        ml_loop_signal_e kind = (b == 0) ? (l1c ? SIGNAL_L1C : SIGNAL_CA) :
            ((b == 1) ? SIGNAL_L2C : SIGNAL_L5);
        int flags = ml_loop_firmware::ModeSoft | ((b != 2) ? ml_loop_firmware::ModeXcorrCheck : 0) |
            ((l1c && b == 0) ? ml_loop_firmware::ModeJobWanted : 0);
        int routine = (b == 0) ? (l1c ? ml_loop_firmware::RoutineL1cCostas :
                                        ml_loop_firmware::RoutineCostas) :
            (b == 1) ? ml_loop_firmware::RoutineL2Detect : ml_loop_firmware::RoutinePll;
        int param_set = !l1c ? ml_loop_firmware::SetCa :
            ((b == 0) ? ml_loop_firmware::SetL1c : ml_loop_firmware::SetCl);
        c[b][k] = new(b, k, kind);
        c[b][k].motion = new(0.0, -3000.0 + 250.0 * k + 37.0 * b, 0.0);
        c[b][k].dump_ms = l1c ? 10 : 1;
        c[b][k].cn0_dbhz = 38.0 + 0.25 * k;
        if (b == 1) set_detect_layout(c[b][k]);
        else if (kind == SIGNAL_L1C) set_l1c_layout(c[b][k]);
        else set_standard_layout(c[b][k], 128, 26);
        s = new(0.0, 1.0);
        add(c[b][k], routine, param_set, flags, -3000.0 + 250.0 * k + 37.0 * b, 1.0,
            (kind == SIGNAL_L1C) ? 0.5 : 0.0, 0.0, s);
        if (kind == SIGNAL_L1C)
          for (int i = 0; i < 4; i++)
            proc.write_ram(ml_loop_firmware::extension(b, k, i),
                           (i == ml_loop_firmware::ExtensionOverlay) ? 32'h8000_0000 : 32'd0);
      end
    for (int burst = 0; burst < bursts; burst++) begin
      ml_loop_dump dumps[$];
      longint start_cycle;
      // Run the models to the block of the next epochs
      do begin
        for (int b = 0; b < ML_BANDS; b++)
        for (int k = 0; k < ML_CHANNELS; k++) c[b][k].run_block(scenario.block, dumps);
        scenario.block++;
      end while (dumps.size() == 0);
      check(dumps.size() == ML_BANDS * ML_CHANNELS, $sformatf("burst of %0d dumps", dumps.size()));
      foreach (dumps[i]) pending[dumps[i].band][dumps[i].channel] = dumps[i];

      // Expected outputs, one routine a dump
      proc.clear_seen();
      for (int k = 0; k < ML_CHANNELS; k++)
      for (int b = 0; b < ML_BANDS; b++) begin
        expected[b][k] = proc.model.run(pending[b][k].record, proc.ready);
        if (expected[b][k].cycles > longest[b]) longest[b] = expected[b][k].cycles;
      end

      // Slot k of every band ends with its dump
      start_cycle = proc.cycle;
      for (int k = 0; k < ML_CHANNELS; k++) begin
        repeat (548) @(negedge proc.vif.clk);
        for (int j = 0; j < ML_RECORD_BEATS; j++) begin
          @(negedge proc.vif.clk);
          proc.vif.dump_valid = 3'b111;
          proc.vif.dump_beat  = {2'(j), 2'(j), 2'(j)};
          for (int b = 0; b < ML_BANDS; b++)
          proc.vif.dump_data[128*b+:128] = pending[b][k].record[128*j+:128];
        end
        @(negedge proc.vif.clk);
        proc.vif.dump_valid = '0;
      end
      proc.wait_idle(proc.model.dispatches);
      repeat (8) @(negedge proc.vif.clk);

      // Commands in slot order on each band, on time
      for (int b = 0; b < ML_BANDS; b++) begin
        check(proc.cmds_seen[b].size() == ML_CHANNELS, $sformatf(
              "band %0d: %0d commands in the burst", b, proc.cmds_seen[b].size()));
        for (int k = 0; k < ML_CHANNELS && k < proc.cmds_seen[b].size(); k++) begin
          longint latency = proc.cmd_cycles[b][k] - start_cycle - 552 * (k + 1);
          check(proc.cmds_seen[b][k] == expected[b][k].cmds[0], $sformatf(
                "band %0d channel %0d: command %h, expected %h",
                b,
                k,
                proc.cmds_seen[b][k],
                expected[b][k].cmds[0]
                ));
          if (latency > worst) worst = latency;
          check(latency <= budget, $sformatf(
                "band %0d channel %0d: update %0d cycles after its dump", b, k, latency));
        end
      end
      begin
        int expected_softs = 0;
        for (int b = 0; b < ML_BANDS; b++)
          for (int k = 0; k < ML_CHANNELS; k++) expected_softs += expected[b][k].softs.size();
        soft_total += proc.softs_seen.size();
        check(proc.softs_seen.size() == expected_softs, $sformatf(
              "%0d soft values in the burst, the model gave %0d", proc.softs_seen.size(),
              expected_softs));
      end
      foreach (proc.softs_seen[i]) begin
        int b = int'(proc.softs_seen[i][SOFT_BAND_LSB+:2]);
        int k = int'(proc.softs_seen[i][SOFT_CHANNEL_LSB+:5]);
        bit found = 1'b0;
        if (b < ML_BANDS)
          foreach (expected[b][k].softs[j]) found |= proc.softs_seen[i] == expected[b][k].softs[j];
        check(found, $sformatf("soft value %h not expected", proc.softs_seen[i]));
      end

      // Apply the updates and run on
      for (int b = 0; b < ML_BANDS; b++)
      for (int k = 0; k < ML_CHANNELS && k < proc.cmds_seen[b].size(); k++) begin
        bit [CMD_BITS-1:0] w = proc.cmds_seen[b][k];
        if (w[CMD_DATA_LSB+16+:2] != 0) moves++;
        c[b][k].nco_update(int'(w[31:0]), w[63:32], w[CMD_DATA_LSB+:16]);
      end
    end
    proc.reg_read(REG_LOOP_MAX_CYCLES, value);
    proc.max_rtl_cycles = int'(value);
    check(value <= LOOP_LIMIT_RESET, "a routine of the burst took more than 1,200 cycles");
    proc.reg_read(REG_LOOP_MAILBOX_DROPS, value);
    check(value == 0, "mailbox drops in the burst");
    $display(
        "burst: %0d dumps in %0d bursts, worst update %0d cycles after its dump, budget %0d, longest routine %0d cycles (model %0d)",
        bursts * 72, bursts, worst, budget, proc.max_rtl_cycles, proc.model.max_cycles);
    label = l1c ? "L1C Costas with the FLL, a code move, a refused job, a record and the change" :
        "Costas with the scan";
    $display("burst: longest routine in the model %0d cycles on L1 (%s), %0d on L2 (L2 detect with the scan), %0d on L5 (PLL)",
             longest[0], label, longest[1], longest[2]);
    if (l1c) begin
      int switched = 0;
      int scanning = 0;
      for (int k = 0; k < ML_CHANNELS; k++) begin
        if (routine_of(c[0][k]) != ml_loop_firmware::RoutineL1cCostas) switched++;
        if ((channel_word(c[0][k], ml_loop_firmware::WordMode) &
             ml_loop_firmware::ModeXcorrCheck) != 0)
          scanning++;
      end
      $display("burst: %0d code moves on L1, %0d channels on the PLL, %0d with the scan bit",
               moves, switched, scanning);
      check(scanning == 0, "L1C channels keep the scan bit");
      check(moves == 2 * ML_CHANNELS, "not one code move for each L1C routine of two bursts");
      check(switched == ML_CHANNELS, "L1C channels still on Costas");
    end
    check(proc.irq_count[LOOP_IRQ_DROP] == 0, "drop interrupt in the burst");
    check(soft_total > 0, "no soft value in any burst");
  endtask

  // L2 DETECT PROFILE
  // CM on the data arm and C/A on every chip of the pilot arm, probed by correlator 5
  function void set_detect_layout(ml_loop_corr_channel c);
    set_cm_layout(c, 26);
    c.arm_duty[ML_ARM_PILOT] = 1.0;
    c.arm_amplitude[ML_ARM_PILOT] = 0.0;
  endfunction

  // Power of correlator k as the program passes it: scaled as the soft value is,
  // squared, over 2^8 on the data arm or 2^9 on the pilot arm, held at 16 bits
  static function int arm_power(bit [ML_RECORD_BITS-1:0] record, int k, int scale, int shift,
                                int power_shift);
    longint sum = 0;
    for (int part = 0; part < 2; part++) begin
      longint v = longint'($signed(record[DUMP_CORR_LSB+DUMP_CORR_STRIDE*k+ML_ACC_BITS*part+:
                                          ML_ACC_BITS]));
      v = v >>> scale;
      v = (v > 131071) ? 131071 : ((v < -131071) ? -131071 : v);
      v = v >>> shift;
      v = (v > 32767) ? 32767 : ((v < -32767) ? -32767 : v);
      sum += v * v;
    end
    sum = sum >> power_shift;
    return (sum > 65535) ? 65535 : int'(sum);
  endfunction

  // A channel tracks CM with Costas in the detect profile and passes the prompt
  // powers of both arms. The satellite then sends C/A instead of L2C, which only
  // the pilot arm sees. Each power must be the one of its dump, the two of a dump
  // must be further apart than the symbol path stays busy, and the sums must
  // decide L2C before the switch and C/A after it by the symbol path's rule. The
  // soft port is then not ready for 5 ms. The data power of the first dump waits
  // in its slot and leaves ahead of the powers of the first dump after the
  // stretch, and every dump of the stretch costs one refusal.
  task test_l2_detect();
    localparam int SymbolBusy = 12;  // soft_ready low after a power that ends a window
    ml_loop_corr_channel c = new(ML_BAND_L2, 7, SIGNAL_L2C);
    ml_loop_stats s = new(0.05, 0.5);
    ml_loop_firmware::loop_settings_t settings = ml_loop_firmware::ca_settings();
    real switch_s = 0.2;
    longint sums[2][2] = '{default: 0};  // before and after the switch, data and pilot
    int dumps[2] = '{0, 0};
    int checked = 0, refusals_before, first_refused, refused_dumps;
    bit locked;
    c.motion = new(0.0, 1800.0, 0.0);
    c.dump_ms = 1;
    c.cn0_dbhz = 45.0;
    set_detect_layout(c);
    add(c, ml_loop_firmware::RoutineL2Detect, ml_loop_firmware::SetCa, ml_loop_firmware::ModeSoft,
        1800.0, 1.0, 0.0, 0.0, s);
    scenario.keep_history = 1'b1;
    scenario.run_until(switch_s);
    locked = (channel_word(c, ml_loop_firmware::WordCn0) >> 16 & ml_loop_firmware::FlagPhase) != 0;

    // C/A on every chip with the power of both L2C components
    c.arm_amplitude[ML_ARM_DATA] = 0.0;
    c.arm_amplitude[ML_ARM_PILOT] = 1.0;
    scenario.run_until(switch_s + 0.05);
    refusals_before = proc.model.refusals;
    first_refused = scenario.history.size();
    proc.soft_ready = 1'b0;
    scenario.run_until(switch_s + 0.055);
    proc.soft_ready = 1'b1;
    refused_dumps = scenario.history.size() - first_refused;
    scenario.run_until(switch_s + 0.06);
    scenario.keep_history = 1'b0;

    foreach (scenario.history[i]) begin
      ml_loop_dump d = scenario.dump_history[i];
      ml_loop_outputs out = scenario.history[i];
      real t = real'(d.block) * BlockSeconds;
      bit refused = i >= first_refused && i < first_refused + refused_dumps;
      int held = (refused_dumps > 0 && i == first_refused + refused_dumps) ? 1 : 0;
      int side;
      if (d.record[DUMP_STARTED_BIT] || refused) begin
        check(out.softs.size() == 0, $sformatf("block %0d: %0d soft values from a first or refused dump",
                                               d.block, out.softs.size()));
        continue;
      end
      check(out.softs.size() == 2 + held, $sformatf("block %0d: %0d soft values", d.block,
                                                    out.softs.size()));
      if (out.softs.size() != 2 + held) continue;
      if (held) begin
        ml_loop_dump first = scenario.dump_history[first_refused];
        int expected = arm_power(first.record, 4, settings.scale, settings.soft_shift, 8);
        check(out.softs[0][SOFT_KIND_LSB+:2] == SOFT_KIND_DATA_POWER &&
              out.softs[0][SOFT_EPOCH_LSB+:16] == first.record[DUMP_EPOCH_LSB+:16] &&
              out.softs[0][SOFT_VALUE_LSB+:16] == 16'(expected), $sformatf(
              "block %0d: waiting soft value %h, expected the data power %0d of block %0d",
              d.block, out.softs[0], expected, first.block));
      end
      for (int k = 0; k < 2; k++) begin
        bit [1:0] kind = (k == 0) ? SOFT_KIND_DATA_POWER : SOFT_KIND_PILOT_POWER;
        int expected = arm_power(d.record, 4 + k, settings.scale, settings.soft_shift, 8 + k);
        check(out.softs[held+k][SOFT_KIND_LSB+:2] == kind &&
              out.softs[held+k][SOFT_VALUE_LSB+:16] == 16'(expected), $sformatf(
              "block %0d: soft value %0d is %h, expected kind %0d power %0d", d.block, k,
              out.softs[held+k], kind, expected));
      end
      checked++;
      if (t > 0.05 && t < switch_s) side = 0;
      else if (t > switch_s + 0.005) side = 1;
      else continue;
      for (int k = 0; k < 2; k++)
        sums[side][k] += longint'(out.softs[held+k][SOFT_VALUE_LSB+:16]);
      dumps[side]++;
    end
    $display(
        "l2 detect: %0d dumps with both powers checked; before the switch %0d dumps, data %0d, pilot %0d; after %0d dumps, data %0d, pilot %0d",
        checked, dumps[0], sums[0][0], sums[0][1], dumps[1], sums[1][0], sums[1][1]);
    $display("l2 detect: closest soft values %0d cycles apart, %0d refusals in %0d refused dumps",
             proc.soft_gap_min, proc.model.refusals - refusals_before, refused_dumps);
    check(checked > 200 && dumps[0] > 100 && dumps[1] > 30, "too few dumps checked");
    check(sums[0][0] > 2 * sums[0][1], "the powers before the switch do not decide L2C");
    check(sums[1][1] > 2 * sums[1][0], "the powers after the switch do not decide C/A");
    check(proc.soft_gap_min > SymbolBusy, $sformatf(
          "soft values %0d cycles apart, the symbol path may still be busy", proc.soft_gap_min));
    check(refused_dumps > 0 && proc.model.refusals - refusals_before == refused_dumps,
          "a refused data power did not end the dump's soft values");
    check(locked, "no phase lock on CM before the switch");
  endtask

  // STALE GENERATION
  // A channel is disabled and re-enabled while its dump waits in the mailbox,
  // and a dump of the old generation arrives after the change.
  task test_stale();
    ml_loop_corr_channel c[2];
    ml_loop_stats s[2];
    ml_loop_dump dumps[$];
    ml_loop_outputs expected;
    bit [31:0] value;
    for (int i = 0; i < 2; i++) begin
      c[i] = new(ML_BAND_L1, 10 + i, SIGNAL_CA);
      c[i].motion = new(0.0, 300.0 * i, 0.0);
      c[i].dump_ms = 1;
      c[i].cn0_dbhz = 40.0;
      set_standard_layout(c[i], 128, 26);
      s[i] = new(0.0, 0.5);
      add(c[i], ml_loop_firmware::RoutineCostas, ml_loop_firmware::SetCa,
          ml_loop_firmware::ModeSoft, 300.0 * i, 1.0, 0.0, 0.0, s[i]);
    end
    scenario.run_until(0.05);

    // Stop the processor, fill both entries, then move channel 10 on.
    proc.reg_write(REG_LOOP_CTRL, 32'd0);
    proc.wait_idle(proc.model.dispatches);
    do begin
      foreach (c[i]) c[i].run_block(scenario.block, dumps);
      scenario.block++;
    end while (dumps.size() < 2);
    proc.clear_seen();
    foreach (dumps[i]) proc.send_beats(dumps[i].band, dumps[i].record);
    proc.generation_event(ML_BAND_L1, 10, c[0].generation + 1);
    proc.model.stale++;
    foreach (dumps[i])
      if (dumps[i].channel == 11) expected = proc.model.run(dumps[i].record, proc.ready);
    proc.run_processor();
    proc.wait_idle(proc.model.dispatches);
    repeat (8) @(negedge proc.vif.clk);
    proc.compare(expected, ML_BAND_L1, "after the generation change");
    foreach (proc.cmds_seen[ML_BAND_L1][i])
      check(proc.cmds_seen[ML_BAND_L1][i][CMD_CHANNEL_LSB+:5] != 5'd10,
            "command from the stale dump");

    // A dump made before the change arrives after it and is dropped at dispatch.
    dumps.delete();
    do begin
      c[0].run_block(scenario.block, dumps);
      scenario.block++;
    end while (dumps.size() == 0);
    proc.clear_seen();
    begin
      ml_loop_outputs out;
      proc.process(dumps[0], out);
      check(out.cmds.size() == 0 && out.softs.size() == 0, "outputs from an old-generation dump");
    end
    proc.reg_read(REG_LOOP_STALE, value);
    $display("stale: LOOP_STALE %0d, stale events %0d", value, proc.stale_events);
    check(value == 2, "two stale drops expected");
  endtask


  // HANDOVERS
  // CM tracking layout: E, P, L and gated on the data arm, the data prompt, a CL
  // probe at the pilot prompt, data late and a data noise correlator
  function void set_cm_layout(ml_loop_corr_channel c, int gate);
    c.offset = '{0, 128, -128, 0, 0, 0, -128, 512};
    c.arm = '{ML_ARM_DATA, ML_ARM_DATA, ML_ARM_DATA, ML_ARM_DATA, ML_ARM_DATA, ML_ARM_PILOT,
              ML_ARM_DATA, ML_ARM_DATA};
    c.gated = '{0, 0, 0, 1, 0, 0, 0, 0};
    c.gate_half = gate;
  endfunction

  function int routine_of(ml_loop_corr_channel c);
    return int'(proc.model.ram[ml_loop_firmware::address(c.band, c.channel, 0)] & 15);
  endfunction

  function bit [31:0] channel_word(ml_loop_corr_channel c, int word);
    return proc.model.ram[ml_loop_firmware::address(c.band, c.channel, word)];
  endfunction

  // Runs until the channel leaves the given routine or the time is up, and
  // returns the time it left
  task run_while_routine(ml_loop_corr_channel c, int routine, real seconds, output real left);
    left = -1.0;
    while (scenario.block * BlockSeconds < seconds) begin
      scenario.run_until(scenario.block * BlockSeconds + 0.01);
      if (routine_of(c) != routine) begin
        left = scenario.block * BlockSeconds;
        return;
      end
    end
  endtask

  // The channel's first dump in a new routine sends a status record naming it, so
  // the first record after the change must come one dump period after it.
  function void check_change_record(ml_loop_corr_channel c, int routine, string name);
    int unsigned changed = 0;
    int period_blocks = int'($ceil(c.dump_ms * 20460.0 / 512.0));
    bit seen = 1'b0;
    foreach (scenario.routine_changes[i])
    if (scenario.routine_changes[i].band == c.band &&
        scenario.routine_changes[i].channel == c.channel &&
        scenario.routine_changes[i].routine == routine) begin
      changed = scenario.routine_changes[i].block;
      seen = 1'b1;
    end
    check(seen, $sformatf("%s: no change to routine %0d", name, routine));
    if (!seen) return;
    foreach (scenario.status_records[i]) begin
      ml_loop_scenario::routine_event_t r = scenario.status_records[i];
      if (r.band != c.band || r.channel != c.channel || r.block <= changed) continue;
      $display("%s: routine %0d from the dump of block %0d, first status record at block %0d with routine %0d",
               name, routine, changed, r.block, r.routine);
      check(r.routine == routine, $sformatf("%s: status record names routine %0d", name, r.routine));
      check(r.block - changed <= period_blocks + 1, $sformatf(
            "%s: status record %0d blocks after the change", name, r.block - changed));
      return;
    end
    check(0, $sformatf("%s: no status record after the change to routine %0d", name, routine));
  endfunction

  // CM TO CL
  // The channel tracks CM with Costas from 0.47 cycle off, so it locks half a cycle
  // away and the PLL must run inverted. It then searches all 75 CL candidates
  // from 0, with the command port refused for 60 ms once it has begun (it waits
  // 32 dumps, 0.32 s, for the averages).
  task test_handover_cl();
    ml_loop_corr_channel c = new(ML_BAND_L2, 5, SIGNAL_L2C);
    ml_loop_stats s = new(100.0, 1.0);
    real found, refuse_at;
    int refusals_before, refusals;
    bit [31:0] cn0;
    c.motion = ml_loop_motion::ramp(1300.0, 4.0);
    c.dump_ms = 10;
    c.cn0_dbhz = 45.0;
    void'($value$plusargs("cn0=%f", c.cn0_dbhz));
    set_cm_layout(c, 26);
    c.cl_modeled = 1'b1;
    c.cl_true = $urandom_range(74);
    scenario.setup_handover();
    add(c, ml_loop_firmware::RoutineClSearch, ml_loop_firmware::SetCl, ml_loop_firmware::ModeSoft,
        1300.0, 1.0, 0.05, 0.47, s);
    proc.write_ram(ml_loop_firmware::extension(c.band, c.channel, 0), 32'd0);
    proc.write_ram(ml_loop_firmware::extension(c.band, c.channel, 1), 32'h8000_0000);
    proc.write_ram(ml_loop_firmware::extension(c.band, c.channel, 2), 32'd0);
    proc.write_ram(ml_loop_firmware::extension(c.band, c.channel, 3), 32'd0);

    refuse_at = 0.40;
    run_while_routine(c, ml_loop_firmware::RoutineClSearch, refuse_at, found);
    if (found < 0.0) scenario.run_until(refuse_at);
    refusals_before = proc.model.refusals;
    proc.cmd_ready[ML_BAND_L2] = 1'b0;
    scenario.run_until(refuse_at + 0.06);
    proc.cmd_ready[ML_BAND_L2] = 1'b1;
    refusals = proc.model.refusals - refusals_before;
    if (found < 0.0) run_while_routine(c, ml_loop_firmware::RoutineClSearch, 3.0, found);
    check(found > 0.0, "CL phase not resolved within 3 s");
    if (found < 0.0) found = 3.0;
    s.settle_s = found + 0.5;
    if (routine_of(c) == ml_loop_firmware::RoutinePllInverted) s.phase_offset = 0.5;
    scenario.run_until(found + 1.5);
    proc.read_ram(ml_loop_firmware::address(c.band, c.channel, ml_loop_firmware::WordCn0), cn0);
    $display(
        "handover cl: true phase %0d, local %0d, resolved at %.2f s, %0d installs, %0d late, %0d busy, routine %0d, %0d refusals in the window",
        c.cl_true, c.cl_local, found, c.cl_installs, c.cl_late, c.cl_busy, routine_of(c),
        refusals);
    $display("handover cl: PLL on CL %0d dumps, rms %.2f deg, slips %0d, flags %02x, code rms %.4f",
             s.dumps, s.rms_degrees(), s.slips, cn0[23:16], s.code_rms());
    check(c.cl_local == c.cl_true, "wrong CL phase installed");
    check(routine_of(c) == ml_loop_firmware::RoutinePllInverted,
          "Costas locked half a cycle off, but the PLL does not run inverted");
    check_change_record(c, ml_loop_firmware::RoutinePllInverted, "handover cl");
    check(refusals > 0, "no refused command in the window");
    check(s.dumps > 90 && s.slips == 0, "cycle slip on CL");
    check(s.rms_degrees() < 15.0, "CL phase error above 15 degrees RMS");
    check((cn0[23:16] & ml_loop_firmware::FlagPhase) != 0, "no phase lock on CL");
    proc.check_ram(ml_loop_firmware::extension(c.band, c.channel, 0), 4);
  endtask

  // L1 TO L2 OR L5
  // A locked C/A channel hands its carrier and code timing to a channel of the
  // same satellite. The true codes of the two keep their milliseconds together,
  // offset by an inter-signal bias, and the new channel starts a fraction of a
  // millisecond off. Only the millisecond is placed by firmware on L2C, from the
  // C/A bit edge. On L2 the first result is lost, so the job is posted again after
  // the timeout. On L5 the job port is not ready for the first 15 ms, so the first
  // job waits in its slot past its start, comes back late and is posted again.
  task test_handover_aided(int band);
    bit l2 = (band == ML_BAND_L2);
    ml_loop_corr_channel source = new(ML_BAND_L1, 3, SIGNAL_CA);
    ml_loop_corr_channel c = new(band, l2 ? 6 : 4, l2 ? SIGNAL_L2C : SIGNAL_L5);
    ml_loop_stats source_stats = new(0.5, 0.5);
    ml_loop_stats s = new(100.0, 1.0);
    real ratio = l2 ? 1200.0 / 1540.0 : 1150.0 / 1540.0;
    real bias_chips = l2 ? 0.15 : 1.3;
    real start_offset_ms = l2 ? -0.31 : 0.37;
    real doppler = 2400.0;
    real t0, p, f, a, start_error, handed, code_sum, code_max, freq_sum, period;
    int code_count;
    int job_refusals = 0;
    real aided_done;
    int next_routine = l2 ? ml_loop_firmware::RoutineClSearch : ml_loop_firmware::RoutinePll;
    int flags = ml_loop_firmware::ModeSoft | (l2 ? 0 : ml_loop_firmware::ModeDataQ);
    bit [31:0] cn0, mode;

    scenario.setup_handover();
    source.motion = ml_loop_motion::ramp(doppler, 3.0);
    source.dump_ms = 1;
    source.cn0_dbhz = 45.0;
    set_standard_layout(source, 128, 26);
    add(source, ml_loop_firmware::RoutineCostas, ml_loop_firmware::SetCa,
        ml_loop_firmware::ModeSoft | ml_loop_firmware::ModeSource, doppler + 2.0, 1.0, 0.03, 0.05,
        source_stats);
    scenario.run_until(0.3);

    // The new channel's code error at start follows from the source's true code,
    // and firmware starts it a fraction of a millisecond off.
    c.motion = source.motion.scaled(ratio);
    c.dump_ms = l2 ? 10 : 1;
    c.cn0_dbhz = 45.0;
    void'($value$plusargs("cn0=%f", c.cn0_dbhz));
    if (l2) set_cm_layout(c, 26);
    else set_standard_layout(c, 128, 26);
    c.cl_modeled = l2;
    c.cl_true = $urandom_range(74);
    // The true code moves against a local code started at rest, so the start
    // block is chosen to give the wanted sub-millisecond error.
    period = real'(c.ms_chips);
    forever begin
      real miss;
      t0 = scenario.block * BlockSeconds;
      c.motion.at(t0, p, f, a);
      start_error = real'(c.ms_chips) * (source.code_start / 1023.0) + bias_chips +
          c.true_code_offset(t0, p);
      start_error = start_error - period * $floor(start_error / period + 0.5);
      miss = start_error - start_offset_ms * period;
      miss = miss - period * $floor(miss / period + 0.5);
      if ((miss < 0 ? -miss : miss) < 0.0135 * period) break;
      scenario.run_until(t0 + BlockSeconds);
    end
    proc.generation_event(c.band, c.channel, c.generation);
    scenario.add_channel(c, ml_loop_firmware::RoutineAided,
                         l2 ? ml_loop_firmware::SetCl : ml_loop_firmware::SetCa,
                         flags | (next_routine << ml_loop_firmware::NextRoutineLsb),
                         doppler * ratio + 40.0, 1.0, start_error, 0.3, s);
    proc.write_ram(ml_loop_firmware::address(c.band, c.channel, ml_loop_firmware::WordSource),
                   32'(ml_loop_firmware::address(source.band, source.channel, 0)) |
                   32'(l2 ? ml_loop_firmware::RatioL2 : ml_loop_firmware::RatioL5) << 14);
    proc.write_ram(ml_loop_firmware::address(c.band, c.channel, ml_loop_firmware::WordInit0),
                   32'h0155_A3C1);
    proc.write_ram(ml_loop_firmware::address(c.band, c.channel, ml_loop_firmware::WordInit1),
                   32'h02D1_0F0E);
    proc.write_ram(ml_loop_firmware::address(c.band, c.channel, ml_loop_firmware::WordInit2),
                   32'h0000_1A5B);
    for (int i = 0; i < 4; i++)
      proc.write_ram(ml_loop_firmware::extension(c.band, c.channel, i), 32'd0);
    if (l2) begin
      proc.write_ram(ml_loop_firmware::extension(c.band, c.channel, 1), 32'h8000_0000);
      proc.write_ram(ml_loop_firmware::extension(c.band, c.channel, 3),
                     32'((c.cl_true + 73) % 75) | 32'd5 << 8);
    end

    if (l2) scenario.acq_lost = 1;
    else begin
      proc.job_ready = 1'b0;
      job_refusals = proc.model.refusals;
      scenario.run_until(scenario.block * BlockSeconds + 0.015);
      proc.job_ready = 1'b1;
      job_refusals = proc.model.refusals - job_refusals;
    end
    run_while_routine(c, ml_loop_firmware::RoutineAided, 1.8, handed);
    aided_done = handed;
    check(handed > 0.0, "the handover did not finish within 1.8 s");
    if (handed < 0.0) handed = 1.8;
    scenario.run_until(handed + 0.03);
    check_change_record(c, next_routine, l2 ? "handover l2" : "handover l5");
    if (l2) begin
      real resolved;
      run_while_routine(c, ml_loop_firmware::RoutineClSearch, handed + 2.0, resolved);
      check(resolved > 0.0, "CL phase not resolved after the handover");
      if (resolved < 0.0) resolved = handed + 2.0;
      $display("handover l2: CL resolved at %.2f s, true phase %0d, local %0d", resolved,
               c.cl_true, c.cl_local);
      check(c.cl_local == c.cl_true, "wrong CL phase installed");
      scenario.run_until(resolved + 0.03);
      check_change_record(c, routine_of(c), "handover l2");
      handed = resolved;
    end
    if (routine_of(c) == ml_loop_firmware::RoutinePllInverted) s.phase_offset = 0.5;
    if (!l2) s.phase_offset = 0.25;
    s.settle_s = handed + 0.6;
    scenario.keep_history = 1'b1;
    scenario.run_until(handed + 1.2);

    // Code and carrier over the last 0.6 s
    code_sum = 0.0;
    code_max = 0.0;
    freq_sum = 0.0;
    code_count = 0;
    foreach (scenario.dump_history[i]) begin
      ml_loop_dump d = scenario.dump_history[i];
      if (d.band != c.band || d.channel != c.channel || d.block * BlockSeconds < s.settle_s)
        continue;
      code_sum += d.code_error * d.code_error;
      freq_sum += d.freq_error * d.freq_error;
      if ((d.code_error < 0 ? -d.code_error : d.code_error) > code_max)
        code_max = (d.code_error < 0 ? -d.code_error : d.code_error);
      code_count++;
    end
    scenario.keep_history = 1'b0;
    proc.read_ram(ml_loop_firmware::address(c.band, c.channel, ml_loop_firmware::WordCn0), cn0);
    mode = channel_word(c, 0);
    $display(
        "handover %s: started at %.3f s, %.2f chips off, aided handover done at %.3f s, %0d jobs, %0d results, %0d refusals while the job port was not ready",
        l2 ? "l2" : "l5", t0, start_error, aided_done, scenario.acq_jobs,
        scenario.acq_delivered.size(), job_refusals);
    foreach (scenario.acq_delivered[i])
      $display("handover %s: result %0d lag error %.2f lags, bin error %0d", l2 ? "l2" : "l5", i,
               scenario.acq_delivered[i].lag_error, scenario.acq_delivered[i].bin_error);
    $display(
        "handover %s: routine %0d, %0d dumps after pull-in, code rms %.4f max %.4f chip, frequency rms %.2f Hz, phase rms %.2f deg, slips %0d, flags %02x",
        l2 ? "l2" : "l5", mode[3:0], code_count, $sqrt(code_sum / code_count), code_max, $sqrt(
        freq_sum / code_count), s.rms_degrees(), s.slips, cn0[23:16]);
    $display("handover %s: source rms %.2f deg, slips %0d", l2 ? "l2" : "l5",
             source_stats.rms_degrees(), source_stats.slips);
    check(scenario.acq_delivered.size() >= 1, "no aided result delivered");
    if (l2) check(scenario.acq_jobs == 2, "the job was not posted again after the lost result");
    else
      check(job_refusals == 0 && scenario.acq_jobs == 2,
            "the job that waited past its start was not found late and posted once more");
    check(
        (l2 && (mode[3:0] == ml_loop_firmware::RoutinePll || mode[3:0] == ml_loop_firmware::RoutinePllInverted)) ||
        (!l2 && mode[3:0] == ml_loop_firmware::RoutinePll), "not tracking with the PLL");
    check(code_count > 20 && code_max < 0.1, "code error of a tenth of a chip or more after pull-in");
    check(s.slips == 0 && s.rms_degrees() < 15.0, "carrier not locked after the handover");
    check((cn0[23:16] & ml_loop_firmware::FlagPhase) != 0, "no phase lock flag");
    check(source_stats.slips == 0, "the source slipped");
    proc.check_ram(ml_loop_firmware::extension(c.band, c.channel, 0), 4);
    proc.check_ram(ml_loop_firmware::SourceBase + source.channel, 1);
  endtask

  // RANDOM PROGRAMS
  // Random straight-line code with forward branches, run for random dumps and
  // receiver readiness, compared with the model instruction by instruction
  // through every output, the counters and the data RAM.
  static function bit [31:0] encode(bit [5:0] op, int rd, int rs, int rt, int imm11);
    return {op, 5'(rd), 5'(rs), 5'(rt), 11'(imm11)};
  endfunction

  static function bit [31:0] encode_immediate(bit [5:0] op, int rd, int rs, int imm16);
    return {op, 5'(rd), 5'(rs), 16'(imm16)};
  endfunction

  function bit [31:0] random_instruction(int pc, int last);
    bit [5:0] alu[] = '{
        OP_ADD,
        OP_SUB,
        OP_AND,
        OP_OR,
        OP_XOR,
        OP_SLL,
        OP_SRL,
        OP_SRA,
        OP_SLT,
        OP_SLTU,
        OP_MIN,
        OP_MAX
    };
    bit [5:0] immediate[] = '{
        OP_ADDI,
        OP_ANDI,
        OP_ORI,
        OP_XORI,
        OP_LUI,
        OP_SLLI,
        OP_SRLI,
        OP_SRAI,
        OP_SLTI
    };
    bit [5:0] branch[] = '{OP_BEQ, OP_BNE, OP_BLT, OP_BGE, OP_JMP, OP_BA, OP_BNA};
    int rd = 1 + $urandom_range(30);
    int rs = $urandom_range(31);
    int rt = $urandom_range(31);
    int target = pc + 1 + $urandom_range(4);
    int kind;
    if (target > last) target = last;
    do kind = $urandom_range(19); while (!instruction_mask[kind]);
    case (kind)
      0, 1, 2: return encode(alu[$urandom_range(alu.size()-1)], rd, rs, rt, $urandom);
      3, 4:
      return encode_immediate(immediate[$urandom_range(immediate.size()-1)], rd, rs, $urandom);
      5: return encode(OP_ABS, rd, rs, 0, 0);
      6: return encode(OP_EXT, rd, rs, rt, $urandom_range(2047));
      7: return encode(OP_LD, rd, 0, 0, 'h700 + $urandom_range(255));
      8: return encode(OP_ST, 0, 0, rt, 'h700 + $urandom_range(127));
      9:
      return ($urandom_range(
          1
      ) == 1) ? encode(
          OP_LDC, rd, 0, 0, $urandom_range(15)
      ) : encode(
          OP_STC, 0, 0, rt, 1 + $urandom_range(14)
      );
      10: return encode(OP_DRD, rd, 0, 0, $urandom_range(15));
      // An mts to CX or CY waits for the CORDIC in the RTL, which the timing
      // table does not list. loop_cycles covers that case.
      11: begin
        int special_register;
        do
        special_register = $urandom_range(15);
        while (special_register == SR_CX || special_register == SR_CY);
        return ($urandom_range(
            1
        ) == 1) ? encode(
            OP_MFS, rd, 0, 0, $urandom_range(31)
        ) : encode(
            OP_MTS, 0, rs, 0, special_register
        );
      end
      12: return encode(OP_MUL + $urandom_range(2), 0, rs, rt, 0);
      13: return encode(OP_MFP, rd, 0, 0, $urandom_range(63));
      14: return encode(OP_VEC + $urandom_range(1), 0, rs, rt, 0);
      15: return encode(OP_CMD + $urandom_range(4), 0, rs, rt, $urandom_range(1023));
      16, 17: return encode(branch[$urandom_range(branch.size()-1)], 0, rs, rt, target);
      18: return encode(OP_JAL, rd, 0, 0, target);
      default: return encode(OP_NOP, 0, 0, 0, 0);
    endcase
  endfunction

  bit [19:0] instruction_mask = '1;

  task test_random_programs();
    int programs = 6;
    int dumps_each = 40;
    void'($value$plusargs("instruction_mask=%h", instruction_mask));
    void'($value$plusargs("programs=%d", programs));
    for (int a = 'h700; a < 'h800; a++) proc.write_ram(a, $urandom);
    for (int b = 0; b < ML_BANDS; b++)
      for (int c = 0; c < 4; c++)
        for (int w = 1; w < 16; w++) proc.write_ram(ml_loop_firmware::address(b, c, w), $urandom);
    for (int n = 0; n < programs; n++) begin
      bit [31:0] image[$];
      int body = 16;
      int last = body + 160;
      bit [31:0] status;
      // Stop, load a new program, restart
      proc.reg_write(REG_LOOP_CTRL, 32'd0);
      proc.wait_idle(proc.model.dispatches);
      image.push_back(encode(OP_JMP, 0, 0, 0, body));
      for (int i = 1; i < body; i++) image.push_back(encode(OP_JMP, 0, 0, 0, body));
      // Registers, P and CX and CY are not initialized by reset or dispatch.
      for (int r = 1; r < 32; r++) begin
        image.push_back(encode_immediate(OP_LUI, r, 0, $urandom));
        image.push_back(encode_immediate(OP_ORI, r, r, $urandom));
      end
      image.push_back(encode(OP_MUL, 0, 1, 2, 0));
      image.push_back(encode(OP_VEC, 0, 3, 4, 0));
      last += 64;
      // CX and CY are unspecified after div, so every div is followed by a read
      // of its quotient and a vec.
      for (int pc = body + 64; pc < last; pc++) begin
        if (pc + 3 < last && $urandom_range(15) == 0) begin
          image.push_back(encode(OP_DIV, 0, $urandom_range(31), $urandom_range(31), 0));
          image.push_back(encode(OP_MFS, 1 + $urandom_range(30), 0, 0, SR_CZ));
          image.push_back(encode(OP_VEC, 0, $urandom_range(31), $urandom_range(31), 0));
          pc += 2;
        end else image.push_back(random_instruction(pc, last));
      end
      for (int r = 1; r < 32; r++)
      image.push_back(encode(OP_ST, 0, 0, r, 'h700 + 32 * (n % 4) + r));
      image.push_back(encode(OP_MFS, 1, 0, 0, SR_CX));
      image.push_back(encode(OP_MFS, 2, 0, 0, SR_CY));
      image.push_back(encode(OP_MFS, 3, 0, 0, SR_CZ));
      image.push_back(encode(OP_MFP, 4, 0, 0, 16));
      image.push_back(encode(OP_REC, 0, 1, 2, 0));
      image.push_back(encode(OP_SOFT, 0, 3, 0, 1));
      image.push_back(encode(OP_NCO, 0, 4, 3, 0));
      image.push_back(encode(OP_END, 0, 0, 0, 0));
      proc.load_program(image);
      proc.run_processor();
      for (int d = 0; d < dumps_each; d++) begin
        ml_loop_dump dump = new();
        ml_loop_outputs out;
        bit [ML_RECORD_BITS-1:0] r;
        for (int w = 0; w < 16; w++) r[32*w+:32] = $urandom;
        dump.band = $urandom_range(ML_BANDS - 1);
        dump.channel = $urandom_range(3);
        dump.generation = 1;
        dump.block = r[DUMP_BLOCK_LSB+:16];
        r[REC_TYPE_LSB+:4] = REC_DUMP;
        r[REC_BAND_LSB+:2] = 2'(dump.band);
        r[REC_CHANNEL_LSB+:5] = 5'(dump.channel);
        r[REC_GENERATION_LSB+:4] = 4'd1;
        dump.record = r;
        proc.cmd_ready[dump.band] = ($urandom_range(3) != 0);
        proc.job_ready = ($urandom_range(3) != 0);
        proc.soft_ready = ($urandom_range(3) != 0);
        proc.record_ready = ($urandom_range(3) != 0);
        proc.process(dump, out);
        if ($urandom_range(3) == 0) begin
          bit [159:0] result;
          for (int w = 0; w < 5; w++) result[32*w+:32] = $urandom;
          proc.send_acq_result(result);
        end
      end
      proc.reg_read(REG_LOOP_STATUS, status);
      check(!status[LOOP_STATUS_HALTED_BIT], "processor halted on a legal program");
    end
    foreach (proc.cmd_ready[b]) proc.cmd_ready[b] = 1'b1;
    proc.job_ready = 1'b1;
    proc.soft_ready = 1'b1;
    proc.record_ready = 1'b1;
    proc.check_ram('h700, 256);
    for (int b = 0; b < ML_BANDS; b++)
      for (int c = 0; c < 4; c++) proc.check_ram(ml_loop_firmware::address(b, c, 0), 16);
    $display("random programs: %0d programs, %0d routines ended, %0d aborted, %0d refusals",
             programs, proc.routines_checked, proc.model.aborts, proc.model.refusals);
  endtask

  // CYCLE LIMIT AND HALT
  // Routines are aborted by a low LOOP_LIMIT, then a fetch past LOOP_PROG_SIZE
  // halts the processor until software restarts it.
  task test_limits();
    ml_loop_corr_channel c = new(ML_BAND_L2, 3, SIGNAL_L2C);
    ml_loop_stats s = new(0.0, 1.0);
    bit [31:0] value;
    int size = proc.model.prog_size;
    c.motion   = new(0.0, 600.0, 0.0);
    c.dump_ms  = 10;
    c.cn0_dbhz = 40.0;
    set_standard_layout(c, 128, 26);
    add(c, ml_loop_firmware::RoutinePll, ml_loop_firmware::SetCl, ml_loop_firmware::ModeSoft, 600.0,
        1.0, 0.0, 0.0, s);
    scenario.run_until(0.05);

    proc.reg_write(REG_LOOP_LIMIT, 32'd300);
    proc.model.limit = 300;
    scenario.run_until(0.10);
    proc.reg_write(REG_LOOP_LIMIT, LOOP_LIMIT_RESET);
    proc.model.limit = LOOP_LIMIT_RESET;
    scenario.run_until(0.15);
    proc.reg_read(REG_LOOP_ABORT_CHANNEL, value);
    check(value == {25'd0, 2'(c.band), 5'(c.channel)}, "LOOP_ABORT_CHANNEL");
    check(proc.irq_count[LOOP_IRQ_ABORT] == proc.model.aborts && proc.model.aborts == 5, $sformatf(
          "%0d abort events, model %0d", proc.irq_count[LOOP_IRQ_ABORT], proc.model.aborts));

    proc.reg_write(REG_LOOP_CTRL, 32'd0);
    proc.wait_idle(proc.model.dispatches);
    proc.reg_write(REG_LOOP_PROG_SIZE, 32'd100);
    proc.model.prog_size = 100;
    proc.run_processor();
    scenario.run_until(0.16);
    proc.reg_read(REG_LOOP_STATUS, value);
    check(
        value[LOOP_STATUS_HALTED_BIT] && value[LOOP_STATUS_CAUSE_LSB+:2] == proc.model.halt_cause &&
          value[LOOP_STATUS_PC_LSB+:11] == proc.model.halt_address,
        $sformatf(
        "LOOP_STATUS %08x after the halt, model cause %0d at %0d",
        value,
        proc.model.halt_cause,
        proc.model.halt_address
        ));
    check(proc.irq_count[LOOP_IRQ_HALT] == 1, "no halt event");
    proc.reg_write(REG_LOOP_PROG_SIZE, 32'(size));
    proc.model.prog_size = size;
    proc.model.halted = 1'b0;
    proc.run_processor();
    scenario.run_until(0.25);
    $display("limits: %0d aborts, halt cause %0d at %0d, %0d routines after the restart checked",
             proc.model.aborts, proc.model.halt_cause, proc.model.halt_address,
             proc.routines_checked);
  endtask

  // CYCLES READ BY A PROGRAM
  // CYCLES after a taken jump, a multiply, the CORDIC, a division, a load use,
  // a second jump and writes to special registers while the CORDIC works
  task test_cycles();
    bit [31:0] image[$];
    bit [31:0] value;
    ml_loop_dump dump = new();
    ml_loop_outputs out;
    proc.reg_write(REG_LOOP_CTRL, 32'd0);
    proc.wait_idle(proc.model.dispatches);
    for (int i = 0; i < 16; i++) image.push_back(encode(OP_JMP, 0, 0, 0, 16));
    image.push_back(encode(OP_MFS, 1, 0, 0, SR_CYCLES));
    image.push_back(encode(OP_MFS, 2, 0, 0, SR_CYCLES));
    image.push_back(encode(OP_MUL, 0, 1, 2, 0));
    image.push_back(encode(OP_MFP, 3, 0, 0, 0));
    image.push_back(encode(OP_MFS, 3, 0, 0, SR_CYCLES));
    image.push_back(encode(OP_VEC, 0, 1, 2, 0));
    image.push_back(encode(OP_MFS, 4, 0, 0, SR_CX));
    image.push_back(encode(OP_MFS, 4, 0, 0, SR_CYCLES));
    image.push_back(encode(OP_DIV, 0, 1, 2, 0));
    image.push_back(encode(OP_MFS, 5, 0, 0, SR_CZ));
    image.push_back(encode(OP_MFS, 5, 0, 0, SR_CYCLES));
    image.push_back(encode(OP_LDC, 6, 0, 0, 1));
    image.push_back(encode(OP_ADD, 6, 6, 6, 0));
    image.push_back(encode(OP_MFS, 6, 0, 0, SR_CYCLES));
    image.push_back(encode(OP_JMP, 0, 0, 0, 32));
    image.push_back(encode(OP_NOP, 0, 0, 0, 0));
    image.push_back(encode(OP_MFS, 7, 0, 0, SR_CYCLES));
    image.push_back(encode(OP_VEC, 0, 1, 2, 0));
    image.push_back(encode(OP_MFS, 8, 0, 0, SR_CYCLES));
    image.push_back(encode(OP_MTS, 0, 1, 0, SR_AUX));
    image.push_back(encode(OP_MFS, 9, 0, 0, SR_CYCLES));
    image.push_back(encode(OP_MFS, 10, 0, 0, SR_EPOCH));
    image.push_back(encode(OP_MFS, 10, 0, 0, SR_CYCLES));
    image.push_back(encode(OP_VEC, 0, 1, 2, 0));
    image.push_back(encode(OP_MTS, 0, 1, 0, SR_CX));
    image.push_back(encode(OP_MFS, 11, 0, 0, SR_CYCLES));
    image.push_back(encode(OP_MTS, 0, 1, 0, SR_CY));
    image.push_back(encode(OP_MFS, 12, 0, 0, SR_CYCLES));
    image.push_back(encode(OP_MFS, 13, 0, 0, SR_FLAGS));
    image.push_back(encode(OP_MFS, 13, 0, 0, SR_CYCLES));
    image.push_back(encode(OP_MFS, 14, 0, 0, 20));
    image.push_back(encode(OP_MFS, 14, 0, 0, SR_CYCLES));
    image.push_back(encode(OP_MTS, 0, 1, 0, SR_MODE));
    image.push_back(encode(OP_MFS, 15, 0, 0, SR_CYCLES));
    for (int r = 1; r < 16; r++) image.push_back(encode(OP_ST, 0, 0, r, 'h700 + r));
    image.push_back(encode(OP_END, 0, 0, 0, 0));
    proc.load_program(image);
    proc.run_processor();
    for (int a = 'h700; a < 'h710; a++) proc.write_ram(a, '0);
    proc.generation_event(0, 0, 1);
    dump.record = '0;
    dump.record[REC_TYPE_LSB+:4] = REC_DUMP;
    dump.record[REC_GENERATION_LSB+:4] = 4'd1;
    dump.generation = 1;
    proc.process(dump, out);
    for (int r = 1; r < 16; r++) begin
      proc.read_ram('h700 + r, value);
      $display("cycles: r%0d is %0d, model %0d", r, value, proc.model.ram['h700+r]);
      check(value == proc.model.ram['h700+r], "CYCLES read differs from the timing table");
    end
  endtask

  // RUN
  // L1C
  // Lanes 4 to 7 as firmware writes them, so the model takes the same layout
  function void set_l1c_layout(ml_loop_corr_channel c);
    bit [31:0] lanes[4];
    ml_loop_firmware::l1c_layout_words(lanes);
    for (int i = 0; i < 4; i++) c.write_lane(4 + i, lanes[i]);
  endfunction

  // An L1C channel on parameter set 3, its code loop gain from its own
  // correlation shape and its extension words cleared
  task add_l1c(ml_loop_corr_channel c, int routine, real carrier_hz, real code_error,
               real phase_error, ml_loop_stats s, int param_set = ml_loop_firmware::SetL1c);
    add(c, routine, param_set, ml_loop_firmware::ModeSoft, carrier_hz, 1.0, code_error,
        phase_error, s);
    proc.write_ram(ml_loop_firmware::address(c.band, c.channel, ml_loop_firmware::WordDllGain),
                   32'(ml_loop_firmware::shape_dll_gain(c, 1.0)));
    for (int i = 0; i < 4; i++)
      proc.write_ram(ml_loop_firmware::extension(c.band, c.channel, i), 32'd0);
  endtask

  function void report_longest(string name, int first, int last);
    for (int r = first; r <= last; r++)
    if (scenario.longest[r] > 0)
      $display("%s: longest routine %0d run %0d cycles", name, r, scenario.longest[r]);
  endfunction

  // L1C PILOT THROUGH USE CASE 2
  // The pilot PLL with the overlay wiped from the start. The pilot has three
  // quarters of the power, and the wipe-off loses 0.245 dB.
  task test_l1c_dynamics(real cn0, real seconds);
    ml_loop_corr_channel c = new(ML_BAND_L1, 7, SIGNAL_L1C);
    ml_loop_stats s = new(1.0, 1.0);
    real dyn, thermal, theory;
    scenario.setup_l1c();
    c.motion = ml_loop_motion::swing(1500.0, 29.8, 9.6, 2.0, seconds + 1.0, 0.5);
    c.dump_ms = 10;
    c.cn0_dbhz = cn0;
    c.overlay_aligned = 1'b1;
    set_l1c_layout(c);
    add_l1c(c, ml_loop_firmware::RoutineL1cPll, 1500.0, 0.02, 0.02, s);
    scenario.run_until(scenario.block * BlockSeconds + seconds);
    dyn = ml_loop_theory::dynamic_mean_square(c.motion, 8.0, 1.0, seconds);
    thermal = ml_loop_theory::thermal_jitter(8.0, cn0 - 1.2494 - 0.2451, 0.010);
    theory = 57.29578 * $sqrt(thermal + dyn);
    $display(
        "l1c uc2 %.1f dB-Hz %.0f s: %0d dumps, rms %.2f deg, theory %.2f deg (thermal %.2f, dynamic %.2f), ratio %.3f, slips %0d, max error %.1f deg, code rms %.4f chip, moves %0d",
        cn0, seconds, s.dumps, s.rms_degrees(), theory, 57.29578 * $sqrt(thermal), 57.29578 * $sqrt
        (dyn), s.rms_degrees() / theory, s.slips, 360.0 * s.max_error, s.code_rms(),
        c.moves_ahead + c.moves_back);
    report_longest("l1c uc2", ml_loop_firmware::RoutineL1cPll, ml_loop_firmware::RoutineL1cPll);
    check(s.dumps > 90 * (seconds - 1.0), "too few dumps");
    check(s.slips == 0, "cycle slip");
    check(s.rms_degrees() <= 1.2 * theory && s.rms_degrees() >= 0.8 * theory,
          "RMS phase error not within 20% of theory");
    check(c.moves_ahead + c.moves_back == 0, "code moved on the main peak");
  endtask

  // SIDE PEAKS
  // Channels start on the BOC side peaks half a chip ahead and behind, where the
  // prompt has the opposite sign, so they run the inverted PLL. Each must move
  // once toward the main peak, name the move in a status record and change to
  // the normal PLL without a slip, and then hold the code within 0.05 chip. The
  // first pair runs on set 3 with its FLL, the second pair on set 0 without one.
  // A channel on the main peak must never move. The L1 command
  // port is not ready from 70 to 120 ms, over the dumps that reach the count, so
  // the moves are refused and must be made once the port is back. A move that
  // went into the waiting slot leaves late and can be replaced by the channel's
  // next update, and the status records name such a lost move as well.
  task test_l1c_side_peak();
    localparam int Count = 5;
    ml_loop_corr_channel c[Count];
    ml_loop_stats s[Count];
    real start[Count] = '{0.5, -0.5, 0.02, 0.5, -0.5};
    int expected_move[Count] = '{1, 3, 0, 1, 3};
    real moved_at[Count];
    real code_before[Count];
    real worst_after[Count];
    int records[Count];
    int wrong_records[Count];
    real seconds = 2.0;
    int refusals;
    scenario.setup_l1c();
    scenario.keep_history = 1'b1;
    for (int i = 0; i < Count; i++) begin
      c[i] = new(ML_BAND_L1, 4 + i, SIGNAL_L1C);
      c[i].motion = ml_loop_motion::ramp(1200.0 + 300.0 * i, 2.0);
      c[i].dump_ms = 10;
      c[i].cn0_dbhz = 45.0;
      c[i].overlay_aligned = 1'b1;
      set_l1c_layout(c[i]);
      s[i] = new(0.3, 1.0);
      add_l1c(c[i], (expected_move[i] != 0) ? ml_loop_firmware::RoutineL1cInverted :
                                               ml_loop_firmware::RoutineL1cPll,
              1200.0 + 300.0 * i, start[i], 0.02, s[i],
              (i < 3) ? ml_loop_firmware::SetL1c : ml_loop_firmware::SetCl);
      moved_at[i] = -1.0;
      code_before[i] = 0.0;
      worst_after[i] = 0.0;
      records[i] = 0;
      wrong_records[i] = 0;
    end
    scenario.run_until(0.07);
    refusals = proc.model.refusals;
    proc.cmd_ready[ML_BAND_L1] = 1'b0;
    scenario.run_until(0.12);
    proc.cmd_ready[ML_BAND_L1] = 1'b1;
    refusals = proc.model.refusals - refusals;
    for (int i = 0; i < Count; i++)
      check(c[i].moves_ahead + c[i].moves_back == 0,
            $sformatf("channel %0d: moved while the port was not ready", c[i].channel));
    while (scenario.block * BlockSeconds < seconds) begin
      scenario.run_until(scenario.block * BlockSeconds + 0.01);
      for (int i = 0; i < Count; i++)
      if (moved_at[i] < 0.0 && c[i].moves_ahead + c[i].moves_back > 0)
        moved_at[i] = scenario.block * BlockSeconds;
    end
    $display("side peak: %0d refusals while the L1 command port was not ready", refusals);
    check(refusals > 0, "no refused command in the window");

    // Code error just before the move and from 0.3 s after it, from the truth
    foreach (scenario.dump_history[k]) begin
      ml_loop_dump d = scenario.dump_history[k];
      real t = d.block * BlockSeconds;
      for (int i = 0; i < Count; i++) begin
        real e = (d.code_error < 0.0) ? -d.code_error : d.code_error;
        if (d.channel != c[i].channel) continue;
        if (moved_at[i] > 0.0 && t < moved_at[i] - 0.01 && t > moved_at[i] - 0.06)
          code_before[i] = d.code_error;
        if ((moved_at[i] > 0.0 && t > moved_at[i] + 0.3) || (expected_move[i] == 0 && t > 0.3))
          if (e > worst_after[i]) worst_after[i] = e;
      end
    end
    foreach (scenario.move_records[k])
    for (int i = 0; i < Count; i++)
    if (scenario.move_records[k].channel == c[i].channel && scenario.move_records[k].routine != 0) begin
      records[i]++;
      if (scenario.move_records[k].routine != expected_move[i]) wrong_records[i]++;
    end

    for (int i = 0; i < Count; i++) begin
      $display(
          "side peak channel %0d from %.2f chip: moves ahead %0d back %0d lost %0d at %.2f s, code %.3f chip before, worst %.4f chip after, routine %0d, %0d move records, rms %.2f deg, slips %0d",
          c[i].channel, start[i], c[i].moves_ahead, c[i].moves_back, c[i].moves_lost, moved_at[i],
          code_before[i],
          worst_after[i], routine_of(c[i]), records[i], s[i].rms_degrees(), s[i].slips);
      check(s[i].slips == 0, $sformatf("channel %0d: cycle slip", c[i].channel));
      check(s[i].rms_degrees() < 15.0, $sformatf("channel %0d: phase error above 15 degrees RMS",
                                                 c[i].channel));
      check(worst_after[i] < 0.05, $sformatf("channel %0d: code error %.4f chip after the move",
                                             c[i].channel, worst_after[i]));
      check(routine_of(c[i]) == ml_loop_firmware::RoutineL1cPll,
            $sformatf("channel %0d: not on the normal PLL at the end", c[i].channel));
      check(wrong_records[i] == 0, $sformatf("channel %0d: status record with the wrong move",
                                             c[i].channel));
    end
    for (int i = 0; i < Count; i++) begin
      int ahead = (expected_move[i] == 1) ? 1 : 0;
      int back = (expected_move[i] == 3) ? 1 : 0;
      check(c[i].moves_ahead == ahead && c[i].moves_back == back, $sformatf(
            "channel %0d: %0d moves ahead and %0d back, expected %0d and %0d", c[i].channel,
            c[i].moves_ahead, c[i].moves_back, ahead, back));
      check(records[i] == ahead + back + c[i].moves_lost, $sformatf(
            "channel %0d: %0d status records name a move", c[i].channel, records[i]));
      if (expected_move[i] == 0) continue;
      check(moved_at[i] >= ml_loop_firmware::SideDumps * 0.01,
            $sformatf("channel %0d: moved before the side-peak count", c[i].channel));
      check((code_before[i] > 0.4 && code_before[i] < 0.6) || (code_before[i] < -0.4 && code_before[i] > -0.6),
            $sformatf("channel %0d: not on a side peak before the move", c[i].channel));
    end
    report_longest("side peak", ml_loop_firmware::RoutineL1cPll,
                   ml_loop_firmware::RoutineL1cInverted);
  endtask

  // C/A TO L1C, THEN THE OVERLAY
  // A locked C/A channel with bit sync hands over to a new L1C channel started
  // 3,000 to 3,500 chips off, which runs Costas on the pilot. Firmware then
  // makes an overlay request that arrives late and one on time, and sets X3
  // once the second is installed. The routine must change to the PLL whose sign
  // matches the Costas lock point, hold the phase, and pass every data symbol
  // with the sign sent. Without the handover the channel starts on Costas with
  // its carrier 0.47 cycle off.
  task test_l1c_handover(bit from_ca);
    ml_loop_corr_channel source = new(ML_BAND_L1, 3, SIGNAL_CA);
    ml_loop_corr_channel c = new(ML_BAND_L1, 9, SIGNAL_L1C);
    ml_loop_stats source_stats = new(0.5, 0.5);
    ml_loop_stats s = new(100.0, 1.0);
    real bias = 0.02;
    real doppler = 2400.0;
    real window = 3000.0;  // chips, the start offset lies within 500 chips above it
    real t0, p, f, a, offset, handed, locked_at, switched, lock_phase, phase_sum;
    real code_worst = 0.0;
    real pilot_cn0;
    int phase_count = 0;
    int expected_routine, edge_epoch, local_ms, soft_checked, soft_wrong, soft_missing;
    bit [15:0] install_epoch;
    bit [31:0] cn0;

    void'($value$plusargs("offset=%f", window));
    scenario.setup_l1c();
    scenario.keep_history = 1'b1;
    if (!from_ca) begin
      c.motion = ml_loop_motion::ramp(doppler, 3.0);
      c.dump_ms = 10;
      c.cn0_dbhz = 45.0;
      set_l1c_layout(c);
      add_l1c(c, ml_loop_firmware::RoutineL1cCostas, doppler + 1.0, 0.02, 0.47, s);
      t0 = 0.0;
      handed = 0.0;
      scenario.run_until(0.6);
    end else begin
    source.motion = ml_loop_motion::ramp(doppler, 3.0);
    source.dump_ms = 1;
    source.cn0_dbhz = 45.0;
    set_standard_layout(source, 128, 26);
    add(source, ml_loop_firmware::RoutineCostas, ml_loop_firmware::SetCa,
        ml_loop_firmware::ModeSoft | ml_loop_firmware::ModeSource, doppler + 2.0, 1.0, 0.03, 0.05,
        source_stats);
    scenario.run_until(0.3);

    // The L1C code keeps its periods on the source's bit edges, so its chip is
    // the source's chip plus a small bias. The start block puts it within 500
    // chips above the window ahead of the new channel's local code.
    c.motion = source.motion.scaled(1.0);
    c.dump_ms = 10;
    c.cn0_dbhz = 45.0;
    set_l1c_layout(c);
    forever begin
      t0 = scenario.block * BlockSeconds;
      c.motion.at(t0, p, f, a);
      offset = c.wrap_code(source.code_start + bias + c.true_code_offset(t0, p));
      if (offset > window && offset < window + 500.0) break;
      scenario.run_until(t0 + BlockSeconds);
    end

    // Bit sync as the symbol path's C/A bit records give it: the epoch field of
    // the first value of a bit, one dump after a bit edge, from the source's next
    // epoch and its millisecond
    local_ms = int'(source.next_epoch_chip >>> 32) / 1023;
    edge_epoch = (int'(source.epoch) - (local_ms % 20) + 1) & 16'hFFFF;
    proc.generation_event(c.band, c.channel, c.generation);
    scenario.add_channel(c, ml_loop_firmware::RoutineL1cHandover, ml_loop_firmware::SetL1c,
                         ml_loop_firmware::ModeSoft, doppler + 40.0, 1.0, offset, 0.3, s);
    c.code_start = source.code_start + bias;
    proc.write_ram(ml_loop_firmware::address(c.band, c.channel, ml_loop_firmware::WordDllGain),
                   32'(ml_loop_firmware::shape_dll_gain(c, 1.0)));
    proc.write_ram(ml_loop_firmware::address(c.band, c.channel, ml_loop_firmware::WordSource),
                   32'(ml_loop_firmware::address(source.band, source.channel, 0)));
    for (int i = 0; i < 3; i++)
      proc.write_ram(ml_loop_firmware::extension(c.band, c.channel, i), 32'd0);
    proc.write_ram(ml_loop_firmware::extension(c.band, c.channel,
                                               ml_loop_firmware::ExtensionOverlay), 32'(edge_epoch));

    run_while_routine(c, ml_loop_firmware::RoutineL1cHandover, t0 + 0.5, handed);
    check(handed > 0.0, "the handover did not finish within 0.5 s");
    if (handed < 0.0) handed = t0 + 0.5;
    scenario.run_until(handed + 0.6);
    check_change_record(c, ml_loop_firmware::RoutineL1cCostas, "l1c handover");
    end
    proc.read_ram(ml_loop_firmware::address(c.band, c.channel, ml_loop_firmware::WordCn0), cn0);
    check((cn0[23:16] & ml_loop_firmware::FlagPhase) != 0, "no Costas lock on the pilot");
    locked_at = scenario.block * BlockSeconds;

    // A request for an epoch already passed is late and changes nothing.
    c.overlay_request(c.epoch - 16'd2);
    scenario.run_until(locked_at + 0.05);
    check(c.overlay_late == 1 && c.overlay_installs == 0, "the late overlay request was installed");
    check(routine_of(c) == ml_loop_firmware::RoutineL1cCostas,
          "the routine left Costas without an installed overlay");
    install_epoch = c.epoch + 16'd1;
    c.overlay_request(install_epoch);
    while (c.overlay_installs == 0 && scenario.block * BlockSeconds < locked_at + 0.2)
      scenario.run_until(scenario.block * BlockSeconds + 0.002);
    check(c.overlay_installs == 1, "the overlay request was not installed");
    proc.write_ram(ml_loop_firmware::extension(c.band, c.channel,
                                               ml_loop_firmware::ExtensionOverlay),
                   32'h8000_0000 | 32'(install_epoch));

    // Costas lock point from the truth over the dumps before the install
    phase_sum = 0.0;
    foreach (scenario.dump_history[k]) begin
      ml_loop_dump d = scenario.dump_history[k];
      real t = d.block * BlockSeconds;
      if (d.channel != c.channel) continue;
      if (t > handed && t < handed + 0.1) begin
        real e = (d.code_error < 0.0) ? -d.code_error : d.code_error;
        if (e > code_worst) code_worst = e;
      end
      if (t < locked_at - 0.2) continue;
      phase_sum += d.phase_error - $floor(d.phase_error + 0.25);
      phase_count++;
    end
    lock_phase = phase_sum / ((phase_count > 0) ? phase_count : 1);
    expected_routine = (lock_phase > 0.25) ? ml_loop_firmware::RoutineL1cInverted :
        ml_loop_firmware::RoutineL1cPll;
    run_while_routine(c, ml_loop_firmware::RoutineL1cCostas, locked_at + 0.4, switched);
    check(switched > 0.0, "no change to the PLL after the install");
    if (switched < 0.0) switched = locked_at + 0.4;
    check(routine_of(c) == expected_routine, $sformatf(
          "routine %0d after the install, Costas sits %.2f cycle from the pilot", routine_of(c),
          lock_phase));
    s.settle_s = switched + 0.3;
    if (expected_routine == ml_loop_firmware::RoutineL1cInverted) s.phase_offset = 0.5;
    scenario.run_until(switched + 1.3);
    check_change_record(c, expected_routine, "l1c overlay");

    // Every data symbol after the change, one soft value a dump
    soft_checked = 0;
    soft_wrong = 0;
    soft_missing = 0;
    foreach (scenario.dump_history[k]) begin
      ml_loop_dump d = scenario.dump_history[k];
      int found = 0;
      if (d.channel != c.channel || d.block * BlockSeconds < switched + 0.02) continue;
      foreach (scenario.history[k].softs[j]) begin
        bit [SOFT_BITS-1:0] w = scenario.history[k].softs[j];
        int value = int'($signed(w[SOFT_VALUE_LSB+:16]));
        found++;
        soft_checked++;
        if ((value > 0 ? 1 : -1) != d.symbol_sent || value == 0) soft_wrong++;
      end
      if (found != 1) soft_missing++;
    end
    proc.read_ram(ml_loop_firmware::address(c.band, c.channel, ml_loop_firmware::WordCn0), cn0);
    if (from_ca)
      $display(
          "l1c handover: started %.1f chips off, handed over at %.3f s (%.3f s after the start), worst code %.4f chip in the first 0.1 s",
          offset, handed, handed - t0, code_worst);
    $display(
        "l1c overlay: %0d late and %0d installed requests, Costas %.2f cycle from the pilot, routine %0d at %.2f s",
        c.overlay_late, c.overlay_installs, lock_phase, routine_of(c), switched);
    $display(
        "l1c pll: %0d dumps, rms %.2f deg, slips %0d, flags %02x, code rms %.4f chip, %0d soft values checked, %0d wrong, %0d dumps without one",
        s.dumps, s.rms_degrees(), s.slips, cn0[23:16], s.code_rms(), soft_checked, soft_wrong,
        soft_missing);
    // The estimate is that of the pilot, three quarters of the power, after the
    // wipe-off loss.
    pilot_cn0 = c.cn0_dbhz - 1.2494 - 0.2451;
    $display("l1c pll: C/N0 estimate %.2f dB-Hz, pilot truth %.2f dB-Hz", real'(cn0[15:0]) / 256.0,
             pilot_cn0);
    check(real'(cn0[15:0]) / 256.0 > pilot_cn0 - 1.0 && real'(cn0[15:0]) / 256.0 < pilot_cn0 + 1.0,
          "pilot C/N0 estimate 1 dB or more from the truth");
    report_longest("l1c handover", ml_loop_firmware::RoutineCostas,
                   ml_loop_firmware::RoutineL1cHandover);
    if (from_ca) check(code_worst < 0.1, "code error 0.1 chip or more after the handover");
    check(s.dumps > 90 && s.slips == 0, "cycle slip on the pilot PLL");
    check(s.rms_degrees() < 15.0, "pilot phase error above 15 degrees RMS");
    check(s.code_rms() < 0.05, "pilot code error above 0.05 chip RMS");
    check((cn0[23:16] & ml_loop_firmware::FlagPhase) != 0, "no phase lock on the pilot");
    check(soft_checked > 90 && soft_wrong == 0 && soft_missing == 0,
          "data soft values missing or of the wrong sign");
    check(c.moves_ahead + c.moves_back == 0, "code moved on the main peak");
  endtask

  task run(string name);
    real cn0 = 45.0;
    real seconds = 60.0;
    test_name = name;
    void'($value$plusargs("cn0=%f", cn0));
    void'($value$plusargs("seconds=%f", seconds));
    // loop_cycles measures the offset from the fetch of the first instruction
    // to its execution, which the specification leaves open, as 3.
    proc.model.execute_offset = 3;
    void'($value$plusargs("execute_offset=%d", proc.model.execute_offset));
    start($sformatf("%s_%0d", name, int'(cn0 * 10.0)));
    case (name)
      "uc2_short": begin
        test_dynamics(45.0, 4.0);
      end
      "uc2": test_dynamics(cn0, seconds);
      "bandwidth": test_bandwidth($test$plusargs("seconds=") ? seconds : 20.0);
      "zero_doppler": test_zero_doppler();
      "code_loop": test_code_loop(1'b0);
      "code_loop_gated": test_code_loop(1'b1);
      "pull_in": test_pull_in();
      "detectors": test_detectors();
      "xcorr": test_xcorr();
      "refusals": test_refusals();
      "burst": test_burst();
      "l1c_burst": test_burst(1'b1);
      "l2_detect": test_l2_detect();
      "stale": test_stale();
      "cycles": test_cycles();
      "limits": test_limits();
      "handover_cl": test_handover_cl();
      "handover_l2": test_handover_aided(ML_BAND_L2);
      "handover_l5": test_handover_aided(ML_BAND_L5);
      "l1c_uc2_short": test_l1c_dynamics(45.0, 4.0);
      "l1c_uc2": test_l1c_dynamics(cn0, seconds);
      "l1c_side_peak": test_l1c_side_peak();
      "l1c_handover": test_l1c_handover(1'b1);
      "l1c_switch": test_l1c_handover(1'b0);
      "random": begin
        for (int b = 0; b < ML_BANDS; b++)
        for (int c = 0; c < 4; c++) proc.generation_event(b, c, 1);
        test_random_programs();
      end
      default: check(0, {"unknown test ", name});
    endcase
    finish_checks();
    $display("routines checked against the model: %0d, longest %0d cycles", proc.routines_checked,
             proc.max_rtl_cycles);
    if (errors == 0 && proc.errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors + proc.errors);
  endtask
endclass
