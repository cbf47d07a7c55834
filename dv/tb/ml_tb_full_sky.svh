`include "ml_sym_ref.svh"

// FULL SKY WITH THE LOOP CLOSED
localparam bit [31:0] SKY_M_SOFT = 32'h4000;
localparam int SKY_UPDATE_BLOCKS = 8;  // an update takes effect at its dump's block plus 8
localparam int SKY_START_BLOCKS = 24;  // setup of 24 channels a band, with slews
localparam bit [9:0] SKY_NH10 = 10'b10_1011_0000;  // chip i in bit i
localparam int SKY_QUEUE_POLL = 3000;

// A ring reader that keeps the largest level it found: the records taken in one poll are
// the level of the ring when R_WRITE was read.
class ml_level_reader extends ml_ring_reader;
  int unsigned worst_level = 0;

  function new(ml_firmware firmware, ml_axi_memory memory, int ring);
    super.new(firmware, memory, ring);
  endfunction

  task poll();
    int unsigned earlier = records_read;
    super.poll();
    if (records_read - earlier > worst_level) worst_level = records_read - earlier;
  endtask

  task run();
    running = 1;
    while (running) begin
      poll();
      firmware.wait_cycles(poll_cycles);
    end
  endtask
endclass

ml_level_reader sky_readers[ML_RINGS];
ml_sym_ref sky_sym;
bit [511:0] sky_sym_expected[int][$];
int unsigned sky_softs;
int sky_prn[$];
ml_latch_t sky_latches[$];
ml_model_pkg::ml_capture sky_captured[int];
int unsigned sky_capture_counts[$];
int sky_bands_started;

// Update monitor
bit sky_watching;
longint sky_worst_delay;  // sample edges from the last input slot of a dump's block
string sky_worst_name;
int unsigned sky_updates_seen;
int unsigned sky_worst_queue;

// SKY
function automatic ml_loop_track_t sky_plan(int band, int channel, ml_random random,
                                            output int delay);
  ml_loop_track_t track;
  ml_profile profile;
  track.band = band;
  track.channel = channel;
  track.kind = band == ML_BAND_L1 ? KIND_CA :
      band == ML_BAND_L5 ? KIND_L5 : random.chance(50) ? KIND_L2C : KIND_CA;
  track.pilot = track.kind == KIND_L5;
  track.arm_cn0 = 40.0 + real'(random.range(0, 80)) / 10.0;
  track.doppler = (real'(random.range(200, 3500))) * (random.chance(50) ? 1.0 : -1.0);
  track.doppler_rate = (real'(random.range(50, 298)) / 10.0) * (random.chance(50) ? 1.0 : -1.0);
  track.carrier_cycles = random.uniform();
  profile = new(track.kind);
  track.chip_rate = real'(profile.ms_chips) * 1000.0;
  track.carrier_hz = BAND_CARRIER[band];
  track.phase_offset = track.pilot ? 0.25 : 0.0;
  case (track.kind)
    KIND_CA:  track.period_chips = 1023.0;
    KIND_L2C: track.period_chips = 2.0 * real'(CL_LENGTH);
    default:  track.period_chips = 20.0 * 10230.0;
  endcase

  // The satellite starts delay chips into its code, which the start state absorbs as a
  // code error. Delays stay within two milliseconds of code to keep the slews short.
  delay = int'(random.range(0, 2 * profile.ms_chips - 1));
  track.frequency_error = (random.chance(50) ? 1.0 : -1.0) * (1.0 + random.uniform());
  track.code_error = real'(delay) +
      (random.chance(50) ? 1.0 : -1.0) * (0.08 + 0.04 * random.uniform());
  track.phase_error = 0.04 * random.uniform() - 0.02;
  track.dll_bandwidth = 2.4;
  track.count_origin = random.next();
  return track;
endfunction

task automatic sky_start_channel(int index, bit [31:0] start_block);
  ml_loop_track_t track = loop_tracks[index];
  ml_loop_start_t state = loop_start_state(track, start_block);
  bit [26:0] init_state[ML_LFSRS];
  bit [31:0] corr[4];
  bit arm = track.pilot;
  int dither = track.kind == KIND_CA ? 4 : track.kind == KIND_L2C ? 5 : 7;
  satellite_init(track.kind, sky_prn[index], init_state);
  corr[0] = {corr_field(128, arm, 0), corr_field(0, arm, 0)};
  corr[1] = {corr_field(0, arm, 1), corr_field(-128, arm, 0)};
  corr[2] = {corr_field(128, 0, 0), corr_field(0, 0, 0)};
  corr[3] = {corr_field(512, arm, 0), corr_field(-128, 0, 0)};
  firmware.setup_channel(track.band, track.channel, cfg_lane(track.kind, 1, dither, 32, 1), corr,
                         init_state, state.carrier_rate, state.code_rate, state.carrier_phase,
                         state.code_fraction, track.count_origin, state.slew_chips,
                         16'(start_block));
endtask

task automatic sky_start_band(int band, bit [31:0] start_block);
  foreach (loop_tracks[i]) if (loop_tracks[i].band == band) sky_start_channel(i, start_block);
  sky_bands_started++;
endtask

// SYMBOL PATH
task automatic sky_sym_write(bit [15:0] address, bit [31:0] value);
  bit error;
  int read_data, mask;
  firmware.write(address, value);
  sky_sym.register_access(1, int'(address), int'(value), 0, error, read_data, mask);
  check(!error, $sformatf("symbol model refused 0x%08h at 0x%04h", value, address));
endtask

// The loop program tracks every signal at 1 ms. C/A and L5 channels take either the
// short flag or one value a bit or symbol, and CM channels take one value a symbol. With
// one decoder step a window, detection records come every 2 ms and C/A bit records
// every 32 ms.
task automatic sky_configure_symbols(ml_random random);
  sky_sym_write(REG_SYM_POLY, 32'h79 << POLY_G1_LSB | 32'h5B << POLY_G2_LSB);
  sky_sym_write(REG_SYM_SYNC, 32'(4) << SYNC_THRESHOLD_LSB | 32'(SKY_NH10) << SYNC_SECONDARY_LSB);
  sky_sym_write(REG_SYM_DETECT,
                32'(POWER_DUMPS_RESET) << DETECT_POWER_DUMPS_LSB |
                32'(1) << DETECT_MESSAGE_STEPS_LSB | 32'(CODED_SHIFT_RESET) << DETECT_CODED_SHIFT_LSB |
                32'(MESSAGE_LEVEL_RESET) << DETECT_MESSAGE_LEVEL_LSB);
  foreach (loop_tracks[i]) begin
    ml_loop_track_t track = loop_tracks[i];
    bit [2:0] mode = track.kind == KIND_CA ? SYM_MODE_CA : track.kind == KIND_L2C ? SYM_MODE_CM :
        SYM_MODE_L5;
    bit short_dumps = track.kind != KIND_L2C && random.chance(50);
    sky_sym_write(REG_SYM_SELECT, 32'(track.band) << 5 | 32'(track.channel));
    sky_sym_write(
        REG_SYM_CONFIG,
        32'(mode) << CONFIG_MODE_LSB | 32'(short_dumps) << CONFIG_SHORT_BIT | 32'(random.range(6, 11
        )) << CONFIG_SHIFT_LSB);
  end
endtask

// MODEL WITH THE LOOP AND THE SYMBOL PATH
function automatic void sky_dispatch(bit [511:0] record);
  int band = int'(record[REC_BAND_LSB+:ML_BAND_BITS]);
  int channel = int'(record[REC_CHANNEL_LSB+:ML_CHANNEL_BITS]);
  int who = 32 * band + channel;
  ml_loop_outputs outputs;
  if (record[REC_GENERATION_LSB+:ML_GENERATION_BITS] != model_band[band].generation[channel]) begin
    fail({"model dump of an old generation: ", dump_name(record)});
    return;
  end
  outputs = loop_iss.run(record, loop_ready);
  loop_iss_dispatches++;
  check(!outputs.aborted && !outputs.halted, {"model routine aborted or halted: ", dump_name(record)
        });
  if (outputs.cycles > int'(loop_iss_max_cycles)) loop_iss_max_cycles = outputs.cycles;
  check_equal("model jobs", outputs.jobs.size(), 0);
  foreach (outputs.cmds[k]) begin
    ml_model_pkg::ml_command command = new();
    bit [RESULT_BITS-1:0] result;
    command.from_word(outputs.cmds[k]);
    check_equal("loop command opcode", command.op, CMD_NCO);
    result = model_band[band].command(command);
    check_equal("model status of a loop NCO", result[RESULT_STATUS_LSB+:CMD_STATUS_BITS], CMD_OK);
    loop_iss_commands++;
  end
  foreach (outputs.softs[k]) begin
    sky_sym.generation_event(band, channel, int'(model_band[band].generation[channel]));
    sky_sym.soft_value(outputs.softs[k]);
    sky_softs++;
  end
  while (sky_sym.records.size() != 0) begin
    bit [511:0] made = sky_sym.records.pop_front();
    sky_sym_expected[32*int'(made[REC_BAND_LSB+:ML_BAND_BITS])+int'(
        made[REC_CHANNEL_LSB+:ML_CHANNEL_BITS])].push_back(
        made);
  end
  foreach (outputs.records[k]) loop_expected_records[who].push_back(outputs.records[k]);
endfunction

// loop_model_run with the latches armed over their blocks
function automatic void sky_model_run(longint unsigned last_block);
  bit gap;
  bit [23:0] data;
  bit [7:0] track[ML_BANDS];
  longint unsigned block;
  longint unsigned slot = model_fe.input_index;
  while (1) begin
    bit [511:0] pass_dumps[$];
    foreach (fe_commits[k])
    if (fe_commits[k].boundary * 1024 == slot)
      model_fe.commit_at_block(fe_commits[k].boundary, fe_commits[k].band, fe_commits[k].dc_enable,
                               fe_commits[k].dc_shift, fe_commits[k].gain);
    model_input(slot, gap, data);
    slot++;
    if (!model_fe.push_slot(gap, data, track, block)) continue;

    foreach (profile_commits[k])
    if (profile_commits[k].boundary == block + 1)
      for (int band = 0; band < ML_BANDS; band++)
      for (int profile = 0; profile < ML_PROFILES; profile++)
      model_band[band].engine.profiles[profile].from_regs(profile_commits[k].registers[profile]);
    while (model_command_index < firmware.command_log.size() &&
           firmware.command_log[model_command_index].block_after <= block) begin
      ml_command_log_t entry = firmware.command_log[model_command_index];
      model_command(entry,
                    model_band[entry.band].state[entry.channel] != RUN_ACTIVE &&
                    entry.block_before == entry.block_after);
      model_command_index++;
    end

    // LATCH ARMED OVER ITS BLOCK
    foreach (sky_latches[k])
    if (longint'(sky_latches[k].block) == block)
      for (int band = 0; band < ML_BANDS; band++) begin
        model_band[band].engine.captures.delete();
        model_band[band].engine.latch_armed = 1;
        model_band[band].engine.latch_block = sky_latches[k].block;
        model_band[band].engine.latch_position = sky_latches[k].position;
      end

    for (int band = 0; band < ML_BANDS; band++) begin
      ml_model_pkg::ml_dump dumps[$];
      model_band[band].pass(32'(block), model_fe.block_samples[band], dumps);
      foreach (dumps[k]) begin
        if (dumps[k].raw_log) expected_dumps[band][dumps[k].channel].push_back(dumps[k].record);
        pass_dumps.push_back(dumps[k].record);
      end
    end

    foreach (sky_latches[k])
    if (longint'(sky_latches[k].block) == block)
      for (int band = 0; band < ML_BANDS; band++) begin
        foreach (model_band[band].engine.captures[index]) begin
          ml_model_pkg::ml_capture capture = model_band[band].engine.captures[index];
          sky_captured[1024*k+32*band+capture.channel] = capture;
          sky_capture_counts[k]++;
        end
        model_band[band].engine.latch_armed = 0;
      end

    foreach (pass_dumps[k]) sky_dispatch(pass_dumps[k]);
    if (block >= last_block) break;
  end
endfunction

// MONITORS
// A loop update is sampled at the falling edge of its transfer. Its delay runs from the
// sample edge that presented the last input slot of the dump's block.
task automatic sky_watch_updates();
  longint origin = longint'(combined_rises[segments[0].rise_index]) + 2 -
      longint'(segments[0].start_slot);
  while (sky_watching) begin
    @(negedge clk_core);
    for (int band = 0; band < ML_BANDS; band++)
    if (probe_loop_cmd_valid[band] === 1'b1 && probe_loop_cmd_ready[band] === 1'b1) begin
      bit [CMD_BITS-1:0] word = probe_loop_cmd_data[band*CMD_BITS+:CMD_BITS];
      longint now_slot = longint'(sample_edges) - origin;
      longint now_block = now_slot / 1024;
      longint effective, dump_end, delay;
      if (word[CMD_OP_LSB+:CMD_OP_BITS] != CMD_NCO) continue;
      effective = now_block + longint'($signed(16'(word[CMD_DATA_LSB+:16] - 16'(now_block))));
      dump_end = 1024 * (effective - SKY_UPDATE_BLOCKS + 1) - 1;
      delay = now_slot - dump_end;
      sky_updates_seen++;
      if (delay > sky_worst_delay) begin
        sky_worst_delay = delay;
        sky_worst_name = $sformatf(
            "band %0d channel %0d, effective block %0d",
            band,
            word[CMD_CHANNEL_LSB+:ML_CHANNEL_BITS],
            effective
        );
      end
      check(delay < 1024 * SKY_UPDATE_BLOCKS, $sformatf(
            "loop update of band %0d channel %0d for block %0d came %0d input slots after its dump's block",
            band,
            word[CMD_CHANNEL_LSB+:ML_CHANNEL_BITS],
            effective,
            delay
            ));
    end
  end
endtask

task automatic sky_watch_queue();
  bit [31:0] value;
  while (sky_watching) begin
    firmware.read(REG_LOOP_QUEUE, value);
    if (value[7:0] > sky_worst_queue) sky_worst_queue = value[7:0];
    firmware.wait_cycles(SKY_QUEUE_POLL);
  end
endtask

// HOST TRAFFIC
task automatic sky_start_traffic();
  bit [31:0] start;
  bit [31:0] bases[ML_RINGS] = '{32'h1000_0000, 32'h2000_0000, 32'h3000_0000};
  int unsigned sizes[ML_RINGS] = '{1024, 128, 16};
  firmware.read(REG_FE_START, start);
  model_reset(combined_rises.size() - 1, start);
  commit_profiles(1);
  for (int ring = 0; ring < ML_RINGS; ring++) begin
    sky_readers[ring] = new(firmware, memory, ring);
    sky_readers[ring].configure(bases[ring], sizes[ring], sizes[ring] / 2);
  end
  dump_reader = sky_readers[ML_RING_DUMP];
  meas_reader = sky_readers[ML_RING_MEASUREMENT];
  for (int ring = 0; ring < ML_RINGS; ring++) begin
    automatic int r = ring;
    fork
      sky_readers[r].run();
    join_none
  end
endtask

// Aided L5 search for one of the sky's L5 satellites, on the tracking stream 1 ms ahead
task automatic sky_post_job(ml_random random, output ml_acq_ref_pkg::ml_acq_job job,
                            output longint unsigned first);
  ml_aided_plan_t plan = aided_plan(1);
  bit [31:0] now_sample;
  int index;
  do index = random.range(0, loop_tracks.size() - 1); while (loop_tracks[index].band != ML_BAND_L5);
  firmware.read(time_register(TIME_SAMPLE_OFFSET), now_sample);
  first = longint'(now_sample) + longint'(1.0e-3 * plan.stream_rate);
  job = make_aided_top_job(
      plan,
      sky_prn[index],
      random.range(
          0, 1
      ),
      random.range(
          0, 299
      ),
      32'(first) & 32'hFF_FFFF,
      loop_tracks[index].doppler,
      random
  );
  post_acq_job(job);
  $display("full sky: aided L5 job for PRN %0d posted, snapshot from sample %0d", sky_prn[index],
           first);
endtask

task automatic sky_latch(ml_random random);
  bit [31:0] now;
  firmware.read(REG_BLOCK, now);
  sky_latches.push_back('{now + 3, random.range(0, ML_BLOCK_SAMPLES - 1)});
  sky_capture_counts.push_back(0);
  run_latch(sky_latches[$]);
endtask

task automatic sky_front_end_commit(ml_random random);
  bit [31:0] boundary;
  bit [7:0] gain[ML_BANDS];
  bit [3:0] shift[ML_BANDS];
  for (int band = 0; band < ML_BANDS; band++) begin
    gain[band]  = 8'(random.range(48, 160));
    shift[band] = 4'(random.range(6, 14));
    firmware.write(REG_FE_BASE + 16'(FE_BAND_STRIDE * band) + REG_FE_CTRL_OFFSET,
                   32'(1) << FE_DC_ENABLE_BIT | 32'(shift[band]) << FE_DC_SHIFT_LSB);
    firmware.write(REG_FE_BASE + 16'(FE_BAND_STRIDE * band) + REG_FE_GAIN_OFFSET, gain[band]);
  end
  firmware.commit(boundary);
  for (int band = 0; band < ML_BANDS; band++)
    fe_commits.push_back('{boundary, band, 1'b1, shift[band], gain[band]});
  $display("full sky: front-end settings committed at block %0d", boundary);
endtask

// CHECKS
function automatic void sky_split(bit [511:0] records[$], output bit [511:0] dumps[$],
                                  output bit [511:0] loop_records[$],
                                  output bit [511:0] symbol_records[$]);
  dumps.delete();
  loop_records.delete();
  symbol_records.delete();
  foreach (records[k])
  case (record_type(
      records[k]
  ))
    REC_DUMP: dumps.push_back(records[k]);
    REC_LOOP_STATUS: loop_records.push_back(records[k]);
    REC_DECODED, REC_DETECTION: symbol_records.push_back(records[k]);
    default: fail($sformatf("record of type %0d in the dump ring", record_type(records[k])));
  endcase
endfunction

// Per channel the ring must hold the model's records in order, and at most a few more
// made from dumps after the last compared block.
function automatic void sky_compare_channel_records(string what, bit [511:0] actual[$],
                                                    bit [511:0] expected[int][$], int extra,
                                                    output int unsigned compared);
  bit [511:0] by_channel[int][$];
  compared = 0;
  foreach (actual[k])
  by_channel[32*int'(actual[k][REC_BAND_LSB+:ML_BAND_BITS])+int'(
        actual[k][REC_CHANNEL_LSB+:ML_CHANNEL_BITS])].push_back(
      actual[k]);
  foreach (by_channel[who])
  check(expected.exists(who), $sformatf(
        "%s records of band %0d channel %0d, which the model never made", what, who / 32, who % 32
        ));
  foreach (expected[who]) begin
    string name = $sformatf("%s records of band %0d channel %0d", what, who / 32, who % 32);
    int unsigned delivered = by_channel.exists(who) ? by_channel[who].size() : 0;
    check(delivered >= expected[who].size() && delivered <= expected[who].size() + extra, $sformatf(
          "%s: %0d delivered, the model made %0d up to the last block",
          name,
          delivered,
          expected[who].size()
          ));
    foreach (expected[who][k]) begin
      if (k >= delivered) break;
      compared++;
      if (by_channel[who][k] != expected[who][k]) begin
        fail($sformatf("%s: record %0d differs from the model", name, k));
        $display("  expected %0128h", expected[who][k]);
        $display("  actual   %0128h", by_channel[who][k]);
      end
    end
  end
endfunction

function automatic void sky_report_symbols(bit [511:0] records[$]);
  int unsigned bits[3] = '{0, 0, 0};
  int unsigned detections = 0;
  foreach (records[k])
  if (record_type(records[k]) == REC_DETECTION) detections++;
  else if (records[k][42:41] < 3) bits[records[k][42:41]]++;
  $display("full sky: symbol records: %0d C/A bits, %0d symbol signs, %0d decoder, %0d detection",
           bits[0], bits[1], bits[2], detections);
endfunction

// Lock is reported, not checked: the loop's settling is the subject of the loop tests.
function automatic void sky_report_lock();
  int unsigned locked = 0, with_record = 0;
  foreach (loop_tracks[i]) begin
    int who = 32 * loop_tracks[i].band + loop_tracks[i].channel;
    bit [511:0] last;
    if (!loop_expected_records.exists(who) || loop_expected_records[who].size() == 0) continue;
    last = loop_expected_records[who][loop_expected_records[who].size()-1];
    with_record++;
    if ((last[LREC_LOCK_LSB+:8] & (LOOP_F_PHASE | LOOP_F_SIGNAL)) == (LOOP_F_PHASE | LOOP_F_SIGNAL))
      locked++;
  end
  $display("full sky: %0d of %0d channels with a status record show phase lock and signal", locked,
           with_record);
endfunction

task automatic sky_check_job(ml_acq_ref_pkg::ml_acq_job job, longint unsigned first);
  ml_aided_plan_t plan = aided_plan(1);
  ml_acq_ref_pkg::ml_acq_model acq = new();
  bit [511:0] results[$];
  bit [511:0] expected;
  byte unsigned snapshot[];
  foreach (sky_readers[ML_RING_ACQUISITION].records[k])
    if (record_type(sky_readers[ML_RING_ACQUISITION].records[k]) == REC_ACQUISITION)
      results.push_back(sky_readers[ML_RING_ACQUISITION].records[k]);
  check_equal("acquisition records", results.size(), 1);
  if (results.size() == 0) return;
  foreach (profile_commits[k])
    for (int p = 0; p < ML_PROFILES; p++)
      model_band[plan.band].engine.profiles[p].from_regs(profile_commits[k].registers[p]);
  acq.profile_bus = model_band[plan.band].engine.profile_bus();
  check_equal("model check of the aided L5 job", acq.check(job), ml_acq_ref_pkg::ACQ_STATUS_OK);
  model_stream_samples(plan.band, plan.tracking, first, job.snapshot_samples(), snapshot);
  expected = acq.search(job, snapshot, 32'(first) & 32'hFF_FFFF);
  $display("full sky: acquisition expected %s", acq_summary(expected));
  $display("full sky: acquisition actual   %s", acq_summary(results[0]));
  if (results[0] != expected) fail("acquisition record differs from the model");
endtask

task automatic sky_check_symbol_counters();
  bit [31:0] value[SYM_COUNTERS];
  string names[SYM_COUNTERS] = '{
      "SYM_ACCEPTED",
      "SYM_STALE",
      "SYM_ERASED",
      "SYM_LATE",
      "SYM_RESYNCS",
      "SYM_IGNORED",
      "SYM_RECORDS",
      "SYM_STEPS"
  };
  for (int k = 0; k < SYM_COUNTERS; k++) begin
    firmware.read(REG_SYM_COUNTER_BASE + 16'(4 * k), value[k]);
    // Values of dumps after the last compared block only add to the counts.
    if (k == SYM_COUNT_STALE || k == SYM_COUNT_LATE || k == SYM_COUNT_RESYNCS ||
        k == SYM_COUNT_IGNORED)
      check_equal(names[k], value[k], sky_sym.counter[k]);
    else
      check(int'(value[k]) >= sky_sym.counter[k], $sformatf(
            "%s %0d, the model counted %0d up to the last block",
            names[k],
            value[k],
            sky_sym.counter[k]
            ));
  end
  $display(
      "full sky: symbol path accepted %0d values, %0d records, %0d steps (model %0d, %0d, %0d)",
      value[SYM_COUNT_ACCEPTED], value[SYM_COUNT_RECORDS], value[SYM_COUNT_STEPS],
      sky_sym.counter[SYM_COUNT_ACCEPTED], sky_sym.counter[SYM_COUNT_RECORDS],
      sky_sym.counter[SYM_COUNT_STEPS]);
endtask

// TEST
task automatic test_full_sky(int seed);
  ml_random random = new(64'(seed));
  int run_ms = 6;
  int tracked_ms;
  bit [31:0] now, start, status;
  bit [31:0] counters[string];
  bit [511:0] dumps[$], loop_records[$], symbol_records[$];
  longint unsigned last_block, first;
  ml_acq_ref_pkg::ml_acq_job job;
  int unsigned compared;
  void'($value$plusargs("run_ms=%d", run_ms));

  // SKY
  // Satellites are on the air from the first sample, so RF sample n is their step n.
  rf = new(64'(seed) + 11);
  loop_tracks.delete();
  loop_expected_records.delete();
  loop_iss_dispatches = 0;
  loop_iss_commands   = 0;
  loop_iss_max_cycles = 0;
  sky_prn.delete();
  sky_sym = new();
  for (int band = 0; band < ML_BANDS; band++)
    for (int channel = 0; channel < ML_CHANNELS; channel++) begin
      ml_satellite satellite;
      int delay;
      ml_loop_track_t track = sky_plan(band, channel, random, delay);
      satellite = new(track.kind, channel + 1, band, random.next());
      satellite.navigation = 1;
      satellite.coded = track.kind != KIND_CA;
      satellite.doppler = track.doppler;
      satellite.doppler_rate = track.doppler_rate;
      satellite.doppler_jerk = 0.0;
      satellite.carrier_cycles = track.carrier_cycles;
      satellite.amplitude = loop_amplitude(track, rf.noise_sigma[band]);
      satellite.delay_chips(delay);
      rf.add(band, satellite);
      loop_tracks.push_back(track);
      sky_prn.push_back(channel + 1);
    end

  bring_up(seed);
  sky_start_traffic();
  loop_rf_origin = longint'(combined_rises[segments[0].rise_index]) + 1 -
      longint'(segments[0].start_slot);
  loop_install_program("sw/loop/ml_loop.s");
  loop_write_settings(LOOP_RUN_SHORT);
  sky_configure_symbols(random);
  firmware.write(REG_LOOP_CTRL, 32'(1) << LOOP_CTRL_RUN_BIT);

  // CHANNELS, 24 A BAND, STARTED AT ONE BLOCK
  firmware.read(REG_BLOCK, now);
  start = now + SKY_START_BLOCKS;
  foreach (loop_tracks[i]) begin
    ml_loop_track_t track = loop_tracks[i];
    ml_loop_start_t state = loop_start_state(track, start);
    loop_write_channel(track, state.start_hz, state.carrier_rate);
    loop_data_write(11'(512 * track.band + LOOP_CHANNEL_WORDS * track.channel + LOOP_W_MODE),
                    32'(track.pilot ? LOOP_ROUTINE_PLL : LOOP_ROUTINE_COSTAS) |
                        32'(track.pilot ? LOOP_SET_PLL : LOOP_SET_COSTAS) << 8 |
                        LOOP_M_XCORR_CHECK | SKY_M_SOFT);
  end
  firmware.read(REG_BLOCK, now);
  $display("full sky: loop words of 72 channels written by block %0d, start block %0d", now, start);
  sky_bands_started = 0;
  for (int band = 0; band < ML_BANDS; band++) begin
    automatic int b = band;
    fork
      sky_start_band(b, start);
    join_none
  end
  wait (sky_bands_started == ML_BANDS);
  firmware.read(REG_BLOCK, now);
  check($signed(start - now) > 0, $sformatf(
        "setup ended in block %0d, not before the start block %0d", now, start));
  $display("full sky: 72 channels set up by block %0d", now);
  firmware.wait_block(start + 2);
  foreach (loop_tracks[i]) begin
    firmware.channel_status(loop_tracks[i].band, loop_tracks[i].channel, status);
    check_equal("channel state after the start block", status[CHST_STATE_LSB+:RUN_STATE_BITS],
                RUN_ACTIVE);
  end

  // TRAFFIC
  sky_watching = 1;
  sky_worst_delay = 0;
  sky_updates_seen = 0;
  sky_worst_queue = 0;
  fork
    if (INTERNAL_PROBES) sky_watch_updates();
    sky_watch_queue();
  join_none
  for (int step = 0; step < run_ms; step++) begin
    if (step == 0) sky_post_job(random, job, first);
    if (step % 8 == 1) sky_latch(random);
    if (step == run_ms / 2) sky_front_end_commit(random);
    run_for_ms(step == 0 ? 0.8 : 1.0);
  end
  wait_acq_idle(8 * 531960);

  // STOP AND DRAIN
  firmware.read(REG_BLOCK, now);
  last_block = longint'(now) - 2;
  tracked_ms = int'((last_block - longint'(start)) * ML_BLOCK_SAMPLES / 20460);
  firmware.wait_cycles(3 * ML_BLOCK_CYCLES);
  read_loop_counters(counters);
  sky_watching = 0;
  foreach (sky_readers[ring]) begin
    sky_readers[ring].poll();
    sky_readers[ring].running = 0;
  end
  sky_split(sky_readers[ML_RING_DUMP].records, dumps, loop_records, symbol_records);

  // EVERYTHING AGAINST THE MODEL
  sky_model_run(last_block);
  void'(compare_dumps(dumps, last_block));
  expect_no_loss();
  for (int ring = ML_RING_MEASUREMENT; ring < ML_RINGS; ring++)
    firmware.expect_read(ring_address(ring, RING_DROPS_OFFSET), 0, "R_DROPS");
  loop_check_dumps(dumps, tracked_ms);
  sky_compare_channel_records("loop status", loop_records, loop_expected_records, 1, compared);
  $display("full sky: %0d loop status records compared bit for bit, %0d delivered", compared,
           loop_records.size());
  check(compared != 0, "no loop status record compared with the model");
  sky_compare_channel_records("symbol", symbol_records, sky_sym_expected, 2, compared);
  $display("full sky: %0d symbol records compared bit for bit, %0d delivered, %0d soft values",
           compared, symbol_records.size(), sky_softs);
  check(compared != 0, "no symbol record compared with the model");
  sky_report_symbols(symbol_records);
  sky_report_lock();
  sky_check_symbol_counters();
  sky_check_job(job, first);
  foreach (sky_latches[k])
    check_latch_records(sky_readers[ML_RING_MEASUREMENT].records, sky_latches[k], k, sky_captured,
                        sky_capture_counts[k]);
  check_equal("measurement records", sky_readers[ML_RING_MEASUREMENT].records.size(),
              MEAS_RECORDS * sky_latches.size());

  // LOOP COUNTERS
  check(
      counters["dispatches"] >= loop_iss_dispatches &&
        counters["dispatches"] <= loop_iss_dispatches + 24,
      $sformatf(
      "LOOP_DISPATCHES %0d, the model dispatched %0d up to block %0d",
      counters["dispatches"],
      loop_iss_dispatches,
      last_block
      ));
  check_equal("LOOP_MAILBOX_DROPS", counters["drops"], 0);
  check_equal("LOOP_STALE", counters["stale"], 0);
  check_equal("LOOP_REFUSALS", counters["refusals"], 0);
  check_equal("LOOP_ABORTS", counters["aborts"], 0);
  check_equal("LOOP_RESULT_ERRORS", counters["result errors"], 0);
  status = counters["status"];
  check(!status[LOOP_STATUS_HALTED_BIT], "loop processor halted");
  for (int band = 0; band < ML_BANDS; band++)
    firmware.expect_read(REG_CMD_REJECTS + 16'(4 * band), 0, "CMD_REJECTS");
  firmware.read(REG_LOOP_MAX_CYCLES, status);
  check(status <= LOOP_LIMIT_RESET, $sformatf("LOOP_MAX_CYCLES %0d", status));
  // The gate build cannot see the loop's command ports, so it counts no updates and
  // measures no service time. A late or lost update still changes the dumps, which carry
  // the late flag and are compared with the model.
  if (INTERNAL_PROBES)
    check(sky_updates_seen >= loop_iss_commands, $sformatf(
          "%0d loop updates seen on the command ports, the model sent %0d",
          sky_updates_seen,
          loop_iss_commands
          ));
  else $display("full sky: gate build, loop update monitor left out");

  // FIGURES
  $display("full sky: %0d ms tracked from block %0d, blocks up to %0d compared", tracked_ms, start,
           last_block);
  $display(
      "full sky: %0d dispatches, %0d rate updates in the model, LOOP_MAX_CYCLES %0d, model %0d",
      loop_iss_dispatches, loop_iss_commands, status, loop_iss_max_cycles);
  if (INTERNAL_PROBES)
    $display(
        "full sky: worst loop service %0d input slots (%0d core cycles, %.2f blocks) from the end of the dump's block to its update, %s",
        sky_worst_delay,
        13 * sky_worst_delay,
        real'(sky_worst_delay) / 1024.0,
        sky_worst_name
    );
  $display(
      "full sky: worst LOOP_QUEUE %0d, worst ring levels %0d dump, %0d measurement, %0d acquisition",
      sky_worst_queue, sky_readers[ML_RING_DUMP].worst_level,
      sky_readers[ML_RING_MEASUREMENT].worst_level, sky_readers[ML_RING_ACQUISITION].worst_level);
endtask
