// AIDED SEARCH SETTINGS
localparam real TrackRate = 20.46e6;
localparam int AidedBins = 5;
localparam int CmSpacing = 13;  // 25.4 Hz at 2.046 Msps
localparam int L5Spacing = 51;  // 995.1 Hz at 20.46 Msps
localparam int CmPeriodChips = 20460;  // composite chips of one CM period
localparam int L5PeriodChips = 10230;

// Aided job of one satellite, bins centred on the expected Doppler
function automatic ml_acq_job make_aided_job(int mode, int prn, int arm, int code_phase,
                                             int unsigned start, real centre_hz, int spacing,
                                             real stream_rate);
  int band = (mode == ACQ_MODE_CM) ? 1 : 2;
  int profile_index = (mode == ACQ_MODE_CM) ? ml_test_profiles::ProfileL2c :
      ml_test_profiles::ProfileL5;
  real spacing_hz = real'(spacing) / 1048576.0 * stream_rate;
  real first_hz = centre_hz - real'(AidedBins / 2) * spacing_hz;
  int first_bin = int'(first_hz / stream_rate * 16777216.0);
  ml_acq_job job = make_job(
      band, profile_index, arm, prn, 0, start, first_bin, spacing, AidedBins, 1, code_phase
  );
  job.set(0, ACQ_MODE_LSB, ACQ_MODE_BITS, mode);
  job.set(1, ACQ_COHERENT_LSB, ACQ_COHERENT_BITS, (mode == ACQ_MODE_CM) ? 20 : 1);
  return job;
endfunction

// One satellite whose code reaches composite chip code_phase at snapshot sample lag of a
// snapshot that begins at stream sample first
function automatic ml_acq_signal aided_signal(int profile_index, int prn, real cn0, real doppler,
                                              real stream_rate, int code_phase, real lag,
                                              longint first);
  ml_acq_signal signal = new(profile_index, prn, $urandom);
  real period;
  signal.sample_rate = stream_rate;
  signal.cn0_dbhz = cn0;
  signal.doppler = doppler;
  signal.carrier_phase = real'($urandom % 1000) / 1000.0;
  signal.noise_sigma = 3.0;
  period = real'(signal.period_chips());
  signal.code_delay = real'(code_phase) - lag / (stream_rate / signal.chip_rate()) -
      signal.chip_rate() * real'(first) / stream_rate;
  signal.code_delay -= period * $floor(signal.code_delay / period);
  return signal;
endfunction

// Peak of a completed aided record against the satellite. The replica's chip code_phase is
// centred at lag (code_phase - position) x samples a chip + 1/2, with position the code phase
// at snapshot sample 0.
task automatic check_aided_peak(string name, ml_acq_job job, ml_acq_signal signal, real stream_rate,
                                int period_chips, longint search_limit);
  ml_acq_record_t record = seen[seen.size()-1].bits;
  real samples_per_chip = stream_rate / signal.chip_rate();
  real position = signal.code_phase(longint'(snapshot_first_last));
  real lag_true, lag_error, bin_error, spacing_hz;
  int lag, bin;

  check(ml_acq_model::record_status(record) == ACQ_STATUS_OK, $sformatf(
        "%s job ended with status %0d", name, ml_acq_model::record_status(record)));
  if (ml_acq_model::record_status(record) != ACQ_STATUS_OK) return;

  lag = ml_acq_model::peak_lag(record, 0);
  bin = ml_acq_model::peak_bin(record, 0);
  lag_true = real'(job.code_phase()) - position;
  lag_true -= real'(period_chips) * $floor(lag_true / real'(period_chips));
  lag_true   = lag_true * samples_per_chip + 0.5;
  lag_error  = (real'(lag) - lag_true) / samples_per_chip;
  spacing_hz = bin_frequency(job, 1, stream_rate) - bin_frequency(job, 0, stream_rate);
  bin_error  = (signal.doppler - bin_frequency(job, bin, stream_rate)) / spacing_hz;

  $display(
      "%s: arm %0d doppler %.1f Hz, peak lag %0d bin %0d (%.1f Hz), true lag %.2f, error %.3f chip, %.2f bin, peak %0d second %0d noise %0d",
      name, job.arm(), signal.doppler, lag, bin, bin_frequency(job, bin, stream_rate), lag_true,
      lag_error, bin_error, ml_acq_model::peak_power(record, 0), ml_acq_model::peak_power(record, 1
      ), ml_acq_model::noise_mean(record));
  $display("%s: start %0d, search %0d cycles, %.3f ms from the last snapshot sample, limit %.1f ms",
           name, ml_acq_model::record_start(record), search_cycles_last,
           real'(search_cycles_last) / CoreClock * 1.0e3, real'(search_limit) / CoreClock * 1.0e3);

  check(lag_true < real'(ACQ_LAGS), $sformatf("%s stimulus puts the code outside the window", name
        ));
  check(lag_error >= -0.5 && lag_error <= 0.5, $sformatf(
        "%s peak at lag %0d, the code is at lag %.2f", name, lag, lag_true));
  check(bin_error >= -0.5 && bin_error <= 0.5, $sformatf(
        "%s peak in bin %0d, the signal is %.2f bins from it", name, bin, bin_error));
  check(search_cycles_last <= search_limit, $sformatf(
        "%s search took %0d cycles (%.3f ms), limit %.1f ms",
        name,
        search_cycles_last,
        real'(search_cycles_last) / CoreClock * 1.0e3,
        real'(search_limit) / CoreClock * 1.0e3
        ));
endtask

// AIDED CM
// One CM period of L2C on band 1 with CL in the odd slots. The bins are centred within a
// fifth of a bin of the signal, and the replica starts a few hundred chips after a symbol
// edge unless the data are off. The C/N0 keeps the neighbouring bin three sigma below.
task automatic test_aided_cm(int seed);
  int prn = 1 + int'($urandom % 32);
  real spacing_hz = real'(CmSpacing) / 1048576.0 * AcqRate;
  real doppler = uniform(-4000.0, 4000.0);
  real centre = doppler + uniform(-0.2, 0.2) * spacing_hz;
  real lag = uniform(100.0, 1900.0);
  bit data_on = !$test$plusargs("data_off");
  int code_phase = data_on ? int'($urandom % 300) : int'($urandom % (1 << ACQ_PHASE_BITS));
  bit from_loop = (seed % 2) == 0;
  int ahead = 40;
  longint first = longint'(acq_count) + ahead;
  int unsigned length;
  ml_acq_job job;

  signals[1] = aided_signal(
      ml_test_profiles::ProfileL2c,
      prn,
      uniform(
          47.0, 49.0
      ),
      doppler,
      AcqRate,
      code_phase,
      lag,
      first
  );
  signals[1].data_on = data_on;
  length = 32'(first) + 2 * ACQ_SNAPSHOT_SAMPLES;
  signals[1].fill(length, acq_data[1]);
  sprinkle_marks(1, 50);

  job = make_aided_job(ACQ_MODE_CM, prn, ML_ARM_DATA, code_phase,
                       (ACQ_CM_START_SPAN * index_ahead(ahead)) & StartMask, centre, CmSpacing,
                       AcqRate);
  check(model.check(job) == ACQ_STATUS_OK, "aided CM job fails the model's checks");
  post(job, from_loop);
  wait_records(records_checked + 1);
  if (seen.size() == 0) return;
  check_aided_peak("aided CM", job, signals[1], AcqRate, CmPeriodChips, CmSearchLimit);
endtask

// AIDED L5
// Two jobs on band 2 from the tracking stream, the first on a start index and the second
// with now set, one on I5 and one on Q5. Each snapshot begins a whole number of L5 periods
// after the planned one, so the replica starts a few hundred chips after an epoch.
task automatic test_aided_l5(int seed);
  int prn = 1 + int'($urandom % 32);
  real spacing_hz = real'(L5Spacing) / 1048576.0 * TrackRate;
  real doppler = uniform(-4000.0, 4000.0);
  real centre = doppler + uniform(-0.25, 0.25) * spacing_hz;
  real lag = uniform(100.0, 1900.0);
  int code_phase = int'($urandom % 300);
  int ahead = 60;
  longint period = 2 * L5PeriodChips;
  longint first = longint'(track_count) + ahead;
  longint later = first;
  int unsigned length = 32'(first + 8 * period) + ACQ_SNAPSHOT_SAMPLES;
  int arm = int'($urandom % 2);
  ml_acq_job job;

  signals[2] = aided_signal(
      ml_test_profiles::ProfileL5,
      prn,
      uniform(
          50.0, 52.0
      ),
      doppler,
      TrackRate,
      code_phase,
      lag,
      first
  );
  signals[2].fill(length, track_data[2]);
  sprinkle_track_marks(2, 100);

  job = make_aided_job(
      ACQ_MODE_L5,
      prn,
      arm,
      code_phase,
      stream_index(
          1, first
      ) & StartMask,
      centre,
      L5Spacing,
      TrackRate
  );
  check(model.check(job) == ACQ_STATUS_OK, "aided L5 job fails the model's checks");
  post(job, seed % 2 == 1);
  wait_records(records_checked + 1);
  if (seen.size() == 0) return;
  check_aided_peak("aided L5", job, signals[2], TrackRate, L5PeriodChips, L5SearchLimit);

  // Second job posted just before the next free period start
  while (later < longint'(track_count) + 4) later += period;
  check(later + ACQ_SNAPSHOT_SAMPLES < longint'(length), "aided L5 stimulus too short");
  while (longint'(track_count) < later - 2) @(negedge clk);
  job = make_aided_job(ACQ_MODE_L5, prn, 1 - arm, code_phase, 0, centre, L5Spacing, TrackRate);
  job.set(0, ACQ_NOW_BIT, 1, 1);
  post(job, seed % 2 == 0);
  wait_records(records_checked + 1);
  check_aided_peak("aided L5", job, signals[2], TrackRate, L5PeriodChips, L5SearchLimit);
endtask

// AIDED SATURATION
// A silent first window sets the reference exponent low, so the products of a strong signal in
// later windows are shifted up and the frequency-domain sum clamps.
task automatic test_aided_saturation();
  longint first = longint'(track_count) + 40;
  int unsigned length = 32'(first) + ACQ_SNAPSHOT_SAMPLES;
  ml_acq_job job;

  signals[2] =
      aided_signal(ml_test_profiles::ProfileL5, 9, 75.0, 500.0, TrackRate, 0, 300.0, first);
  signals[2].fill(length, track_data[2]);
  for (int i = 0; i < ACQ_FFT_POINTS; i++) track_data[2][first+i] = {4'h8, 4'($urandom)};
  job = make_aided_job(
      ACQ_MODE_L5,
      9,
      ML_ARM_PILOT,
      0,
      stream_index(
          1, first
      ) & StartMask,
      500.0,
      L5Spacing,
      TrackRate
  );
  post(job, 1);
  wait_records(records_checked + 1);
  check(expected_last[ACQ_REC_SATURATED_BIT] == 1,
        "aided saturation case did not saturate in the model");
  check_counters();
endtask

// AIDED JOB CHECKS
// Each case names the status it expects from the check order of the specification.
task automatic test_aided_rejects();
  ml_acq_job job;
  ml_acq_job jobs[$];
  int expected_status[$];
  int expected = records_checked;

  for (int kind = 0; kind < 22; kind++) begin
    int mode = (kind % 2 == 0) ? ACQ_MODE_CM : ACQ_MODE_L5;
    int status;
    job = make_aided_job(
        mode,
        1 + $urandom % 32,
        ML_ARM_DATA,
        $urandom % 1000,
        0,
        0.0,
        mode == ACQ_MODE_CM ? CmSpacing : L5Spacing,
        mode == ACQ_MODE_CM ? AcqRate : TrackRate
    );
    job.set(0, ACQ_NOW_BIT, 1, 1);
    case (kind / 2)
      0: begin
        job.set(0, ACQ_BAND_LSB, 2, mode == ACQ_MODE_CM ? 2 : 1);
        status = ACQ_STATUS_BAD_MODE;
      end
      1: begin
        job.set(0, ACQ_BAND_LSB, 2, 0);
        status = ACQ_STATUS_BAD_MODE;
      end
      2: begin
        job.set(0, ACQ_BAND_LSB, 2, 3);
        status = ACQ_STATUS_BAD_BAND;
      end
      3: begin
        job.set(5, ACQ_BINS_LSB, ACQ_BINS_BITS,
                ACQ_AIDED_BINS_MAX + 1 + $urandom % (ACQ_BINS_MAX - ACQ_AIDED_BINS_MAX));
        status = ACQ_STATUS_BAD_BINS;
      end
      4: begin
        job.set(5, ACQ_BINS_LSB, ACQ_BINS_BITS, 0);
        status = ACQ_STATUS_BAD_BINS;
      end
      5: begin
        job.set(1, ACQ_COHERENT_LSB, ACQ_COHERENT_BITS, mode == ACQ_MODE_CM ? 1 : 20);
        status = ACQ_STATUS_BAD_LENGTH;
      end
      6: begin
        job.set(0, ACQ_NONCOHERENT_LSB, ACQ_NONCOHERENT_BITS,
                mode == ACQ_MODE_CM ? 2 + $urandom % 30 :
                ACQ_L5_NONCOHERENT_MAX + 1 + $urandom % (31 - ACQ_L5_NONCOHERENT_MAX));
        status = ACQ_STATUS_BAD_LENGTH;
      end
      7: begin
        job.set(0, ACQ_NONCOHERENT_LSB, ACQ_NONCOHERENT_BITS, 0);
        status = ACQ_STATUS_BAD_LENGTH;
      end
      8: begin
        job.set(0, ACQ_PROFILE_LSB, 2,
                mode == ACQ_MODE_CM ? ml_test_profiles::ProfileL5 : ml_test_profiles::ProfileL2c);
        status = ACQ_STATUS_BAD_PROFILE;
      end
      9: begin
        job.set(0, ACQ_PROFILE_LSB, 2, ml_test_profiles::ProfileCa);
        job.set(0, ACQ_ARM_BIT, 1, ML_ARM_PILOT);
        status = ACQ_STATUS_BAD_PROFILE;
      end
      // Bins are checked before the length
      default: begin
        job.set(5, ACQ_BINS_LSB, ACQ_BINS_BITS, ACQ_AIDED_BINS_MAX + 1);
        job.set(1, ACQ_COHERENT_LSB, ACQ_COHERENT_BITS, 2);
        status = ACQ_STATUS_BAD_BINS;
      end
    endcase
    check(model.check(job) == 4'(status), $sformatf(
          "model gives status %0d to aided case %0d, expected %0d", model.check(job), kind, status
          ));
    jobs.push_back(job);
    expected_status.push_back(status);
  end

  foreach (jobs[n]) begin
    post(jobs[n], n % 3 == 1);
    expected++;
    wait_records(expected, 5000);
    check(ml_acq_model::record_status(seen[seen.size()-1].bits) == 4'(expected_status[n]),
          $sformatf(
          "aided case %0d ended with status %0d, expected %0d",
          n,
          ml_acq_model::record_status(
              seen[seen.size()-1].bits
          ),
          expected_status[n]
          ));
  end

  // A start index of the tracking stream that has passed
  job = make_aided_job(ACQ_MODE_L5, 4, ML_ARM_DATA, 0, track_index_ahead(-500), 0.0, L5Spacing,
                       TrackRate);
  post(job, 1);
  expected++;
  wait_records(expected, 10 * TrackCycles);
  check(ml_acq_model::record_status(seen[seen.size()-1].bits) == ACQ_STATUS_LATE,
        "aided L5 job with a past tracking index not LATE");

  // Aided CM starts in tracking samples: ten or more behind the next acquisition sample
  // is LATE
  job = make_aided_job(ACQ_MODE_CM, 6, ML_ARM_DATA, 0,
                       (ACQ_CM_START_SPAN * index_ahead(0) - 10 - $urandom % 5000) & StartMask,
                       0.0, CmSpacing, AcqRate);
  post(job, 0);
  expected++;
  wait_records(expected, 3 * SampleCycles);
  check(ml_acq_model::record_status(seen[seen.size()-1].bits) == ACQ_STATUS_LATE,
        "aided CM job with a start ten tracking samples behind not LATE");

  // A legal aided job of five bins ended by CANCEL while capturing
  job = make_aided_job(ACQ_MODE_L5, 3, ML_ARM_PILOT, 0, 0, 0.0, L5Spacing, TrackRate);
  job.set(0, ACQ_NOW_BIT, 1, 1);
  check(model.check(job) == ACQ_STATUS_OK, "aided L5 job of five bins fails the model's checks");
  post(job, 0);
  repeat (200 * TrackCycles) @(negedge clk);
  reg_write(ACQ_REG_CANCEL, $urandom);
  expected++;
  wait_records(expected, 2 * SampleCycles);
  check(ml_acq_model::record_status(seen[seen.size()-1].bits) == ACQ_STATUS_CANCELLED,
        "aided L5 job not cancelled while capturing");
  check_counters();
endtask
