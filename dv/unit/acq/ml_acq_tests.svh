// C/A search of 41 bins of 250 Hz over 10 ms
localparam int TrialBins = 41;
localparam int TrialFirstBin = -20 * 2048;  // -4,995 Hz
localparam int TrialSpacing = 128;  // 249.8 Hz
localparam int TrialSegments = 10;

function automatic real uniform(real low, real high);
  return low + (high - low) * (real'($urandom) / 4294967296.0);
endfunction

// USE CASE TRIAL
// One C/A search at the given C/N0 on L1 with a random satellite, code phase
// and Doppler. Every record is bit exact against the model, and the trial
// line reports whether the strongest peak is within half a chip and 250 Hz.
task automatic test_trial(int seed);
  real cn0 = 38.0;
  int prn = 1 + int'($urandom % 32);
  real doppler = uniform(-4990.0, 4990.0);
  real delay = uniform(0.0, 1023.0);
  int samples = ACQ_SEGMENT_SAMPLES * (TrialSegments - 1) + ACQ_FFT_POINTS;
  int length = samples + 2048;
  bit from_loop = (seed % 2) == 1;
  bit require_hit = $test$plusargs("require_hit");
  bit check_time = $test$plusargs("check_time");
  ml_acq_job job;
  ml_acq_record_t record;
  real samples_per_chip, phase, lag_true, lag_error, frequency_error;
  int lag, bin, middle;
  int unsigned trial_start;
  bit hit;

  void'($value$plusargs("cn0=%f", cn0));
  make_band(0, ml_test_profiles::ProfileCa, prn, cn0, doppler, delay, length);
  make_band(1, ml_test_profiles::ProfileCa, 1 + (prn + 7) % 32, 45.0, uniform(-4000.0, 4000.0),
            uniform(0.0, 1023.0), length);
  make_band(2, ml_test_profiles::ProfileCa, 1 + (prn + 13) % 32, 45.0, uniform(-4000.0, 4000.0),
            uniform(0.0, 1023.0), length);

  trial_start = index_ahead(4);
  job = make_job(
      0,
      ml_test_profiles::ProfileCa,
      0,
      prn,
      0,
      trial_start,
      TrialFirstBin,
      TrialSpacing,
      TrialBins,
      TrialSegments,
      0
  );
  post(job, from_loop);
  wait_records(1);
  if (seen.size() == 0) return;

  record = seen[0].bits;
  check(ml_acq_model::record_status(record) == 0, "trial job not completed");
  lag = ml_acq_model::peak_lag(record, 0);
  bin = ml_acq_model::peak_bin(record, 0);

  // The code starts lag_true samples into the middle segment
  middle = TrialSegments / 2;
  samples_per_chip = AcqRate / signals[0].chip_rate();
  phase = signals[0].code_phase(longint'(snapshot_first_last) + ACQ_SEGMENT_SAMPLES * middle);
  lag_true = (1023.0 - phase) * samples_per_chip;
  lag_error = (real'(lag) - lag_true) / samples_per_chip;
  lag_error -= 1023.0 * $floor(lag_error / 1023.0 + 0.5);
  frequency_error = bin_frequency(job, bin) - doppler;
  hit = (lag_error <= 0.5 && lag_error >= -0.5 && frequency_error <= 250.0 && frequency_error >= -250.0);

  $display(
      "TRIAL seed=%0d hit=%0d prn=%0d cn0=%.1f doppler=%.1f bin=%0d bin_hz=%.1f code_chips=%.3f lag=%0d lag_error_chips=%.3f peak=%0d second=%0d noise=%0d search_ms=%.3f search_cycles=%0d source=%0s",
      seed, hit, prn, cn0, doppler, bin, bin_frequency(job, bin), phase, lag, lag_error,
      ml_acq_model::peak_power(record, 0), ml_acq_model::peak_power(record, 1),
      ml_acq_model::noise_mean(record), real'(search_cycles_last) / CoreClock * 1.0e3,
      search_cycles_last, from_loop ? "loop" : "host");
  if (require_hit) check(hit, "signal not found within half a chip and 250 Hz");
  if (check_time)
    check(search_cycles_last <= CaSearchLimit, $sformatf(
          "C/A search of 41 bins and 10 ms took %0d cycles (%.3f ms), limit 12 ms",
          search_cycles_last,
          real'(search_cycles_last) / CoreClock * 1.0e3
          ));
endtask

// JOB INTAKE, CHECKS AND THE REGISTER PAGE
task automatic check_counters();
  bit [31:0] value;
  reg_read(ACQ_REG_DONE, value);
  check(value == 32'(done_count), $sformatf("DONE %0d, expected %0d", value, done_count));
  reg_read(ACQ_REG_REJECTS, value);
  check(value == 32'(reject_count), $sformatf("REJECTS %0d, expected %0d", value, reject_count));
  reg_read(ACQ_REG_STATUS, value);
  check(value[ACQ_STAT_SLOT_BIT] == slot_occupied, "STATUS slot bit");
  check(value[ACQ_STAT_LAST_STATUS_LSB+:4] == last_status, $sformatf(
        "STATUS last status %0d, expected %0d", value[ACQ_STAT_LAST_STATUS_LSB+:4], last_status));
  check(value[ACQ_STAT_LAST_JOB_LSB+:8] == last_job, "STATUS last job tag");
  check(value[ACQ_STAT_LAST_SOURCE_BIT] == last_source, "STATUS last source");
  check(value[31:17] == 0 && value[3] == 0, "STATUS reserved bits");
endtask

task automatic test_registers();
  bit [31:0] value, written[ML_ACQ_JOB_WORDS];

  for (int w = 0; w < ML_ACQ_JOB_WORDS; w++) begin
    reg_read(8'(4 * w), value);
    check(value == 0, $sformatf("JOB%0d reset value 0x%h", w, value));
  end
  check_counters();
  reg_read(ACQ_REG_POST, value);
  check(value == 0, "POST reads 0");
  reg_read(ACQ_REG_CANCEL, value);
  check(value == 0, "CANCEL reads 0");

  for (int w = 0; w < ML_ACQ_JOB_WORDS; w++) begin
    written[w] = $urandom;
    reg_write(8'(4 * w), written[w]);
  end
  for (int w = 0; w < ML_ACQ_JOB_WORDS; w++) begin
    reg_read(8'(4 * w), value);
    check(value == (written[w] & job_mask(w)), $sformatf(
          "JOB%0d read 0x%h after writing 0x%h", w, value, written[w]));
  end

  // Read-only registers ignore writes
  reg_write(ACQ_REG_STATUS, 32'hFFFF_FFFF);
  reg_write(ACQ_REG_DONE, 32'hFFFF_FFFF);
  reg_write(ACQ_REG_REJECTS, 32'hFFFF_FFFF);
  check_counters();

  // Every other address of the page
  for (int offset = ACQ_REG_CANCEL + 4; offset < 256; offset += 4) begin
    reg_read(8'(offset), value, 1);
    check(value == 0, "read data of an undefined address");
    reg_write(8'(offset), $urandom, 1);
  end
endtask

// Rejected jobs, each against the first failing check
task automatic test_rejects(int first_kind, int last_kind, int limit = 5000);
  ml_acq_job job;
  int expected = records_checked;

  for (int kind = first_kind; kind <= last_kind; kind++) begin
    job = make_job($urandom % 3, ml_test_profiles::ProfileCa, 0, 1 + $urandom % 32, 1, 0, 0, 128, 4,
                   2, 0);
    case (kind)
      0: job.set(0, ACQ_BAND_LSB, 2, 3);
      1: begin
        job.set(0, ACQ_BAND_LSB, 2, 3);
        job.set(0, ACQ_MODE_LSB, 2, 3);
      end
      2: job.set(0, ACQ_MODE_LSB, 2, 3);
      3: job.set(0, ACQ_MODE_LSB, 2, ACQ_MODE_CM);
      4: job.set(0, ACQ_MODE_LSB, 2, ACQ_MODE_L5);
      5: job.set(5, ACQ_BINS_LSB, ACQ_BINS_BITS, 0);
      6: job.set(5, ACQ_BINS_LSB, ACQ_BINS_BITS, ACQ_BINS_MAX + 1 + $urandom % 63);
      7: job.set(1, ACQ_COHERENT_LSB, ACQ_COHERENT_BITS, 0);
      8: job.set(1, ACQ_COHERENT_LSB, ACQ_COHERENT_BITS, 2 + $urandom % 30);
      9: job.set(0, ACQ_NONCOHERENT_LSB, ACQ_NONCOHERENT_BITS, 0);
      10:
      job.set(0, ACQ_NONCOHERENT_LSB, ACQ_NONCOHERENT_BITS,
              ACQ_NONCOHERENT_MAX + 1 + $urandom % 11);
      11: job.set(0, ACQ_PROFILE_LSB, 2, ml_test_profiles::ProfileL5);
      12: job.set(0, ACQ_ARM_BIT, 1, 1);
      default: begin
        job.set(5, ACQ_BINS_LSB, ACQ_BINS_BITS, 0);
        job.set(0, ACQ_NONCOHERENT_LSB, ACQ_NONCOHERENT_BITS, 0);
        job.set(0, ACQ_PROFILE_LSB, 2, ml_test_profiles::ProfileL5);
      end
    endcase
    check(model.check(job) != ACQ_STATUS_OK, "rejected job case passes the model's checks");
    post(job, kind % 2 == 1);
    expected++;
    wait_records(expected, limit);
  end
  check_counters();
endtask

// LATE and a start index ahead of the stream
task automatic test_late();
  ml_acq_job job;
  int expected = records_checked;

  job = make_job(1, ml_test_profiles::ProfileCa, 0, 3, 0, index_ahead(-200), 0, 128, 1, 1, 0);
  post(job, 0);
  expected++;
  wait_records(expected, 3 * SampleCycles);

  job = make_job(2, ml_test_profiles::ProfileCa, 0, 4, 0, index_ahead(-(1 << 22)), 0, 128, 1, 1, 0);
  post(job, 1);
  expected++;
  wait_records(expected, 3 * SampleCycles);

  job = make_job(0, ml_test_profiles::ProfileCa, 0, 5, 0, index_ahead(40), 2048, -128, 2, 1, 17);
  post(job, 0);
  expected++;
  wait_records(expected);
  check_counters();
endtask

// A second job while one is in the slot
task automatic test_busy();
  ml_acq_job first, second, third;
  int expected = records_checked;
  bit [31:0] value;

  first  = make_job(0, ml_test_profiles::ProfileCa, 0, 7, 1, 0, -4096, 128, 2, 1, 0);
  second = make_job(1, ml_test_profiles::ProfileL2c, 0, 8, 1, 0, 1024, 64, 1, 1, 5);
  third  = make_job(2, ml_test_profiles::ProfileL2Detect, 1, 9, 1, 0, 0, 128, 1, 1, 0);
  post_host(first);
  expected++;

  // POST refused, staged registers changed, loop job held off
  reg_read(ACQ_REG_STATUS, value);
  check(value[ACQ_STAT_SLOT_BIT] == 1, "STATUS slot bit clear with a job in the slot");
  post_host(third, 1);
  fork
    post_loop(second);
  join_none
  repeat (2000) @(negedge clk);
  check(loop_job_valid && entered.size() == 1, "loop job taken while the slot was occupied");
  wait_records(expected);
  expected++;
  wait_records(expected);
  wait fork;
  check_counters();

  // The loop transfer wins over a POST in the same cycle
  for (int w = 0; w < ML_ACQ_JOB_WORDS; w++) reg_write(8'(4 * w), third.word[w]);
  @(negedge clk);
  loop_job_valid = 1'b1;
  loop_job_data = first.to_bits();
  acq_reg_request = 1'b1;
  ureg_write = 1'b1;
  ureg_address = REG_ACQ_BASE + 16'(ACQ_REG_POST);
  check(loop_job_ready === 1'b1, "loop_job_ready low with an empty slot");
  @(negedge clk);
  loop_job_valid  = 1'b0;
  acq_reg_request = 1'b0;
  check(acq_reg_done && acq_reg_error, "POST in the cycle of a loop transfer not refused");
  expected++;
  wait_records(expected);

  // A loop job one cycle after a POST waits for the slot
  @(negedge clk);
  acq_reg_request = 1'b1;
  ureg_write = 1'b1;
  ureg_address = REG_ACQ_BASE + 16'(ACQ_REG_POST);
  @(negedge clk);
  acq_reg_request = 1'b0;
  loop_job_valid  = 1'b1;
  loop_job_data   = second.to_bits();
  check(acq_reg_done && !acq_reg_error, "POST refused with an empty slot");
  check(loop_job_ready === 1'b0, "loop_job_ready high in the cycle a POST is acted on");
  while (loop_job_ready !== 1'b1) @(negedge clk);
  @(negedge clk);
  loop_job_valid = 1'b0;
  expected += 2;
  wait_records(expected);
  check_counters();
endtask

// The record is still sent with the ring full
task automatic test_ring_full();
  ml_acq_job job = make_job(0, ml_test_profiles::ProfileCa, 0, 11, 1, 0, 512, 96, 3, 1, 3);
  int expected = records_checked + 1;
  int dropped = records_dropped;
  acq_record_ready = 1'b0;
  post(job, 1);
  wait_records(expected);
  acq_record_ready = 1'b1;
  check(records_dropped == dropped + 1, "record not seen with acq_record_ready low");
  check_counters();
endtask

// Later powers saturate after a silent first segment
task automatic test_saturation();
  ml_acq_job job;
  int expected = records_checked + 1;
  int unsigned first;

  make_band(1, ml_test_profiles::ProfileCa, 21, 70.0, 0.0, 0.0, 4 * ACQ_FFT_POINTS);
  first = acq_count + 8;
  for (int i = 0; i < ACQ_FFT_POINTS; i++) acq_data[1][(first+i)%acq_data[1].size()] = 8'h80;
  job = make_job(1, ml_test_profiles::ProfileCa, 0, 21, 0, (acq_base + first) & StartMask, 0, 128,
                 2, 3, 0);
  post(job, 0);
  wait_records(expected);
  check(expected_last[ACQ_REC_SATURATED_BIT] == 1, "saturation case did not saturate in the model");
endtask

// CANCEL while waiting, while capturing, while searching and with no job
task automatic test_cancel();
  ml_acq_job job;
  bit [31:0] value;
  int expected = records_checked;

  reg_write(ACQ_REG_CANCEL, $urandom);
  job = make_job(2, ml_test_profiles::ProfileCa, 0, 12, 0, index_ahead(3000), 0, 128, 2, 2, 0);
  post(job, 0);
  repeat (50 * SampleCycles) @(negedge clk);
  reg_write(ACQ_REG_CANCEL, $urandom);
  expected++;
  wait_records(expected, 2 * SampleCycles);

  job = make_job(0, ml_test_profiles::ProfileCa, 0, 13, 1, 0, 0, 128, 1, 2, 0);
  post(job, 1);
  repeat (1000 * SampleCycles) @(negedge clk);
  reg_read(ACQ_REG_STATUS, value);
  check(value[ACQ_STAT_CAPTURE_BIT] == 1, "STATUS capturing bit clear while capturing");
  reg_write(ACQ_REG_CANCEL, $urandom);
  expected++;
  wait_records(expected, 2 * SampleCycles);

  job = make_job(1, ml_test_profiles::ProfileCa, 0, 14, 1, 0, 0, 128, 2, 1, 0);
  post(job, 0);
  do
    reg_read(ACQ_REG_STATUS, value);
  while (value[ACQ_STAT_SEARCH_BIT] == 0 && records_checked < expected + 1);
  repeat (1000) @(negedge clk);
  reg_write(ACQ_REG_CANCEL, $urandom);
  expected++;
  wait_records(expected);
  check_counters();
endtask

task automatic test_jobs();
  for (int b = 0; b < ML_BANDS; b++)
    make_band(b, ml_test_profiles::ProfileCa, 1 + b, 50.0, uniform(-3000.0, 3000.0), uniform(
              0.0, 1023.0), 3 * ACQ_FFT_POINTS + 1000);
  sprinkle_marks(0, 40);
  test_registers();
  test_rejects(0, 11);
  test_rejects(13, 13);
  test_late();
  test_busy();
  test_ring_full();
  test_saturation();
  test_cancel();
  check_counters();
endtask

// A C/A profile has no pilot slots, so its pilot arm is rejected
task automatic test_reject_arm();
  test_rejects(12, 12, RecordWait);
endtask

// RANDOM LEGAL JOBS
// Short searches over every test profile with a usable arm, random bins,
// code phase, start and source, against strong signals with marked samples.
task automatic test_random();
  int jobs = 8;
  int expected = records_checked;
  int profiles[4] = '{
      ml_test_profiles::ProfileCa,
      ml_test_profiles::ProfileL2c,
      ml_test_profiles::ProfileL2c,
      ml_test_profiles::ProfileL2Detect
  };
  int arms[4] = '{0, 0, 1, 1};
  void'($value$plusargs("jobs=%d", jobs));

  for (int b = 0; b < ML_BANDS; b++) begin
    int choice = $urandom % 4;
    make_band(b, profiles[choice], 1 + $urandom % 32, uniform(40.0, 55.0), uniform(-3000.0, 3000.0),
              uniform(0.0, 1023.0), 64 * 1024);
    sprinkle_marks(b, $urandom % 200);
  end

  for (int n = 0; n < jobs; n++) begin
    int choice = $urandom % 4;
    int band = $urandom % 3;
    int bin_total = 1 + $urandom % 4;
    int segments = 1 + $urandom % 3;
    bit now = $urandom % 2 != 0;
    int spacing = int'($urandom % 4096) - 2048;
    int first_bin = int'($urandom % (1 << 20)) - (1 << 19);
    int phase = ($urandom % 2 != 0) ? 0 : int'($urandom % (1 << ACQ_PHASE_BITS));
    int prn;
    int unsigned start;
    ml_acq_job job;
    if ($urandom % 2 != 0) begin
      first_bin = int'(uniform(-3000.0, 3000.0) / AcqRate * 16777216.0);
      spacing   = 128;
    end
    prn = 1 + $urandom % 32;
    start = index_ahead(3 + $urandom % 400);
    job = make_job(
        band,
        profiles[choice],
        arms[choice],
        prn,
        now,
        start,
        first_bin,
        spacing,
        bin_total,
        segments,
        phase
    );
    post(job, $urandom % 2 != 0);
    expected++;
    wait_records(expected);
  end
  check_counters();
endtask

// RESET IN THE MIDDLE OF A JOB
task automatic test_reset();
  ml_acq_job job;
  bit [31:0] value;

  for (int b = 0; b < ML_BANDS; b++)
    make_band(b, ml_test_profiles::ProfileCa, 2 + b, 50.0, 1000.0, 100.0, 16 * 1024);

  for (int phase = 0; phase < 2; phase++) begin
    int records = records_checked;
    job = make_job(phase, ml_test_profiles::ProfileCa, 0, 2 + phase, 1, 0, 0, 128, 3, 2, 0);
    post(job, phase == 1);

    // Reset while capturing, then while searching
    if (phase == 0) repeat (1000 * SampleCycles) @(negedge clk);
    else begin
      do
      reg_read(ACQ_REG_STATUS, value);
      while (value[ACQ_STAT_SEARCH_BIT] == 0 && records_checked == records);
      repeat (20000) @(negedge clk);
    end
    check(records_checked == records, "record before the reset");
    reset_pulse();
    repeat (job.snapshot_samples() * SampleCycles + 200000) @(negedge clk);
    check(records_checked == records, "record of a job ended by reset");
    check(acq_record_valid === 1'b0, "record beat after reset");

    for (int w = 0; w < ML_ACQ_JOB_WORDS; w++) begin
      reg_read(8'(4 * w), value);
      check(value == 0, "job register not cleared by reset");
    end
    check_counters();

    // A clean job afterwards
    job = make_job(phase, ml_test_profiles::ProfileCa, 0, 2 + phase, 0, index_ahead(5), -1024, 128,
                   2, 1, 0);
    post(job, phase == 0);
    wait_records(records + 1);
    check_counters();
  end
endtask
