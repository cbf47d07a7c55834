// AIDED JOB TIMING
localparam int L5JobLimit = 18_618_600;  // 35 ms from the first sample of millisecond 0
localparam int MillisecondSamples = ACQ_L5_SPACING;

// Drift field for a code whose period lasts period_samples tracking samples
function automatic int drift_for(real period_samples);
  int drift = int'($floor(32.0 * (3.0 * period_samples - real'(ACQ_L5_SPACING)) + 0.5));
  return (drift < -16) ? -16 : (drift > 15) ? 15 : drift;
endfunction

// Aided L5 job of count milliseconds whose millisecond 0 begins at tracking sample first
function automatic ml_acq_job make_l5_ms_job(int prn, int arm, int code_phase, longint first,
                                             real centre, int count, ml_acq_signal signal);
  ml_acq_job job = make_aided_job(
      ACQ_MODE_L5, prn, arm, code_phase, stream_index(1, first) & StartMask, centre, L5Spacing,
      TrackRate
  );
  real period = real'(L5PeriodChips) / signal.chip_rate() * TrackRate;
  job.set(0, ACQ_NONCOHERENT_LSB, ACQ_NONCOHERENT_BITS, count);
  job.set(3, ACQ_DRIFT_LSB, ACQ_DRIFT_BITS, drift_for(period));
  return job;
endfunction

// L5 signal on band 2 covering count milliseconds from tracking sample first
function automatic ml_acq_signal l5_ms_signal(int prn, real cn0, real doppler, int code_phase,
                                              real lag, longint first, int count);
  ml_acq_signal signal = aided_signal(
      ml_test_profiles::ProfileL5, prn, cn0, doppler, TrackRate, code_phase, lag, first
  );
  int unsigned length = 32'(first) + MillisecondSamples * count + ACQ_SNAPSHOT_SAMPLES;
  signal.fill(length, track_data[2]);
  signals[2] = signal;
  return signal;
endfunction

// AIDED L5 OVER SEVERAL MILLISECONDS
// A job of N milliseconds (+milliseconds, 3 unless given) with a Doppler large enough that
// the drift field is not 0. The scoreboard checks every capture start against the rule
// of the specification. Here the peak is checked against the signal in millisecond 0, and
// the code lag of millisecond n must stay within half a sample of millisecond 0's, plus
// the rounding of the drift field (n / 64), which a drift of 0 would exceed after a few
// milliseconds. The job is checked against its time limits.
task automatic test_aided_l5_ms(int seed);
  int count = 3;
  real cn0 = 50.0;
  int prn = 1 + int'($urandom % 32);
  real doppler = (($urandom % 2) ? 1.0 : -1.0) * uniform(3000.0, 6000.0);
  real spacing_hz = real'(L5Spacing) / 1048576.0 * TrackRate;
  real centre = doppler + uniform(-0.25, 0.25) * spacing_hz;
  real lag = uniform(100.0, 1900.0);
  int code_phase = int'($urandom % 300);
  int arm = int'($urandom % 2);
  longint first = longint'(track_count) + 60;
  real lag_first = 0.0;
  ml_acq_signal signal;
  ml_acq_job job;
  real lag_error, bin_error;
  bit hit;

  void'($value$plusargs("milliseconds=%d", count));
  void'($value$plusargs("cn0=%f", cn0));
  signal = l5_ms_signal(prn, cn0, doppler, code_phase, lag, first, count);
  job = make_l5_ms_job(prn, arm, code_phase, first, centre, count, signal);
  check(expected_check(job) == ACQ_STATUS_OK, "aided L5 job of several milliseconds refused");
  post(job, seed % 2 == 1);
  wait_records(records_checked + 1, L5JobLimit + 2_000_000);
  if (seen.size() == 0 || millisecond_first.size() != count) return;

  foreach (millisecond_first[n]) begin
    real position = signal.code_phase(longint'(millisecond_first[n]));
    real lag_true = real'(code_phase) - position;
    lag_true -= real'(L5PeriodChips) * $floor(lag_true / real'(L5PeriodChips));
    lag_true = lag_true * TrackRate / signal.chip_rate() + 0.5;
    if (n == 0) lag_first = lag_true;
    $display("aided L5 %0d ms: drift %0d, millisecond %0d from stream sample %0d, code lag %.3f",
             count, job_drift(job), n, millisecond_first[n], lag_true);
    check(((lag_true > lag_first) ? lag_true - lag_first : lag_first - lag_true) <=
          0.5 + real'(n) / 64.0 + 0.01, $sformatf(
          "code lag of millisecond %0d is %.3f samples from millisecond 0's", n,
          lag_true - lag_first));
  end
  aided_placement(job, signal, ACQ_MODE_L5, lag_error, bin_error);
  hit = lag_error >= -0.5 && lag_error <= 0.5 && bin_error >= -1.0 && bin_error <= 1.0;
  $display(
      "AIDED TRIAL seed=%0d mode=l5x%0d hit=%0d lag_error_chips=%.3f bin_error=%.2f prn=%0d arm=%0d cn0=%.1f doppler=%.1f job_ms=%.3f | %s",
      seed, count, hit, lag_error, bin_error, prn, arm, cn0, doppler,
      real'(job_cycles_last) / CoreClock * 1.0e3, describe(seen[seen.size()-1].bits));
  if ($test$plusargs("require_hit"))
    check_aided_peak("aided L5 ms", job, signal, TrackRate, L5PeriodChips, L5SearchLimit);
  else
    check(search_cycles_last <= L5SearchLimit, $sformatf(
          "aided L5 ms search took %0d cycles from the last sample", search_cycles_last));
  $display("aided L5 %0d ms: job %0d cycles (%.3f ms) from the first sample of millisecond 0, limit %.1f ms",
           count, job_cycles_last, real'(job_cycles_last) / CoreClock * 1.0e3,
           real'(L5JobLimit) / CoreClock * 1.0e3);
  check(job_cycles_last <= L5JobLimit, $sformatf(
        "aided L5 job of %0d ms took %0d cycles", count, job_cycles_last));
endtask

// RESET AND CANCEL IN A LATER MILLISECOND
// A three-millisecond job is ended by a core reset at a random point of millisecond 1 or 2
// (waiting, capturing or searching), or by a CANCEL while millisecond 1 or 2 waits or
// captures, after one CANCEL in the search of millisecond 0 that must have no effect. A
// one-millisecond job then runs bit exact against the model.
task automatic test_aided_ms_end(int seed);
  for (int round = 0; round < 2; round++) begin
    bit by_reset = (round == 0) ^ (seed % 2 == 1);
    int prn = 1 + int'($urandom % 32);
    real doppler = uniform(-4000.0, 4000.0);
    int code_phase = int'($urandom % 300);
    longint first = longint'(track_count) + 60;
    int later = 1 + int'($urandom % 2);
    longint later_first;
    int records = records_checked;
    ml_acq_signal signal;
    ml_acq_job job;
    bit [31:0] value;

    signal = l5_ms_signal(prn, 50.0, doppler, code_phase, uniform(100.0, 1900.0), first, 3);
    job = make_l5_ms_job(prn, ML_ARM_PILOT, code_phase, first, doppler, 3, signal);
    post(job, 0);
    later_first = first + longint'((millisecond_start(
        job, stream_index(1, first) & StartMask, later) - (stream_index(1, first) & StartMask)) &
                                   StartMask);

    if (by_reset) begin
      longint sample = later_first - 30_000 + longint'($urandom % 60_000);
      while (longint'(track_count) < sample) @(negedge clk);
      $display("reset %0d tracking samples from the start of millisecond %0d",
               sample - later_first, later);
      reset_in_job(0);
      rst_n = 1'b1;
      repeat (2) @(negedge clk);
      check_reset_state();
      repeat (MillisecondSamples * TrackCycles) @(negedge clk);
      check(records_checked == records, "record of a job ended by a core reset");
    end else begin
      longint ignored = first + job.snapshot_samples() + 8_000;
      longint taken = later_first - 5_000 + longint'($urandom % 25_000);
      while (longint'(track_count) < ignored) @(negedge clk);
      reg_read(ACQ_REG_STATUS, value);
      check(value[ACQ_STAT_SEARCH_BIT] && !value[ACQ_STAT_CAPTURE_BIT], $sformatf(
            "STATUS 0x%h in the search of millisecond 0", value));
      reg_write(ACQ_REG_CANCEL, $urandom);
      while (longint'(track_count) < taken) @(negedge clk);
      reg_read(ACQ_REG_STATUS, value);
      check(value[ACQ_STAT_CAPTURE_BIT] && !value[ACQ_STAT_SEARCH_BIT], $sformatf(
            "STATUS 0x%h while millisecond %0d waits or captures", value, later));
      $display("cancel %0d tracking samples from the start of millisecond %0d",
               taken - later_first, later);
      reg_write(ACQ_REG_CANCEL, $urandom);
      wait_records(records + 1, 2 * SampleCycles);
      if (records_checked == records + 1)
        check(ml_acq_model::record_status(seen[seen.size()-1].bits) == ACQ_STATUS_CANCELLED,
              "job of several milliseconds not cancelled in a later millisecond");
    end
  end

  // One millisecond afterwards, compared bit exact by the scoreboard
  begin
    int prn = 1 + int'($urandom % 32);
    real doppler = uniform(-4000.0, 4000.0);
    int code_phase = int'($urandom % 300);
    longint first = longint'(track_count) + 60;
    ml_acq_signal signal = l5_ms_signal(prn, 52.0, doppler, code_phase, uniform(100.0, 1900.0),
                                        first, 1);
    ml_acq_job job = make_l5_ms_job(prn, ML_ARM_PILOT, code_phase, first, doppler, 1, signal);
    post(job, 1);
    wait_records(records_checked + 1);
    check_aided_peak("aided L5 after", job, signal, TrackRate, L5PeriodChips, L5SearchLimit);
  end
  check_counters();
endtask

// AIDED CM ON A PREDICTED EPOCH
// The CM epoch is predicted at tracking sample T, with an error of up to two composite
// chips, and the job names start = T - 10,240 with the replica starting at the epoch. The
// start is r tracking samples before an acquisition sample (r from 0 to 9), so the
// snapshot begins at that sample and the epoch lies at lag 1,024 - r / 10 plus the error.
// The peak must be there within half a chip, so the coherent window runs from one CM
// epoch to the next, and the record is compared bit exact with the model.
task automatic test_aided_cm_epoch(int seed);
  for (int round = 0; round < 2; round++) begin
    int prn = 1 + int'($urandom % 32);
    real spacing_hz = real'(CmSpacing) / 1048576.0 * AcqRate;
    real doppler = uniform(-4000.0, 4000.0);
    real centre = doppler + uniform(-0.2, 0.2) * spacing_hz;
    int offset = int'($urandom % ACQ_CM_START_SPAN);
    real error_chips = uniform(-2.0, 2.0);
    longint first = longint'(acq_count) + 40;
    int unsigned start = (ACQ_CM_START_SPAN * stream_index(0, first) - offset) & StartMask;
    real lag = 1024.0 - real'(offset) / 10.0 + 2.0 * error_chips;
    ml_acq_signal signal;
    ml_acq_job job;
    int unsigned length;

    signals[1] = aided_signal(ml_test_profiles::ProfileL2c, prn, uniform(45.0, 47.0), doppler,
                              AcqRate, 0, lag, first);
    signals[1].data_on = 1;
    signal = signals[1];
    length = 32'(first) + 2 * ACQ_SNAPSHOT_SAMPLES;
    signal.fill(length, acq_data[1]);
    job = make_aided_job(ACQ_MODE_CM, prn, ML_ARM_DATA, 0, start, centre, CmSpacing, AcqRate);
    $display("aided CM epoch: start %0d is %0d tracking samples before acquisition sample %0d",
             start, offset, stream_index(0, first));
    post(job, round == 1);
    wait_records(records_checked + 1);
    if (seen.size() == 0) return;
    check(ml_acq_model::record_start(seen[seen.size()-1].bits) == (stream_index(0, first) &
                                                                    StartMask),
          "aided CM snapshot did not begin at the first acquisition sample after the start");
    check_aided_peak("aided CM epoch", job, signal, AcqRate, CmPeriodChips, CmSearchLimit);
  end
endtask
