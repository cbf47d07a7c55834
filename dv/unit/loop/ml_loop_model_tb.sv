module ml_loop_model_tb;
  import ml_loop_dv_pkg::*;

  int errors = 0;
  string test_name;

  task automatic check(bit condition, string message);
    if (!condition) begin
      errors++;
      $display("error: %s", message);
    end
  endtask

  // CORRELATOR STATISTICS
  // Open loop at a fixed phase, frequency and code error: means, noise and shapes
  // of the dumps against their closed forms.
  task automatic test_stats();
    ml_loop_corr_channel c = new(ML_BAND_L1, 3, SIGNAL_CA);
    ml_loop_dump dumps[$];
    real tau = 0.2;
    real expected_amp, expected_sigma, mean_i, mean_q, var_n, var_p, mean_e, mean_l, mean_g;
    int n = 0;
    c.motion   = new(0.1, 0.0, 0.0);
    c.dump_ms  = 1;
    c.cn0_dbhz = 45.0;
    set_standard_layout(c, 128, 26);
    c.symbol_ms = 0;
    c.activate(0, tau, 0.1, 0, c.nominal_code_rate());
    // The code rate word is rounded, so the code error drifts by less than 1e-8
    // chip per sample.
    mean_i = 0;
    mean_q = 0;
    var_n  = 0;
    var_p  = 0;
    mean_e = 0;
    mean_l = 0;
    mean_g = 0;
    for (int unsigned b = 0; b < 40 * 400; b++) c.run_block(b, dumps);
    foreach (dumps[k]) begin
      ml_loop_dump d = dumps[k];
      if (k == 0) continue;
      n++;
      mean_i += dump_corr_i(d.record, CorrPrompt);
      mean_q += dump_corr_q(d.record, CorrPrompt);
      mean_e += dump_corr_i(d.record, CorrEarly);
      mean_l += dump_corr_i(d.record, CorrLate);
      mean_g += dump_corr_i(d.record, CorrGated);
      var_n += real'(dump_corr_i(
          d.record, CorrNoise
      )) ** 2 + real'(dump_corr_q(
          d.record, CorrNoise
      )) ** 2;
    end
    mean_i /= n;
    mean_q /= n;
    mean_e /= n;
    mean_l /= n;
    mean_g /= n;
    var_n /= 2 * n;
    expected_amp   = c.amplitude() * 2.1735 * 20460.0 * (1.0 - tau);
    expected_sigma = $sqrt(20460.0) * 2.2360680 * c.sample_sigma;
    $display("stats: dumps %0d prompt %.0f %.0f expected %.0f, noise sigma %.1f expected %.1f", n,
             mean_i, mean_q, expected_amp, $sqrt(var_n), expected_sigma);
    $display("stats: early %.0f late %.0f gated %.0f", mean_e, mean_l, mean_g);
    check(n >= 390, "too few dumps");
    check($sqrt(mean_i ** 2 + mean_q ** 2) > 0.97 * expected_amp && $sqrt(mean_i ** 2 + mean_q ** 2
          ) < 1.03 * expected_amp, "prompt amplitude");
    check($sqrt(var_n) > 0.95 * expected_sigma && $sqrt(var_n) < 1.05 * expected_sigma,
          "noise sigma");
    check(mean_q / mean_i > $tan(6.2831853 * 0.1) * 0.95 && mean_q / mean_i < $tan(6.2831853 * 0.1
          ) * 1.05, "prompt phase");
    // Early at +0.5 chip sees 1 - 0.3, late 1 - 0.7, gated 2 x 26/256 clamped.
    check(mean_e / mean_i > 0.70 / 0.8 * 0.95 && mean_e / mean_i < 0.70 / 0.8 * 1.05,
          "early shape");
    check(mean_l / mean_i > 0.30 / 0.8 * 0.9 && mean_l / mean_i < 0.30 / 0.8 * 1.1, "late shape");
    check(
        mean_g / mean_i > 2.0 * 26 / 256 / 0.8 * 0.9 && mean_g / mean_i < 2.0 * 26 / 256 / 0.8 * 1.1,
        "gated shape");
  endtask

  // REAL-ARITHMETIC PLL THROUGH THE DYNAMICS
  // The model and the reference loop closed on each other, against the theory.
  // L1C CORRELATOR STATISTICS
  // Open loop on the L1C layout at zero code error with the overlay wiped. The
  // TMBOC correlation is 29/33 of the BOC(1,1) one, 1 - 3 |d| out to half a chip,
  // plus 4/33 of the BOC(6,1) one, 1 - 23 |d| out to 1/12 chip and 1/2 at half a
  // chip, where the two subcarriers line up again. The BOC(1,1)-only reference
  // sees none of the BOC(6,1) chips at zero error.
  task automatic test_l1c_stats();
    ml_loop_corr_channel c = new(ML_BAND_L1, 3, SIGNAL_L1C);
    ml_loop_dump dumps[$];
    bit [31:0] lanes[4];
    real share = 4.0 / 33.0;
    real ratio[ML_CORRELATORS];
    real expected[ML_CORRELATORS];
    real sum[ML_CORRELATORS];
    real noise_pp = 0.0, noise_vv = 0.0, noise_pv = 0.0, data = 0.0, expected_amp, rho;
    int n = 0;
    c.motion = new(0.0, 0.0, 0.0);
    c.dump_ms = 10;
    c.cn0_dbhz = 45.0;
    c.overlay_aligned = 1'b1;
    // The true code follows the rounded code rate word, so the code error stays 0.
    c.extra_code_rate = (real'(c.nominal_code_rate()) / 4294967296.0 - c.chip_rate / 20.46e6) *
        20.46e6;
    ml_loop_firmware::l1c_layout_words(lanes);
    for (int i = 0; i < 4; i++) c.write_lane(4 + i, lanes[i]);
    c.activate(0, 0.0, 0.0, 0, c.nominal_code_rate());
    foreach (sum[k]) sum[k] = 0.0;
    for (int unsigned b = 0; b < 40 * 4000; b++) c.run_block(b, dumps);
    expected_amp = c.amplitude() * 2.1735 * 204600.0;
    foreach (dumps[k]) begin
      ml_loop_dump d = dumps[k];
      if (k == 0) continue;
      n++;
      for (int j = 0; j < ML_CORRELATORS; j++) sum[j] += dump_corr_i(d.record, j);
      data += dump_corr_i(d.record, CorrDataPrompt) * d.symbol_sent;
    end
    foreach (dumps[k]) begin
      ml_loop_dump d = dumps[k];
      real np, nv;
      if (k == 0) continue;
      np = dump_corr_i(d.record, CorrPrompt) - sum[CorrPrompt] / n;
      nv = dump_corr_i(d.record, 5) - sum[5] / n;
      noise_pp += np * np;
      noise_vv += nv * nv;
      noise_pv += np * nv;
    end
    rho = noise_pv / $sqrt(noise_pp * noise_vv);
    expected[0] = 1.0;
    expected[1] = (1.0 - share) * (1.0 - 3.0 / 16.0) + share * (1.0 - 23.0 / 16.0);
    expected[2] = expected[1];
    expected[3] = 1.0 - share;
    expected[5] = (1.0 - share) * -0.5 + share * 0.5;
    expected[6] = expected[5];
    for (int j = 0; j < ML_CORRELATORS; j++) ratio[j] = sum[j] / sum[CorrPrompt];
    $display("l1c stats: dumps %0d pilot prompt %.0f expected %.0f, data prompt %.0f expected %.0f",
             n, sum[CorrPrompt] / n, 0.8660254 * expected_amp, data / n, 0.5 * expected_amp);
    $display("l1c stats: early %.4f (%.4f) late %.4f BOC(1,1)-only %.4f (%.4f) very early %.4f (%.4f) very late %.4f, noise %.4f",
             ratio[1], expected[1], ratio[2], ratio[3], expected[3], ratio[5], expected[5],
             ratio[6], ratio[7]);
    $display("l1c stats: noise correlation of prompt and very early %.3f, expected %.3f", rho,
             expected[5]);
    check(n >= 390, "too few dumps");
    check(sum[CorrPrompt] / n > 0.97 * 0.8660254 * expected_amp &&
          sum[CorrPrompt] / n < 1.03 * 0.8660254 * expected_amp, "pilot prompt amplitude");
    check(data / n > 0.95 * 0.5 * expected_amp && data / n < 1.05 * 0.5 * expected_amp,
          "data prompt amplitude");
    foreach (expected[j])
    if (j == 1 || j == 2 || j == 3 || j == 5 || j == 6)
      check(ratio[j] > expected[j] - 0.01 && ratio[j] < expected[j] + 0.01, $sformatf(
            "correlator %0d at %.4f of the prompt, closed form %.4f", j, ratio[j], expected[j]));
    check(ratio[7] > -0.01 && ratio[7] < 0.01, "noise correlator sees the signal");
    check(rho > expected[5] - 0.1 && rho < expected[5] + 0.1, "noise correlation of the references");
  endtask

  task automatic test_pll(real cn0, real seconds);
    ml_loop_corr_channel c = new(ML_BAND_L2, 5, SIGNAL_L2C);
    ml_loop_ref loop_ref = new(1227.60e6, 1.023e6);
    ml_loop_dump dumps[$];
    real sum = 0.0, lock_cycle = 0.0, theory, dyn, rms;
    int count = 0, slips = 0;
    int  dump_ms = 10;
    real dump_s;
    real a3 = 0.85, b3 = 1.95;
    void'($value$plusargs("dump_ms=%d", dump_ms));
    void'($value$plusargs("a3=%f", a3));
    void'($value$plusargs("b3=%f", b3));
    dump_s = dump_ms * 1.0e-3;
    c.motion = ml_loop_motion::swing(1500.0, 29.8, 9.6, 2.0, seconds + 1.0, 0.5);
    c.dump_ms = dump_ms;
    c.cn0_dbhz = cn0;
    set_standard_layout(c, 128, 26);
    void'($value$plusargs("bw=%f", loop_ref.bandwidth));
    loop_ref.a3 = a3;
    loop_ref.b3 = b3;
    loop_ref.reset(1500.0);
    c.activate(0, 0.05, 0.02, ml_loop_corr_channel::hz_to_rate(1500.0), c.nominal_code_rate());
    for (int unsigned b = 0; real'(b) * 512 / 20.46e6 < seconds; b++) begin
      c.run_block(b, dumps);
      while (dumps.size() > 0) begin
        ml_loop_dump d = dumps.pop_front();
        real pi = dump_corr_i(d.record, CorrPrompt);
        real pq = dump_corr_q(d.record, CorrPrompt);
        real f = loop_ref.carrier_step(pi, pq, dump_s);
        real ce = loop_ref.code_error(
            dump_corr_i(
                d.record, CorrEarly
            ),
            dump_corr_q(
                d.record, CorrEarly
            ),
            dump_corr_i(
                d.record, CorrLate
            ),
            dump_corr_q(
                d.record, CorrLate)
        );
        real cr = loop_ref.code_step(ce, f);
        c.nco_update(ml_loop_corr_channel::hz_to_rate(f),
                     32'(longint'(cr / 20.46e6 * 4294967296.0)), 16'(d.block + 8));
        if (real'(d.block) * 512 / 20.46e6 > 1.0) begin
          real e = d.phase_error - lock_cycle;
          if (count == 0) begin
            lock_cycle = $floor(d.phase_error + 0.5);
            e = d.phase_error - lock_cycle;
          end
          if (e > 0.5 || e < -0.5) begin
            slips++;
            lock_cycle = $floor(d.phase_error + 0.5);
            e = d.phase_error - lock_cycle;
          end
          sum += e * e;
          count++;
        end
      end
    end
    dyn = ml_loop_theory::dynamic_mean_square(c.motion, 8.0, 1.0, seconds);
    theory = $sqrt(ml_loop_theory::thermal_jitter(8.0, cn0 - 3.0103 - 0.2451, dump_s) + dyn);
    rms = 6.2831853 * $sqrt(sum / count);
    $display("pll %.1f dB-Hz: %0d dumps, rms %.2f deg, theory %.2f deg (dynamic %.2f), slips %0d",
             cn0, count, rms * 57.29578, theory * 57.29578, $sqrt(dyn) * 57.29578, slips);
    check(slips == 0, "cycle slip");
    check(rms < 1.2 * theory && rms > 0.8 * theory, "rms phase error against theory");
  endtask

  real seconds = 10.0;

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "stats";
    void'($value$plusargs("seconds=%f", seconds));
    case (test_name)
      "stats": test_stats();
      "l1c_stats": test_l1c_stats();
      "pll": begin
        test_pll(45.0, seconds);
        test_pll(28.0, seconds);
      end
      default: check(0, {"unknown test ", test_name});
    endcase
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end
endmodule
