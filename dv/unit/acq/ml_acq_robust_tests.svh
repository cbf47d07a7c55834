// WEAK SIGNAL AND RESET SETTINGS
// No C/N0 is specified for the aided modes. These are the weakest whole dB-Hz at which the
// model alone placed the peak in at least 95% of 800 trials of the stimulus below (CM 96.5%
// at 33 dB-Hz, L5 93.9% at 47 and 98.5% at 48).
localparam real CmLowCn0 = 33.0;
localparam real L5LowCn0 = 48.0;
localparam int AidedReplicaCycles = 9_800;  // replica, its transform and both spectrum passes
localparam int AidedBinCycles = 9_310;  // start phase, window, forward transform, product pass

function automatic bit aided_cm(int mode);
  return mode == ACQ_MODE_CM;
endfunction

function automatic int aided_band(int mode);
  return aided_cm(mode) ? 1 : 2;
endfunction

function automatic int aided_profile(int mode);
  return aided_cm(mode) ? ml_test_profiles::ProfileL2c : ml_test_profiles::ProfileL5;
endfunction

function automatic real aided_rate(int mode);
  return aided_cm(mode) ? AcqRate : TrackRate;
endfunction

function automatic int aided_spacing(int mode);
  return aided_cm(mode) ? CmSpacing : L5Spacing;
endfunction

function automatic int aided_period(int mode);
  return aided_cm(mode) ? CmPeriodChips : L5PeriodChips;
endfunction

function automatic longint aided_limit(int mode);
  return aided_cm(mode) ? CmSearchLimit : L5SearchLimit;
endfunction

function automatic string aided_name(int mode);
  return aided_cm(mode) ? "aided CM" : "aided L5";
endfunction

function automatic longint next_stream_sample(int mode);
  return aided_cm(mode) ? longint'(acq_count) : longint'(track_count);
endfunction

// Start field of an aided job whose snapshot begins at stream sample first, named in
// tracking samples in both modes
function automatic int unsigned aided_start(int mode, longint first);
  if (aided_cm(mode)) return (ACQ_CM_START_SPAN * stream_index(0, first)) & StartMask;
  return stream_index(1, first) & StartMask;
endfunction

// Fill the job's band so that chip code_phase lies at lag of a snapshot from sample first
function automatic ml_acq_signal aided_band_signal(int mode, int prn, real cn0, real doppler,
                                                   int code_phase, real lag, longint first);
  ml_acq_signal signal = aided_signal(
      aided_profile(mode), prn, cn0, doppler, aided_rate(mode), code_phase, lag, first
  );
  int unsigned length = 32'(first) + 2 * ACQ_SNAPSHOT_SAMPLES;
  if (aided_cm(mode)) signal.fill(length, acq_data[1]);
  else signal.fill(length, track_data[2]);
  signals[aided_band(mode)] = signal;
  return signal;
endfunction

// Peak 0 of the last record against the satellite, lag error in chips of the composite
// stream and frequency error in bins
function automatic void aided_placement(ml_acq_job job, ml_acq_signal signal, int mode,
                                        output real lag_error, output real bin_error);
  ml_acq_record_t record = seen[seen.size()-1].bits;
  real rate = aided_rate(mode);
  real samples_per_chip = rate / signal.chip_rate();
  real period = real'(aided_period(mode));
  real spacing_hz = bin_frequency(job, 1, rate) - bin_frequency(job, 0, rate);
  real lag_true = real'(job.code_phase()) - signal.code_phase(longint'(snapshot_first_last));

  lag_true -= period * $floor(lag_true / period);
  lag_true = lag_true * samples_per_chip + 0.5;
  lag_error = (real'(ml_acq_model::peak_lag(record, 0)) - lag_true) / samples_per_chip;
  bin_error = (signal.doppler - bin_frequency(job, ml_acq_model::peak_bin(record, 0), rate)) /
      spacing_hz;
endfunction

// WEAKEST AIDED SIGNAL
// One aided job at the chosen C/N0 with the Doppler anywhere in the centre bin. A hit is
// peak 0 within half a chip of the code and one bin spacing of the Doppler, the rule of
// the C/A trials.
task automatic test_aided_low(int seed, int mode);
  real rate = aided_rate(mode);
  real spacing_hz = real'(aided_spacing(mode)) / 1048576.0 * rate;
  real cn0 = aided_cm(mode) ? CmLowCn0 : L5LowCn0;
  int prn = 1 + int'($urandom % 32);
  real doppler = uniform(-4000.0, 4000.0);
  real centre = doppler + uniform(-0.5, 0.5) * spacing_hz;
  real lag = uniform(100.0, 1900.0);
  int code_phase = int'($urandom % 300);
  int arm = aided_cm(mode) ? ML_ARM_DATA : int'($urandom % 2);
  bit from_loop = (seed % 2) == 1;
  bit require_hit = $test$plusargs("require_hit");
  int ahead = 40;
  longint first = next_stream_sample(mode) + ahead;
  int unsigned start = aided_start(mode, first);
  ml_acq_signal signal;
  ml_acq_job job;
  ml_acq_record_t record;
  real lag_error, bin_error;
  bit hit;

  void'($value$plusargs("cn0=%f", cn0));
  signal = aided_band_signal(mode, prn, cn0, doppler, code_phase, lag, first);
  job = make_aided_job(mode, prn, arm, code_phase, start, centre, aided_spacing(mode), rate);
  check(model.check(job) == ACQ_STATUS_OK, "weak aided job fails the model's checks");
  post(job, from_loop);
  wait_records(records_checked + 1);
  if (seen.size() == 0) return;

  record = seen[seen.size()-1].bits;
  check(ml_acq_model::record_status(record) == ACQ_STATUS_OK, "weak aided job not completed");
  aided_placement(job, signal, mode, lag_error, bin_error);
  hit = lag_error >= -0.5 && lag_error <= 0.5 && bin_error >= -1.0 && bin_error <= 1.0;

  $display(
      "AIDED TRIAL seed=%0d mode=%0s hit=%0d lag_error_chips=%.3f bin_error=%.2f prn=%0d arm=%0d cn0=%.1f doppler=%.1f search_ms=%.3f source=%0s | %s",
      seed, aided_cm(mode) ? "cm" : "l5", hit, lag_error, bin_error, prn, arm, cn0, doppler,
      real'(search_cycles_last) / CoreClock * 1.0e3, from_loop ? "loop" : "host", describe(record));
  if (require_hit)
    check(hit, $sformatf(
          "%s peak %.3f chip and %.2f bins from the signal", aided_name(mode), lag_error, bin_error
          ));
  check(search_cycles_last <= aided_limit(mode), $sformatf(
        "%s search took %0d cycles", aided_name(mode), search_cycles_last));
endtask

// CORE RESET IN AN AIDED JOB
// Reset asserted at this falling edge. The loop port keeps its job through the reset or
// withdraws it as a loop in reset would, and the unit answers nothing while reset is low.
task automatic reset_in_job(bit keep_loop_job);
  rst_n = 1'b0;
  acq_reg_request = 1'b0;
  if (!keep_loop_job) loop_job_valid = 1'b0;
  repeat (2 + $urandom % 6) begin
    @(negedge clk);
    check(!acq_record_valid && !acq_loop_valid && acq_irq_event == 0 && !acq_reg_done,
          "record, loop result, interrupt or register answer while in reset");
  end
endtask

// A port must not accept a transfer while the unit is in reset, so loop_job_ready stays low
// from the first reset cycle to the release, with a loop job presented throughout.
task automatic test_reset_ready();
  ml_acq_job job = make_aided_job(ACQ_MODE_L5, 5, ML_ARM_PILOT, 0, 0, 0.0, L5Spacing, TrackRate);
  int low_cycles = 0;
  int cycles = 3 + $urandom % 6;

  job.set(0, ACQ_NOW_BIT, 1, 1);
  post_host(job);
  @(negedge clk);
  loop_job_valid = 1'b1;
  loop_job_data  = job.to_bits();
  repeat (100 + $urandom % 400) @(negedge clk);

  rst_n = 1'b0;
  for (int cycle = 0; cycle < cycles; cycle++) begin
    @(negedge clk);
    if (loop_job_ready === 1'b0) low_cycles++;
  end
  check(low_cycles == cycles, $sformatf(
        "loop_job_ready high in %0d of %0d reset cycles with loop_job_valid high",
        cycles - low_cycles,
        cycles
        ));
  rst_n = 1'b1;
  repeat (2) @(negedge clk);
  check(entered.size() == 1 && entered[0].job.from_loop,
        "loop job not taken in the second cycle after the reset");
  loop_job_valid = 1'b0;
  wait_records(records_checked + 1);
  check_counters();
endtask

// Registers, counters and the slot as a core reset leaves them
task automatic check_reset_state();
  bit [31:0] value;
  for (int w = 0; w < ML_ACQ_JOB_WORDS; w++) begin
    reg_read(8'(4 * w), value);
    check(value == 0, $sformatf("JOB%0d reads 0x%h after reset", w, value));
  end
  check_counters();
endtask

// Three resets of an aided host job with a loop job waiting behind it: at a random
// snapshot sample, in the segment loop and in a random beat of the record. The RAMs then
// hold a strong satellite, and the job after the reset searches another one.
task automatic test_aided_reset(int seed, int mode);
  string name = aided_name(mode);
  bit tracking = !aided_cm(mode);
  real rate = aided_rate(mode);
  int spacing = aided_spacing(mode);
  real spacing_hz = real'(spacing) / 1048576.0 * rate;
  real strong_cn0 = aided_cm(mode) ? 52.0 : 58.0;
  real clean_cn0 = aided_cm(mode) ? 45.0 : 52.0;
  int segment_cycles = 0;
  string point_names[3] = '{"capture", "segment loop", "record"};

  for (int point = 0; point < 3; point++) begin
    int prn = 1 + int'($urandom % 32);
    int other = 1 + (prn + 1 + int'($urandom % 30)) % 32;
    real doppler = uniform(-4000.0, 4000.0);
    real clean_doppler = uniform(-4000.0, 4000.0);
    int code_phase = int'($urandom % 300);
    int arm = tracking ? int'($urandom % 2) : ML_ARM_DATA;
    real strong_level = uniform(strong_cn0, strong_cn0 + 2.0);
    real clean_level = uniform(clean_cn0, clean_cn0 + 2.0);
    real strong_lag = uniform(100.0, 900.0);
    real clean_lag = uniform(1100.0, 1900.0);
    real clean_centre = clean_doppler + uniform(-0.2, 0.2) * spacing_hz;
    int ahead = 40;
    longint first = next_stream_sample(mode) + ahead;
    int unsigned start = aided_start(mode, first);
    bit keep_loop_job = point != 1;
    int records = records_checked;
    ml_acq_signal clean;
    ml_acq_job job, queued;
    bit [31:0] value;
    int samples;
    longint last_tick, target;

    // Strong job from the host, another waiting on the loop port
    void'(aided_band_signal(mode, prn, strong_level, doppler, code_phase, strong_lag, first));
    job = make_aided_job(mode, prn, arm, code_phase, start, doppler, spacing, rate);
    check(model.check(job) == ACQ_STATUS_OK, $sformatf("%s job fails the model's checks", name));
    samples = job.snapshot_samples();
    segment_cycles = job.segments() * (AidedReplicaCycles + job.bin_count() * AidedBinCycles);

    queued = make_aided_job(mode, other, ML_ARM_DATA, int'($urandom % 300), 0, clean_centre,
                            spacing, rate);
    queued.set(0, ACQ_NOW_BIT, 1, 1);
    queued.from_loop = 1;
    post_host(job);
    @(negedge clk);
    loop_job_valid = 1'b1;
    loop_job_data  = queued.to_bits();

    // Staged words of a later host job, which the reset must clear
    for (int w = 0; w < ML_ACQ_JOB_WORDS; w++) reg_write(8'(4 * w), $urandom);

    // Reset point from the job's timeline
    last_tick = stream_tick(tracking, first + samples - 1);
    case (point)
      0: begin
        int sample = 1 + int'($urandom % (samples - 2));
        target = stream_tick(tracking, first + sample) - 3;
        $display("%s reset %0d (%s): snapshot sample %0d of %0d", name, point, point_names[point],
                 sample, samples);
      end
      1: begin
        target = last_tick + segment_cycles / 10 + longint'($urandom % (segment_cycles * 8 / 10));
        $display("%s reset %0d (%s): %0d cycles after the last snapshot sample of %0d", name,
                 point, point_names[point], target - last_tick, segment_cycles);
      end
      default: target = 0;
    endcase
    while (now_tick() < target) @(negedge clk);
    if (point < 2) begin
      bit state_right;
      reg_read(ACQ_REG_STATUS, value);
      state_right = value[ACQ_STAT_SLOT_BIT] && value[ACQ_STAT_CAPTURE_BIT] == (point == 0) &&
          value[ACQ_STAT_SEARCH_BIT] == (point == 1);
      check(state_right, $sformatf(
            "%s STATUS 0x%h before the reset in the %s", name, value, point_names[point]));
    end else begin
      int beat = int'($urandom % ML_RECORD_BEATS);
      longint give_up = last_tick + 2 * aided_limit(mode);
      while (acq_record_valid !== 1'b1 && now_tick() < give_up) @(negedge clk);
      repeat (beat) @(negedge clk);
      check(acq_record_valid === 1'b1 && acq_record_beat == 2'(beat), $sformatf(
            "%s record not in beat %0d at the reset", name, beat));
      $display("%s reset %0d (%s): in beat %0d, %0d cycles after the last snapshot sample", name,
               point, point_names[point], beat, now_tick() - last_tick);
    end
    check(records_checked == records, $sformatf(
          "%s record before the reset in the %s", name, point_names[point]));
    check(entered.size() == 1 && !entered[0].job.from_loop, "loop job taken behind a busy slot");

    // The clean satellite is written while the core is in reset
    reset_in_job(keep_loop_job);
    clean = aided_band_signal(mode, other, clean_level, clean_doppler, queued.code_phase(),
                              clean_lag, 0);

    // Just after the reset: the waiting loop job in the second cycle, which is the
    // first with the port open, or a STATUS read in the first
    rst_n = 1'b1;
    if (keep_loop_job) begin
      repeat (2) @(negedge clk);
      check(entered.size() == 1 && entered[0].job.from_loop, $sformatf(
            "%s loop job not taken in the second cycle after the reset", name));
      loop_job_valid = 1'b0;
    end else begin
      acq_reg_request = 1'b1;
      ureg_write = 1'b0;
      ureg_address = REG_ACQ_BASE + 16'(ACQ_REG_STATUS);
      @(negedge clk);
      acq_reg_request = 1'b0;
      check(acq_reg_done === 1'b1 && !acq_reg_error && acq_reg_read_data == 0, $sformatf(
            "%s STATUS read in the first cycle after the reset: done %b error %b data 0x%h",
            name,
            acq_reg_done,
            acq_reg_error,
            acq_reg_read_data
            ));
    end
    check_reset_state();
    if (!keep_loop_job) begin
      queued.from_loop = 0;
      post_host(queued);
    end

    // Only the clean job reports, bit exact and on its own satellite
    wait_records(records + 1);
    repeat (20) @(negedge clk);
    check(records_checked == records + 1, $sformatf(
          "%s %0d records after the reset in the %s, expected 1",
          name,
          records_checked - records,
          point_names[point]
          ));
    if (records_checked == records + 1)
      check_aided_peak(name, queued, clean, rate, aided_period(mode), aided_limit(mode));
    check_counters();
  end
endtask
