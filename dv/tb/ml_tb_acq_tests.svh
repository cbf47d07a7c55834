// AIDED SEARCHES
localparam real TrackRate = 20.46e6;
localparam int AidedBins = 5;

typedef struct {
  ml_kind_e kind;
  int band;
  int mode;
  bit tracking;  // snapshot from the tracking stream
  real stream_rate;
  int period_chips;
  int spacing;
  int coherent;
} ml_aided_plan_t;

function automatic ml_aided_plan_t aided_plan(bit l5);
  ml_aided_plan_t plan;
  plan.kind = l5 ? KIND_L5 : KIND_L2C;
  plan.band = l5 ? ML_BAND_L5 : ML_BAND_L2;
  plan.mode = l5 ? ml_acq_ref_pkg::ACQ_MODE_L5 : ml_acq_ref_pkg::ACQ_MODE_CM;
  plan.tracking = l5;
  plan.stream_rate = l5 ? TrackRate : AcqRate;
  plan.period_chips = l5 ? 10230 : 20460;
  plan.spacing = l5 ? 51 : 13;  // 995.1 Hz and 25.4 Hz
  plan.coherent = l5 ? 1 : 20;
  return plan;
endfunction

function automatic ml_acq_ref_pkg::ml_acq_job make_aided_top_job(
    ml_aided_plan_t plan, int prn, int arm, int code_phase, int unsigned start, real centre_hz,
    ml_random random);
  ml_acq_ref_pkg::ml_acq_job job;
  bit [26:0] states[ML_LFSRS];
  real spacing_hz = real'(plan.spacing) / 1048576.0 * plan.stream_rate;
  int first_bin = int'((centre_hz - real'(AidedBins / 2) * spacing_hz) / plan.stream_rate *
                       16777216.0);
  job = make_ca_job(prn, start, first_bin, plan.spacing, AidedBins, 1, random);
  satellite_init(plan.kind, prn, states);
  job.set(0, ml_acq_ref_pkg::ACQ_BAND_LSB, 2, plan.band);
  job.set(0, ml_acq_ref_pkg::ACQ_MODE_LSB, 2, plan.mode);
  job.set(0, ml_acq_ref_pkg::ACQ_PROFILE_LSB, 2, plan.kind);
  job.set(0, ml_acq_ref_pkg::ACQ_ARM_BIT, 1, arm);
  job.set(1, ml_acq_ref_pkg::ACQ_INIT_LSB, 27, states[0]);
  job.set(1, ml_acq_ref_pkg::ACQ_COHERENT_LSB, 5, plan.coherent);
  job.set(2, ml_acq_ref_pkg::ACQ_INIT_LSB, 27, states[1]);
  job.set(3, ml_acq_ref_pkg::ACQ_INIT_LSB, ml_acq_ref_pkg::ACQ_INIT2_BITS, states[2]);
  job.set(3, ml_acq_ref_pkg::ACQ_PHASE_LSB, ml_acq_ref_pkg::ACQ_PHASE_BITS, code_phase);
  return job;
endfunction

// Input slot at the centre of a stream sample. Tracking sample m is centred on input
// 2m - 4 by the half-band filter, and acquisition sample k on input 20k + 5.
function automatic longint stream_centre_slot(bit tracking, longint k);
  return tracking ? 2 * k - 4 : 20 * k + 5;
endfunction

// Chip position of a satellite added at RF sample added_sample with delay chips, at the
// centre of stream sample k
function automatic real stream_chip_position(bit tracking, longint k, longint unsigned added_sample,
                                             int delay, real chip_step);
  longint edge_number = longint'(combined_rises[segments[0].rise_index]) + 2 + stream_centre_slot(
      tracking, k
  ) - longint'(segments[0].start_slot);
  return real'(delay) + real'(edge_number - 1 - longint'(added_sample)) * chip_step;
endfunction

// Stream samples first to first + count - 1 of one band from a front-end model of its own,
// fed with the recorded input and the same commits
function automatic void model_stream_samples(int band, bit tracking, longint unsigned first,
                                             int count, ref byte unsigned samples[]);
  ml_model_pkg::ml_fe_model fe = new();
  longint unsigned slot = 0;
  longint unsigned limit = tracking ? (first + longint'(count) + 8) * 2 :
      (first + longint'(count) + 8) * 20;
  int filled = 0;
  samples = new[count];
  while (filled < count && slot < limit) begin
    bit gap;
    bit [23:0] data;
    bit [7:0] track[ML_BANDS];
    longint unsigned block, index;
    bit formed;
    foreach (fe_commits[k])
    if (fe_commits[k].boundary * 1024 == slot)
      fe.commit_at_block(fe_commits[k].boundary, fe_commits[k].band, fe_commits[k].dc_enable,
                         fe_commits[k].dc_shift, fe_commits[k].gain);
    model_input(slot, gap, data);
    void'(fe.push_slot(gap, data, track, block));
    index  = tracking ? slot >> 1 : fe.bands[band].acq_index;
    formed = tracking ? slot[0] : fe.bands[band].acq_formed;
    slot++;
    if (!formed || index < first) continue;
    if (index >= first + longint'(count)) break;
    samples[index-first] = tracking ? track[band] : fe.bands[band].acq_sample;
    filled++;
  end
  check_equal($sformatf("band %0d stream samples from the front-end model", band), filled, count);
endfunction

// Two channels a band keep the engines busy during the search
task automatic start_tracking_pairs(ml_random random);
  for (int band = 0; band < ML_BANDS; band++)
    for (int channel = 0; channel < 2; channel++) begin
      bit [31:0] now;
      firmware.read(REG_BLOCK, now);
      start_sky_channel(band, channel, random_kind(band, random), channel + 1, 1 + channel, random,
                        16'(now + 3));
    end
endtask

// Satellite amplitude for a C/N0 of its searched arm, with the generator's noise sigma a
// component
function automatic real aided_amplitude(real cn0, real sigma);
  return $sqrt(2.0 * sigma * sigma * $pow(10.0, cn0 / 10.0) / SAMPLE_RATE);
endfunction

// Drift field of an aided L5 job whose code period lasts period_samples tracking samples
function automatic int aided_drift(real period_samples);
  real spacing = real'(ml_acq_ref_pkg::ACQ_L5_SPACING);
  int drift = int'($floor(32.0 * (3.0 * period_samples - spacing) + 0.5));
  return (drift < -16) ? -16 : (drift > 15) ? 15 : drift;
endfunction

// One aided job on its band while the bands track. The satellite is added with a delay that
// puts chip code_phase of its code at a chosen lag of a snapshot planned a few milliseconds
// ahead, and the record is compared with the model run on the front-end model's samples.
// An aided CM job names its start in tracking samples, up to nine before the first
// acquisition sample of the snapshot. An aided L5 job can search several milliseconds
// with the drift of its code Doppler, and cn0 above 0 sets the satellite's C/N0.
task automatic run_aided_top(int seed, bit l5, int milliseconds = 1, real cn0 = 0.0);
  ml_aided_plan_t plan = aided_plan(l5);
  string name = l5 ? "aided L5" : "aided CM";
  ml_random random = new(64'(seed));
  ml_ring_reader acq_reader;
  ml_ring_reader readers[$];
  ml_satellite target;
  ml_acq_ref_pkg::ml_acq_job job;
  ml_acq_ref_pkg::ml_acq_model acq;
  bit [511:0] results[$];
  bit [511:0] expected;
  byte unsigned snapshot[];
  int prn = random.range(25, 32);
  int arm = l5 ? random.range(0, 1) : ML_ARM_DATA;
  int code_phase = random.range(0, 299);
  real lag_plan = real'(random.range(200, 1800));
  real doppler = real'(random.range(0, 6000)) - 3000.0;
  real chip_rate = real'(plan.period_chips) * (l5 ? 1000.0 : 50.0) *
      (1.0 + doppler / BAND_CARRIER[plan.band]);
  real chip_step = chip_rate / SAMPLE_RATE;
  real samples_per_chip = plan.stream_rate / chip_rate;
  real spacing_hz = real'(plan.spacing) / 1048576.0 * plan.stream_rate;
  real centre_hz = doppler + (random.uniform() - 0.5) * 0.4 * spacing_hz;
  int samples_needed;
  longint unsigned added_sample, last_block, first;
  longint now_index;
  real position, lag_true;
  int delay;
  int start_lead = l5 ? 0 : random.range(0, 9);
  int unsigned start;
  real job_ms;
  real bin_limit = (cn0 > 0.0) ? 1.0 : 0.5;
  bit [31:0] now_sample;

  rf = new(64'(seed) + 71);
  bring_up(seed);
  start_traffic(512);
  acq_reader = new(firmware, memory, ML_RING_ACQUISITION);
  acq_reader.configure(32'h3000_0000, 16, 8);
  fork
    acq_reader.run();
  join_none

  // PLANNED SNAPSHOT AND TARGET
  firmware.read(time_register(TIME_SAMPLE_OFFSET), now_sample);
  now_index = l5 ? longint'(now_sample) : longint'(now_sample / 10);
  first = longint'(now_index) + longint'(2.5e-3 * plan.stream_rate);
  @(posedge clk_sample);
  added_sample = rf.samples;
  position = stream_chip_position(plan.tracking, longint'(first), added_sample, 0, chip_step);
  delay = int'($floor(real'(code_phase) - lag_plan / samples_per_chip - position));
  delay -= plan.period_chips * int'($floor(real'(delay) / real'(plan.period_chips)));
  target = new(plan.kind, prn, plan.band, random.next());
  target.doppler = doppler;
  target.amplitude = (cn0 > 0.0) ? aided_amplitude(cn0, rf.noise_sigma[plan.band]) : 1.0;
  target.carrier_cycles = random.uniform();
  target.delay_chips(delay);
  rf.add(plan.band, target);
  start_tracking_pairs(random);

  // JOB
  start = l5 ? 32'(first) & 32'hFF_FFFF : 32'(10 * first - longint'(start_lead)) & 32'hFF_FFFF;
  job = make_aided_top_job(plan, prn, arm, code_phase, start, centre_hz, random);
  job.set(0, ml_acq_ref_pkg::ACQ_NONCOHERENT_LSB, ml_acq_ref_pkg::ACQ_NONCOHERENT_BITS,
          milliseconds);
  if (l5) job.set(3, ml_acq_ref_pkg::ACQ_DRIFT_LSB, ml_acq_ref_pkg::ACQ_DRIFT_BITS, aided_drift(
                  real'(plan.period_chips) * samples_per_chip));
  check(job.start_match(32'(first - 1), job.start()) == 2 &&
            job.start_match(32'(first), job.start()) == 0, $sformatf(
        "%s start %0d does not begin the snapshot at stream sample %0d", name, job.start(), first));
  firmware.read(time_register(TIME_SAMPLE_OFFSET), now_sample);
  now_index = l5 ? longint'(now_sample) : longint'(now_sample / 10);
  check(
      now_index + 100 < longint'(first), $sformatf(
      "%s snapshot planned at sample %0d, but the stream is already at %0d", name, first, now_index
      ));
  clear_irq(32'(3) << IRQ_ACQ_LSB);
  post_acq_job(job);
  wait_acq_idle((30 + 3 * milliseconds) * 531960);
  firmware.read(time_register(TIME_SAMPLE_OFFSET), now_sample);
  job_ms = real'((l5 ? longint'(now_sample) : longint'(now_sample / 10)) - longint'(first)) /
      plan.stream_rate * 1.0e3;
  $display("%s: %0d ms job idle %.3f ms after its first sample (polled every 2,000 cycles)",
           name, milliseconds, job_ms);
  if (l5 && milliseconds == ml_acq_ref_pkg::ACQ_L5_NONCOHERENT_MAX)
    check(job_ms <= 35.0, $sformatf("%s job of %0d ms took %.3f ms", name, milliseconds, job_ms));
  firmware.expect_read(acq_register(ml_acq_ref_pkg::ACQ_REG_DONE), 1, "acquisition DONE");
  expect_irq_bit(IRQ_ACQ_LSB + ml_acq_ref_pkg::ACQ_IRQ_DONE_BIT, 1, "acquisition done");

  readers.push_back(dump_reader);
  readers.push_back(acq_reader);
  drain_rings(readers, last_block);
  check(dump_reader.records.size() > 0, "no dumps while the bands tracked");
  expect_no_loss();

  // RECORD AGAINST THE MODEL
  foreach (acq_reader.records[k])
    if (record_type(acq_reader.records[k]) == REC_ACQUISITION)
      results.push_back(acq_reader.records[k]);
  check_equal("acquisition records", results.size(), 1);
  if (results.size() == 0) return;
  acq = new();
  foreach (profile_commits[k])
    for (int p = 0; p < ML_PROFILES; p++)
      model_band[plan.band].engine.profiles[p].from_regs(profile_commits[k].registers[p]);
  acq.profile_bus = model_band[plan.band].engine.profile_bus();
  check_equal($sformatf("model check of the %s job", name), acq.check(job),
              ml_acq_ref_pkg::ACQ_STATUS_OK);
  samples_needed = job.span_samples();
  model_stream_samples(plan.band, plan.tracking, first, samples_needed, snapshot);
  expected = acq.search(job, snapshot, 32'(first) & 32'hFF_FFFF);
  $display("%s: expected %s", name, acq_summary(expected));
  $display("%s: actual   %s", name, acq_summary(results[0]));
  if (results[0] != expected) fail($sformatf("%s record differs from the model", name));

  // PEAK AT THE TRUE CODE PHASE AND DOPPLER
  position = stream_chip_position(plan.tracking, longint'(first), added_sample, delay, chip_step);
  lag_true = real'(code_phase) - position;
  lag_true -= real'(plan.period_chips) * $floor(lag_true / real'(plan.period_chips));
  lag_true = lag_true * samples_per_chip + 0.5;
  begin
    int  peak_lag = ml_acq_ref_pkg::ml_acq_model::peak_lag(results[0], 0);
    int  peak_bin = ml_acq_ref_pkg::ml_acq_model::peak_bin(results[0], 0);
    real first_hz = real'($signed(job.rate(0))) / 4294967296.0 * plan.stream_rate;
    real bin_error = (doppler - first_hz) / spacing_hz - real'(peak_bin);
    real lag_error = (real'(peak_lag) - lag_true) / samples_per_chip;
    $display("%s: PRN %0d arm %0d at %.1f Hz, drift %0d, true lag %.2f, peak lag %0d bin %0d",
             name, prn, arm, doppler, job.drift(), lag_true, peak_lag, peak_bin);
    $display("%s: lag error %.3f chip, bin error %.2f", name, lag_error, bin_error);
    check_equal($sformatf("%s record start", name),
                ml_acq_ref_pkg::ml_acq_model::record_start(results[0]),
                32'(first) & 32'hFF_FFFF);
    check(lag_true < real'(ml_acq_ref_pkg::ACQ_LAGS), $sformatf(
          "%s stimulus puts the code outside the lag window", name));
    check(lag_error >= -0.5 && lag_error <= 0.5, $sformatf(
          "%s peak lag %0d, true code phase at lag %.2f", name, peak_lag, lag_true));
    // A weak job may peak in the bin next to the truth
    check(bin_error >= -bin_limit && bin_error <= bin_limit, $sformatf(
          "%s peak bin %0d, true Doppler at bin %.2f", name, peak_bin, real'(peak_bin) + bin_error
          ));
  end
endtask

// ACQUISITION RING FULL
// The ring holds three records. With the reader stopped, three rejected jobs fill it, and a
// short search and two more rejected jobs are dropped and counted while the unit still
// counts them as sent. The stored records must stay untouched until software reads them.
task automatic test_acq_ring_full(int seed);
  ml_random random = new(64'(seed));
  ml_ring_reader acq_reader;
  ml_acq_ref_pkg::ml_acq_job jobs[$];
  ml_acq_ref_pkg::ml_acq_model acq = new();
  bit [511:0] expected[$];
  bit [31:0] value;
  bit [127:0] pattern = {4{32'hA5C3_0F96}};
  int unsigned ring_size = 4;
  bit [31:0] base = 32'h3000_0000;

  rf = new(64'(seed) + 97);
  bring_up(seed);
  start_traffic(64);
  acq.profile_bus = model_band[ML_BAND_L1].engine.profile_bus();
  memory.fill(base, ring_size, pattern);
  acq_reader = new(firmware, memory, ML_RING_ACQUISITION);
  acq_reader.configure(base, ring_size, ring_size);
  acq_reader.paused = 1;
  fork
    acq_reader.run();
  join_none
  firmware.write(REG_IRQ_ENABLE, 32'(1) << (IRQ_RING_DROP_LSB + ML_RING_ACQUISITION));
  clear_irq(32'hFFFF_FFFF);

  // FILL, THEN DROP
  for (int n = 0; n < 8; n++) begin
    ml_acq_ref_pkg::ml_acq_job job = make_ca_job(random.range(1, 32), 0, 0, 128, 1, 1, random);
    job.set(0, ml_acq_ref_pkg::ACQ_NOW_BIT, 1, 1);
    if (n != 3) job.set(0, ml_acq_ref_pkg::ACQ_BAND_LSB, 2, 3);
    jobs.push_back(job);
    expected.push_back(n == 3 ? '0 : acq.rejected(job, ml_acq_ref_pkg::ACQ_STATUS_BAD_BAND));
  end
  for (int n = 0; n < 6; n++) begin
    post_acq_job(jobs[n]);
    wait_acq_idle(4 * 531960);
    firmware.wait_cycles(2000);
    acq_reader.poll();
  end
  firmware.expect_read(acq_register(ml_acq_ref_pkg::ACQ_REG_DONE), 1, "DONE with the ring full");
  firmware.expect_read(acq_register(ml_acq_ref_pkg::ACQ_REG_REJECTS), 5,
                       "REJECTS with the ring full");
  firmware.expect_read(ring_address(ML_RING_ACQUISITION, RING_WRITE_OFFSET), ring_size - 1,
                       "R_WRITE of the full acquisition ring");
  firmware.expect_read(ring_address(ML_RING_ACQUISITION, RING_DROPS_OFFSET), 3,
                       "R_DROPS of the full acquisition ring");
  expect_irq_bit(IRQ_RING_DROP_LSB + ML_RING_ACQUISITION, 1, "acquisition ring drop");
  check(irq === 1'b1, "irq low with the acquisition drop enabled and set");
  for (int n = 0; n < ring_size; n++) begin
    bit [511:0] stored = memory.read_record(base + 32'(64 * n));
    if (n < ring_size - 1) begin
      if (stored != expected[n])
        fail($sformatf("acquisition ring record %0d is not the record of job %0d", n, n));
    end else if (stored != {4{pattern}}) begin
      fail("the slot at R_READ - 1 of the full acquisition ring was written");
    end
  end
  check_equal("records read while the reader is stopped", acq_reader.records.size(), 0);

  // DRAIN AND CONTINUE
  clear_irq(32'(1) << (IRQ_RING_DROP_LSB + ML_RING_ACQUISITION));
  acq_reader.paused = 0;
  acq_reader.poll();
  for (int n = 6; n < 8; n++) begin
    post_acq_job(jobs[n]);
    wait_acq_idle(3 * 531960);
  end
  firmware.wait_cycles(4000);
  acq_reader.poll();
  acq_reader.running = 0;
  check_equal("acquisition records read", acq_reader.records.size(), 5);
  foreach (acq_reader.records[k]) begin
    int job_number = k < 3 ? k : k + 3;
    if (acq_reader.records[k] != expected[job_number])
      fail($sformatf("record %0d read from the ring is not the record of job %0d", k, job_number));
  end
  firmware.expect_read(ring_address(ML_RING_ACQUISITION, RING_DROPS_OFFSET), 3,
                       "R_DROPS after the drain");
  expect_irq_bit(IRQ_RING_DROP_LSB + ML_RING_ACQUISITION, 0, "acquisition ring drop after drain");
  firmware.expect_read(acq_register(ml_acq_ref_pkg::ACQ_REG_REJECTS), 7, "REJECTS at the end");
endtask

task automatic run_acq_tests(string name, int seed, output bit found);
  found = 1'b1;
  case (name)
    "acq_aided_cm": run_aided_top(seed, 0);
    "acq_aided_l5": run_aided_top(seed, 1);
    "acq_aided_l5_weak": run_aided_top(seed, 1, ml_acq_ref_pkg::ACQ_L5_NONCOHERENT_MAX, 40.0);
    "acq_ring_full": test_acq_ring_full(seed);
    default: found = 1'b0;
  endcase
endtask
