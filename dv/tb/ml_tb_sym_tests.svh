// SYMBOL PATH ON THE LOOP PROGRAM
// The loop program tracks one satellite a band and passes its data-arm prompts to ml_sym.
// The model replays the dumps through the loop's instruction-set model and feeds its soft
// values to the independent symbol-path model.
typedef enum int {
  SYM_RUN_FAST,        // one symbol or bit a millisecond, one value each
  SYM_RUN_WRONG_PAIR,  // the same, coded channels starting on the second symbol of a pair
  SYM_RUN_SWITCH,      // L2 switched from L2C to C/A mid-track, an uncoded message on L5
  SYM_RUN_REAL,        // the signals' own rates, C/A bit sync and L5 secondary alignment
  SYM_RUN_LOST         // as fast, with one routine aborted before its soft value
} ml_sym_run_e;

typedef struct {
  int          mode;          // symbol path mode
  bit          short_dumps;
  int          shift;
  int          dump_ms;
  int          symbol_ms;     // length of a code symbol or uncoded bit in the RF
  bit          coded;         // message of the RF
  bit          decoded;       // the symbol path decodes it
  bit          wrong_pair;    // first value on the second symbol of a pair
  int          first_unit;    // dump period in progress at the start block, m0
  bit [31:0]   start_block;
  ml_satellite satellite;
} ml_sym_track_t;

localparam bit [31:0] SYM_M_SOFT = 32'h4000;
localparam bit [31:0] SYM_M_DATA_Q = 32'h10;
localparam bit [6:0] SYM_G1 = 7'o171;
localparam bit [6:0] SYM_G2 = 7'o133;
localparam int SYM_SET_LONG = 3;  // loop parameter set of 20 ms dumps
localparam int SYM_ROUTINE_L2_DETECT = 6;

ml_sym_track_t sym_tracks[$];
ml_sym_ref sym_model;
bit [511:0] sym_expected[int][$];
bit sym_expected_irq[int][$];  // the value that made the record also raised the detection event
int unsigned sym_softs;
real sym_soft_sum[int];  // magnitudes of each channel's values, for the quantization shift
int sym_soft_count[int];

// Routines aborted by a lowered cycle limit
int sym_abort_limit;  // 0 for none
bit sym_abort_pending[int];  // channels whose next dump in the window is aborted
longint unsigned sym_abort_first;  // pass blocks of the dumps it may reach
longint unsigned sym_abort_last;
longint unsigned sym_model_block;
int sym_aborts;
int sym_abort_softs;
bit sym_aborted[int];
bit [15:0] sym_last_epoch[int];
int sym_missing[int];  // epochs skipped between a channel's soft values

function automatic int sym_who(bit [511:0] record);
  return 32 * int'(record[REC_BAND_LSB+:ML_BAND_BITS]) +
      int'(record[REC_CHANNEL_LSB+:ML_CHANNEL_BITS]);
endfunction

// MODEL WITH THE LOOP AND THE SYMBOL PATH
function automatic void sym_model_dispatch(bit [511:0] record);
  int band = int'(record[REC_BAND_LSB+:ML_BAND_BITS]);
  int channel = int'(record[REC_CHANNEL_LSB+:ML_CHANNEL_BITS]);
  ml_loop_outputs outputs;
  int limit = loop_iss.limit;
  bit lowered = sym_abort_limit != 0 && sym_abort_pending.exists(32 * band + channel) &&
      sym_model_block >= sym_abort_first && sym_model_block <= sym_abort_last;
  if (lowered) loop_iss.limit = sym_abort_limit;
  outputs = loop_iss.run(record, loop_ready);
  loop_iss.limit = limit;
  loop_iss_dispatches++;
  if (lowered) begin
    sym_abort_pending.delete(32 * band + channel);
    sym_aborts += int'(outputs.aborted);
    sym_abort_softs += outputs.softs.size();
    if (outputs.aborted) sym_aborted[32 * band + channel] = 1'b1;
    $display("sym track: model routine of band %0d channel %0d in pass block %0d at limit %0d: aborted %0d, %0d commands, %0d soft values",
             band, channel, sym_model_block, sym_abort_limit, outputs.aborted, outputs.cmds.size(),
             outputs.softs.size());
  end
  check(!outputs.halted && (lowered || !outputs.aborted), {
        "model routine aborted or halted: ", dump_name(record)});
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
  foreach (outputs.records[k]) loop_expected_records[32*band+channel].push_back(outputs.records[k]);

  // Every channel keeps the generation it was enabled with, so the event is the present one.
  foreach (outputs.softs[k]) begin
    int records_before = sym_model.records.size();
    int irq_before = sym_model.irq_count[SYM_IRQ_DETECTION];
    int who = 32 * band + channel;
    bit [15:0] epoch = outputs.softs[k][SOFT_EPOCH_LSB+:16];
    if (sym_last_epoch.exists(who)) sym_missing[who] += int'(16'(epoch - sym_last_epoch[who] - 1));
    sym_last_epoch[who] = epoch;
    sym_model.generation_event(band, channel, model_band[band].generation[channel]);
    sym_model.soft_value(outputs.softs[k]);
    sym_softs++;
    sym_soft_sum[32*band+channel] +=
        loop_abs(real'($signed(outputs.softs[k][SOFT_VALUE_LSB+:16])));
    sym_soft_count[32*band+channel]++;
    for (int r = records_before; r < sym_model.records.size(); r++) begin
      int owner = sym_who(sym_model.records[r]);
      sym_expected[owner].push_back(sym_model.records[r]);
      sym_expected_irq[owner].push_back(r == sym_model.records.size() - 1 &&
                                        sym_model.irq_count[SYM_IRQ_DETECTION] != irq_before);
    end
  end
endfunction

// loop_model_run with the symbol path after the loop
function automatic void sym_model_run(longint unsigned last_block);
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
    for (int band = 0; band < ML_BANDS; band++) begin
      ml_model_pkg::ml_dump dumps[$];
      model_band[band].pass(32'(block), model_fe.block_samples[band], dumps);
      foreach (dumps[k]) begin
        if (dumps[k].raw_log) expected_dumps[band][dumps[k].channel].push_back(dumps[k].record);
        pass_dumps.push_back(dumps[k].record);
      end
    end
    sym_model_block = block;
    foreach (pass_dumps[k]) sym_model_dispatch(pass_dumps[k]);
    loop_sample_truth(block);
    if (block >= last_block) break;
  end
endfunction

// REGISTERS, WRITTEN TO THE DESIGN AND THE MODEL
task automatic sym_write(bit [15:0] address, bit [31:0] data);
  bit error;
  int read_data, mask;
  firmware.write(address, data);
  sym_model.register_access(1, int'(address), int'(data), 0, error, read_data, mask);
  check(!error, $sformatf("model refuses 0x%08h at 0x%04h", data, address));
endtask

task automatic sym_configure(int band, int channel, int mode, bit short_dumps, int shift);
  sym_write(REG_SYM_SELECT, 32'(32 * band + channel));
  sym_write(REG_SYM_CONFIG, 32'(mode) << CONFIG_MODE_LSB | 32'(short_dumps) << CONFIG_SHORT_BIT |
            32'(shift) << CONFIG_SHIFT_LSB);
endtask

// CHANNELS
function automatic int sym_dump_chips(int index);
  ml_profile profile = new(loop_tracks[index].kind);
  return int'(profile.ms_chips) * sym_tracks[index].dump_ms;
endfunction

// Dump period of the satellite's code in progress at a block, and the fraction of it passed
function automatic void sym_unit_at(int index, bit [31:0] block, output int unit,
                                    output real fraction);
  real units = loop_true_code(loop_tracks[index], loop_rf_sample(longint'(block) *
                              ML_BLOCK_SAMPLES)) / real'(sym_dump_chips(index));
  unit = int'($floor(units));
  fraction = units - $floor(units);
endfunction

// The generator draws its first symbol when it is built, before the test turns its
// navigation data on, and logs nothing for it. Logged symbol k is therefore sent in symbol
// period k + 1 of the satellite's code, and coded pairs start on odd periods.
function automatic int sym_sent_symbol(int index, int unit);
  return unit / (sym_tracks[index].symbol_ms / sym_tracks[index].dump_ms) - 1;
endfunction

// The first value (epoch 1) covers dump period m0 + 1. A start block is taken away from a
// period edge, and for one value a symbol also on the wanted pair phase.
task automatic sym_choose_start(int index, bit [31:0] earliest);
  for (bit [31:0] block = earliest; block < earliest + 400; block++) begin
    int unit;
    real fraction;
    sym_unit_at(index, block, unit, fraction);
    if (fraction < 0.15 || fraction > 0.85) continue;
    if (sym_tracks[index].decoded && sym_tracks[index].symbol_ms == sym_tracks[index].dump_ms &&
        (sym_sent_symbol(index, unit + 1) % 2 == 1) != sym_tracks[index].wrong_pair)
      continue;
    sym_tracks[index].start_block = block;
    sym_tracks[index].first_unit = unit;
    return;
  end
  fail($sformatf("no start block for track %0d", index));
endtask

// Symbol path mode and RF message of each band for a run
function automatic ml_sym_track_t sym_plan(int band, ml_sym_run_e run);
  ml_sym_track_t plan;
  plan.dump_ms = 1;
  plan.short_dumps = 0;
  plan.wrong_pair = run == SYM_RUN_WRONG_PAIR;
  plan.shift = band == ML_BAND_L1 ? 6 : 7;
  case (band)
    ML_BAND_L1: begin
      plan.mode = SYM_MODE_CA;
      plan.coded = 0;
      plan.symbol_ms = run == SYM_RUN_REAL ? 20 : 1;
      plan.short_dumps = run == SYM_RUN_REAL;
    end
    ML_BAND_L2: begin
      plan.mode = SYM_MODE_CM;
      plan.coded = 1;
      plan.symbol_ms = run == SYM_RUN_REAL ? 20 : 1;
      plan.dump_ms = run == SYM_RUN_REAL ? 20 : 1;
      if (run == SYM_RUN_REAL) plan.shift = 12;
    end
    default: begin
      plan.mode = SYM_MODE_L5;
      plan.coded = run != SYM_RUN_SWITCH;
      plan.symbol_ms = run == SYM_RUN_REAL ? 10 : 1;
      plan.short_dumps = run == SYM_RUN_REAL;
      if (run == SYM_RUN_REAL) plan.shift = 11;
    end
  endcase
  plan.decoded = plan.coded && plan.mode != SYM_MODE_CA;
  void'($value$plusargs($sformatf("sym_shift%0d=%%d", band), plan.shift));
  return plan;
endfunction

// L5 with 1 ms values needs the data arm's secondary code left in the dumps, so the profile
// of L5 wipes only the pilot's NH20 in the real-rate run.
task automatic sym_commit_profiles(bit l5_data_secondary);
  ml_profile_commit_t entry;
  bit [31:0] block;
  for (int kind = 0; kind < ML_PROFILES; kind++) begin
    ml_profile profile = new(ml_kind_e'(kind));
    if (kind == KIND_L5 && !l5_data_secondary) begin
      profile.sec_code[ML_ARM_DATA] = 0;
      profile.sec_length[ML_ARM_DATA] = 0;
    end
    firmware.program_profile(kind, profile);
    for (int index = 0; index < PROF_USED_REGS; index++)
    entry.registers[kind][index] = profile.register_value(index);
  end
  for (int band = 0; band < ML_BANDS; band++) begin
    firmware.write(REG_FE_BASE + 16'(FE_BAND_STRIDE * band) + REG_FE_CTRL_OFFSET,
                   32'(1) << FE_DC_ENABLE_BIT | 32'(FE_DC_SHIFT_RESET) << FE_DC_SHIFT_LSB);
    firmware.write(REG_FE_BASE + 16'(FE_BAND_STRIDE * band) + REG_FE_GAIN_OFFSET, FE_GAIN_RESET);
  end
  firmware.commit(block);
  entry.boundary = block;
  profile_commits.push_back(entry);
  for (int band = 0; band < ML_BANDS; band++)
    fe_commits.push_back('{block, band, 1'b1, 4'(FE_DC_SHIFT_RESET), 8'(FE_GAIN_RESET)});
endtask

task automatic sym_start_channel(int index);
  ml_loop_track_t track = loop_tracks[index];
  ml_loop_start_t state = loop_start_state(track, sym_tracks[index].start_block);
  bit [26:0] init_state[ML_LFSRS];
  bit [31:0] corr[4];
  bit arm = track.pilot;
  int dither = track.kind == KIND_CA ? 4 : track.kind == KIND_L2C ? 5 : 7;
  satellite_init(track.kind, loop_prn(index), init_state);
  corr[0] = {corr_field(128, arm, 0), corr_field(0, arm, 0)};
  corr[1] = {corr_field(0, arm, 1), corr_field(-128, arm, 0)};
  corr[2] = {corr_field(128, 0, 0), corr_field(0, 0, 0)};
  corr[3] = {corr_field(512, arm, 0), corr_field(-128, 0, 0)};
  firmware.setup_channel(track.band, track.channel, cfg_lane(
                         track.kind, sym_tracks[index].dump_ms, dither, 32, 1), corr, init_state,
                         state.carrier_rate, state.code_rate, state.carrier_phase,
                         state.code_fraction, track.count_origin, state.slew_chips,
                         16'(sym_tracks[index].start_block));
  loop_channels_started++;
endtask

// CHECKS
// Sent bits or signs behind a record, from the epoch of its first value
task automatic sym_check_bits(int index, bit [511:0] record, bit all_bits, ref int bits_checked,
                              ref int errors);
  ml_sym_track_t plan = sym_tracks[index];
  bit [1:0] source = record[DECODED_SOURCE_LSB+:SYM_SOURCE_BITS];
  int unconfirmed = all_bits ? 0 : int'(record[DECODED_UNCONFIRMED_LSB+:SYM_UNCONFIRMED_BITS]);
  int unit = plan.first_unit + int'(record[DECODED_EPOCH_LSB+:16]);
  int units_per_symbol = plan.symbol_ms / plan.dump_ms;
  int symbol = sym_sent_symbol(index, unit);
  int first;
  bit sent[$];
  string name = $sformatf("band %0d channel %0d", loop_tracks[index].band,
                          loop_tracks[index].channel);
  if (source == SYM_SOURCE_SIGNS) sent = plan.satellite.symbols;
  else sent = plan.satellite.data_bits;
  if (unconfirmed == SYM_RECORD_BITS) return;
  check(unit % units_per_symbol == 0 && (source != SYM_SOURCE_VITERBI || symbol % 2 == 0),
        $sformatf("%s: record of source %0d starts at epoch %0d, inside a symbol or pair", name,
                  source, record[DECODED_EPOCH_LSB+:16]));
  first = source == SYM_SOURCE_VITERBI ? symbol / 2 : symbol;
  if (first < 0) begin
    fail($sformatf("%s: record starts at epoch %0d, before the first symbol logged", name,
                   record[DECODED_EPOCH_LSB+:16]));
    return;
  end
  for (int k = 0; k < SYM_RECORD_BITS - unconfirmed; k++) begin
    if (first + k >= sent.size()) begin
      fail($sformatf("%s: record bit %0d is past the %0d sent", name, k, sent.size()));
      return;
    end
    bits_checked++;
    if (record[DECODED_BITS_LSB+k] != sent[first+k]) errors++;
  end
endtask

task automatic sym_check_records(bit [511:0] actual[$], ml_sym_run_e run);
  bit [511:0] by_channel[int][$];
  int min_decoded = 0;  // decoded records of every channel checked against the RF
  void'($value$plusargs("min_decoded=%d", min_decoded));
  foreach (actual[k]) by_channel[sym_who(actual[k])].push_back(actual[k]);
  foreach (by_channel[who])
    check(sym_expected.exists(who), $sformatf(
          "symbol records of band %0d channel %0d, which the model never made", who / 32, who % 32));
  foreach (loop_tracks[i]) begin
    int who = 32 * loop_tracks[i].band + loop_tracks[i].channel;
    string name = $sformatf("band %0d channel %0d", loop_tracks[i].band, loop_tracks[i].channel);
    bit [511:0] expected[$], got[$];
    int decoded = 0, detections = 0, bits_checked = 0, errors = 0, unconfirmed = 0;
    int confirmed_later_records = 0;
    if (sym_expected.exists(who)) expected = sym_expected[who];
    if (by_channel.exists(who)) got = by_channel[who];
    check(got.size() >= expected.size() && got.size() <= expected.size() + 1, $sformatf(
          "%s: %0d symbol records, the model made %0d up to the last block", name, got.size(),
          expected.size()));
    foreach (expected[k]) begin
      if (k >= got.size()) break;
      if (got[k] != expected[k]) begin
        bit [511:0] difference = got[k] ^ expected[k];
        bit new_fields_only = record_type(expected[k]) == REC_DETECTION ?
            difference == 512'(1) << DETECTION_PASS_BIT :
            (difference & ~(512'(6'h3F) << DECODED_UNCONFIRMED_LSB)) == 0;
        fail($sformatf("%s: symbol record %0d of type %0d differs from the model%s", name, k,
                       record_type(expected[k]), new_fields_only ?
                       ", only in the unconfirmed count or passed bit" : ""));
        $display("  expected %0128h", expected[k]);
        $display("  actual   %0128h", got[k]);
      end
    end

    // Bits against the RF, every record bit the model calls confirmed. After the switch the
    // L2 channel decodes noise, so only the model judges its records.
    if (run == SYM_RUN_SWITCH && loop_tracks[i].band == ML_BAND_L2) continue;
    // The unconfirmed bits of a record are decided by the next detection record of the
    // channel, which ends the window they left the decoder in.
    foreach (expected[k]) begin
      bit confirmed_later = 1'b0;
      if (record_type(expected[k]) == REC_DETECTION) begin
        detections++;
        continue;
      end
      decoded++;
      unconfirmed += int'(expected[k][DECODED_UNCONFIRMED_LSB+:SYM_UNCONFIRMED_BITS]);
      for (int j = k + 1; j < expected.size(); j++)
        if (record_type(expected[j]) == REC_DETECTION) begin
          confirmed_later = expected[j][DETECTION_PASS_BIT];
          break;
        end
      if (confirmed_later) confirmed_later_records++;
      sym_check_bits(i, expected[k], run == SYM_RUN_FAST || run == SYM_RUN_LOST ||
                     confirmed_later, bits_checked, errors);
    end
    $display("sym track: %s: %0d decoded and %0d detection records, %0d bits checked, %0d errors, %0d unconfirmed, %0d records confirmed by a later window",
             name, decoded, detections, bits_checked, errors, unconfirmed,
             confirmed_later_records);
    check_equal({name, ": bit errors in the model's confirmed bits"}, errors, 0);
    check(decoded >= min_decoded, $sformatf("%s: %0d decoded records, at least %0d wanted", name,
                                            decoded, min_decoded));

    // A record of the design may carry no wrong bit that it does not mark.
    bits_checked = 0;
    errors = 0;
    foreach (got[k])
      if (record_type(got[k]) == REC_DECODED) sym_check_bits(i, got[k], 1'b0, bits_checked, errors);
    check_equal({name, ": bit errors in the design's confirmed bits"}, errors, 0);
    if (sym_soft_sum.exists(who))
      $display("sym track: %s mean soft magnitude %.1f over %0d values", name,
               sym_soft_sum[who] / real'(sym_soft_count[who]), sym_soft_count[who]);
  end
endtask

// Carrier and code against the truth, reported only. A Costas slip of half a cycle inverts
// every later bit, and a wrong frequency lowers the prompt, so these explain bit errors and
// lock flags.
task automatic sym_report_truth();
  foreach (loop_tracks[i]) begin
    ml_loop_sample_t samples[$];
    real period = loop_phase_period(loop_tracks[i]);
    real reference, worst_code = 0.0;
    int slips = 0;
    if (loop_samples.exists(i)) samples = loop_samples[i];
    if (samples.size() == 0) continue;
    reference = samples[0].phase_error;
    foreach (samples[k]) begin
      if (loop_abs(samples[k].phase_error - reference) > period / 2.0) begin
        slips++;
        reference = samples[k].phase_error;
      end
      if (loop_abs(samples[k].code_error) > worst_code) worst_code = loop_abs(samples[k].code_error);
    end
    $display("sym track: band %0d truth at the end: %.2f Hz, %.1f deg, %0d slips of %.1f cycle, code %.4f chip (worst %.4f)",
             loop_tracks[i].band, samples[$].frequency_error,
             loop_wrap(samples[$].phase_error, period) * 360.0, slips, period, samples[$].code_error,
             worst_code);
  end
endtask

// Loop records bit exact, without the lock checks, for a channel that loses its signal
task automatic sym_check_loop_records(bit [511:0] actual[$]);
  bit [511:0] by_channel[int][$];
  foreach (actual[k]) by_channel[sym_who(actual[k])].push_back(actual[k]);
  foreach (loop_tracks[i]) begin
    int who = 32 * loop_tracks[i].band + loop_tracks[i].channel;
    bit [511:0] expected[$], got[$];
    if (loop_expected_records.exists(who)) expected = loop_expected_records[who];
    if (by_channel.exists(who)) got = by_channel[who];
    check(expected.size() > 0 && got.size() >= expected.size() && got.size() <= expected.size() + 1,
          $sformatf("band %0d: %0d loop records, the model made %0d", loop_tracks[i].band,
                    got.size(), expected.size()));
    foreach (expected[k])
      if (k < got.size() && got[k] != expected[k])
        fail($sformatf("band %0d: loop record %0d differs from the model", loop_tracks[i].band, k));
  end
endtask

task automatic sym_check_counters();
  bit [31:0] value;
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
    int expected = sym_model.counter[k];
    firmware.read(REG_SYM_COUNTER_BASE + 16'(4 * k), value);
    $display("sym track: %s %0d, model %0d", names[k], value, expected);
    // The design runs a few blocks past the model, at most one value a channel.
    if (k == SYM_COUNT_ACCEPTED || k == SYM_COUNT_RECORDS || k == SYM_COUNT_STEPS)
      check(int'(value) >= expected && int'(value) <= expected + 2 * ML_BANDS, $sformatf(
            "%s %0d, model %0d up to the last block", names[k], value, expected));
    else check_equal(names[k], value, expected);
  end
endtask

// ONE LOST SOFT VALUE
// A dump ends in the block of a code period edge, within a block either way of the truth.
function automatic bit sym_edge_in(int index, bit [31:0] block);
  int unit_before, unit_after;
  real fraction;
  sym_unit_at(index, block, unit_before, fraction);
  sym_unit_at(index, block + 1, unit_after, fraction);
  return unit_after != unit_before;
endfunction

// The limit is lowered in block B, where the target channels' dumps end in B + 2 to
// B + 2 + S and no other dump ends from B - 4 to B + S + 9, and restored after their
// aborts. Channels that start together have their edges in the same few blocks, so all of
// them can be targets. The model lowers the limit for those dumps.
task automatic sym_lose_value(int limit);
  bit [31:0] now, aborts, chosen;
  int span, targets = 0;
  bit target[ML_BANDS];
  firmware.read(REG_BLOCK, now);
  for (int s = 0; s <= 8 && targets == 0; s++)
  for (bit [31:0] block = now + 8; block < now + 60 && targets == 0; block++) begin
    bit lone = 1'b1;
    bit own[ML_BANDS];
    int count = 0;
    for (int i = 0; i < ML_BANDS; i++) begin
      own[i] = 1'b0;
      for (bit [31:0] b = block + 2; b <= block + 2 + 32'(s); b++) own[i] |= sym_edge_in(i, b);
      for (bit [31:0] b = block - 4; b <= block + 9 + 32'(s); b++)
      if (sym_edge_in(i, b) && !(own[i] && b >= block + 2 && b <= block + 2 + 32'(s)))
        lone = 1'b0;
      count += int'(own[i]);
    end
    if (lone && count > 0) begin
      chosen = block;
      span = s;
      target = own;
      targets = count;
    end
  end
  check(targets > 0, "no block with a lone group of dump edges");
  if (targets == 0) return;

  do firmware.read(REG_BLOCK, now); while ($signed(chosen - now) > 0);
  check(now == chosen, $sformatf("reached block %0d, past block %0d", now, chosen));
  firmware.write(REG_LOOP_LIMIT, 32'(limit));
  do begin
    firmware.read(REG_LOOP_ABORTS, aborts);
    firmware.read(REG_BLOCK, now);
  end while (int'(aborts) < targets && $signed(chosen + 32'(span) + 8 - now) > 0);
  firmware.write(REG_LOOP_LIMIT, LOOP_LIMIT_RESET);
  firmware.read(REG_BLOCK, now);
  check($signed(chosen + 32'(span) + 10 - now) > 0, $sformatf("limit restored in block %0d", now));
  sym_abort_limit = limit;
  foreach (target[i])
  if (target[i]) begin
    sym_abort_pending[32 * loop_tracks[i].band + loop_tracks[i].channel] = 1'b1;
    $display("sym track: band %0d dump ends in blocks %0d to %0d", loop_tracks[i].band,
             chosen + 2, chosen + 2 + 32'(span));
  end
  sym_abort_first = longint'(chosen) - 4;
  sym_abort_last = longint'(chosen) + 9 + longint'(span);
  $display("sym track: LOOP_LIMIT %0d from block %0d to %0d, LOOP_ABORTS %0d", limit, chosen,
           now, aborts);
endtask

// TEST
task automatic test_sym_track(int seed, ml_sym_run_e run);
  ml_random random = new(64'(seed) * 17 + 3);
  int run_ms = run == SYM_RUN_REAL ? 1400 : run == SYM_RUN_SWITCH ? 150 :
      run == SYM_RUN_FAST ? 200 : 132;
  int message_steps = run == SYM_RUN_SWITCH ? 24 : run == SYM_RUN_WRONG_PAIR ? 64 : 31;
  int message_level = MESSAGE_LEVEL_RESET;
  int switch_ms = 50;
  int lose_ms = 5;
  int lose_limit = 300;
  bit [31:0] now, earliest, status;
  bit [31:0] counters[string];
  bit [511:0] dumps[$], others[$], loop_records[$], symbol_records[$];
  longint unsigned last_block;
  void'($value$plusargs("run_ms=%d", run_ms));
  void'($value$plusargs("message_steps=%d", message_steps));
  void'($value$plusargs("message_level=%d", message_level));
  void'($value$plusargs("switch_ms=%d", switch_ms));
  void'($value$plusargs("lose_ms=%d", lose_ms));
  void'($value$plusargs("lose_limit=%d", lose_limit));

  rf = new(64'(seed) + 71);
  loop_tracks.delete();
  loop_samples.delete();
  loop_expected_records.delete();
  sym_tracks.delete();
  sym_expected.delete();
  sym_expected_irq.delete();
  sym_softs = 0;
  loop_iss_dispatches = 0;
  loop_iss_commands = 0;
  loop_iss_max_cycles = 0;
  sym_model = new();
  sym_soft_sum.delete();
  sym_soft_count.delete();
  sym_abort_limit = 0;
  sym_abort_pending.delete();
  sym_aborts = 0;
  sym_abort_softs = 0;
  sym_aborted.delete();
  sym_last_epoch.delete();
  sym_missing.delete();
  for (int band = 0; band < ML_BANDS; band++) begin
    ml_loop_track_t track = loop_plan(band, random, LOOP_RUN_SHORT);
    ml_sym_track_t plan = sym_plan(band, run);
    ml_satellite satellite = new(track.kind, loop_prn(band), band, random.next());
    ml_profile profile = new(track.kind);
    satellite.doppler = track.doppler;
    satellite.doppler_rate = track.doppler_rate;
    satellite.doppler_jerk = 0.0;
    satellite.carrier_cycles = track.carrier_cycles;
    satellite.amplitude = loop_amplitude(track, rf.noise_sigma[band]);
    satellite.navigation = 1;
    satellite.coded = plan.coded;
    satellite.generator = '{SYM_G1, SYM_G2};
    satellite.chips_per_symbol = profile.ms_chips * plan.symbol_ms;
    rf.add(band, satellite);
    plan.satellite = satellite;
    loop_tracks.push_back(track);
    sym_tracks.push_back(plan);
    $display(
        "sym track: band %0d channel %0d kind %0d, %.1f Hz at %.2f Hz/s, mode %0d, short %0d, coded %0d, %0d ms symbols",
        band, track.channel, track.kind, track.doppler, track.doppler_rate, plan.mode,
        plan.short_dumps, plan.coded, plan.symbol_ms);
  end

  bring_up(seed);
  firmware.read(REG_FE_START, now);
  model_reset(combined_rises.size() - 1, now);
  sym_commit_profiles(run != SYM_RUN_REAL);
  dump_reader = new(firmware, memory, ML_RING_DUMP);
  dump_reader.configure(32'h1000_0000, 1024, 512);
  fork
    dump_reader.run();
  join_none
  loop_rf_origin = longint'(combined_rises[segments[0].rise_index]) + 1 -
      longint'(segments[0].start_slot);
  loop_install_program("sw/loop/ml_loop.s");
  loop_write_settings(LOOP_RUN_SHORT);
  begin
    bit [31:0] words[16];
    loop_param_words(5.0, 1.1, 2.4, 0.02, 8.0, 0, 3, 3, 30.0, words);
    for (int k = 0; k < 16; k++)
      loop_data_write(LOOP_PARAM_BASE + 11'(16 * SYM_SET_LONG + k), words[k]);
  end
  firmware.write(REG_LOOP_CTRL, 32'(1) << LOOP_CTRL_RUN_BIT);

  // SYMBOL PATH
  sym_write(REG_SYM_POLY, 32'(SYM_G1) << POLY_G1_LSB | 32'(SYM_G2) << POLY_G2_LSB);
  sym_write(REG_SYM_SYNC, 32'(4) << SYNC_THRESHOLD_LSB | 32'(NH10[9:0]) << SYNC_SECONDARY_LSB);
  sym_write(REG_SYM_DETECT, 32'(POWER_DUMPS_RESET) << DETECT_POWER_DUMPS_LSB |
            32'(message_steps) << DETECT_MESSAGE_STEPS_LSB |
            32'(CODED_SHIFT_RESET) << DETECT_CODED_SHIFT_LSB |
            32'(message_level) << DETECT_MESSAGE_LEVEL_LSB);
  foreach (loop_tracks[i])
    sym_configure(loop_tracks[i].band, loop_tracks[i].channel, sym_tracks[i].mode,
                  sym_tracks[i].short_dumps, sym_tracks[i].shift);
  clear_irq(32'(3) << IRQ_SYMBOL_LSB);

  // CHANNELS
  firmware.read(REG_BLOCK, earliest);
  earliest += 48;
  foreach (loop_tracks[i]) begin
    ml_loop_start_t state;
    bit [31:0] mode;
    sym_choose_start(i, earliest);
    state = loop_start_state(loop_tracks[i], sym_tracks[i].start_block);
    loop_write_channel(loop_tracks[i], state.start_hz, state.carrier_rate);
    mode = 32'(loop_tracks[i].pilot ? LOOP_ROUTINE_PLL : LOOP_ROUTINE_COSTAS) |
        32'(sym_tracks[i].dump_ms == 20 ? SYM_SET_LONG : loop_tracks[i].pilot ? LOOP_SET_PLL :
            LOOP_SET_COSTAS) << 8 | LOOP_M_XCORR_CHECK | SYM_M_SOFT |
        (loop_tracks[i].kind == KIND_L5 ? SYM_M_DATA_Q : 32'h0);
    loop_data_write(11'(512 * loop_tracks[i].band + LOOP_CHANNEL_WORDS * loop_tracks[i].channel),
                    mode);
    $display("sym track: band %0d starts at block %0d in dump period %0d, wrong pair phase %0d",
             loop_tracks[i].band, sym_tracks[i].start_block, sym_tracks[i].first_unit,
             sym_tracks[i].wrong_pair);
  end
  loop_channels_started = 0;
  for (int index = 0; index < ML_BANDS; index++) begin
    automatic int i = index;
    fork
      sym_start_channel(i);
    join_none
  end
  wait (loop_channels_started == ML_BANDS);
  foreach (loop_tracks[i]) begin
    firmware.read(REG_BLOCK, now);
    check($signed(sym_tracks[i].start_block - now) > 0, $sformatf(
          "setup ended in block %0d, not before the start block %0d", now,
          sym_tracks[i].start_block));
  end
  $display("sym track: %0d ms of tracking", run_ms);

  // RUN, WITH L2 SWITCHED TO C/A IN THE SWITCH RUN AND ONE VALUE LOST IN THE LOST RUN
  if (run == SYM_RUN_LOST) begin
    run_for_ms(real'(lose_ms));
    sym_lose_value(lose_limit);
    run_ms -= lose_ms;
  end
  for (int step = 0; step < run_ms; step += 10) begin
    run_for_ms(step + 10 <= run_ms ? 10.0 : real'(run_ms - step));
    if (run == SYM_RUN_SWITCH && step < switch_ms && step + 10 >= switch_ms) begin
      sym_tracks[ML_BAND_L2].satellite.switch_at_next_ms(KIND_CA, loop_prn(ML_BAND_L2));
      sym_tracks[ML_BAND_L2].satellite.coded = 0;
      $display("sym track: L2 satellite switches to C/A after %0d ms", switch_ms);
    end
    firmware.read(REG_BLOCK, now);
    $display("sym track: block %0d", now);
  end

  // STOP AND DRAIN
  firmware.read(REG_BLOCK, now);
  last_block = longint'(now) - 2;
  firmware.wait_cycles(3 * ML_BLOCK_CYCLES);
  read_loop_counters(counters);
  read_irq(status);
  dump_reader.poll();
  dump_reader.running = 0;
  split_records(dump_reader.records, dumps, others);
  foreach (others[k])
    if (record_type(others[k]) == REC_LOOP_STATUS) loop_records.push_back(others[k]);
    else symbol_records.push_back(others[k]);

  // AGAINST THE MODEL
  sym_model_run(last_block);
  sym_report_truth();
  void'(compare_dumps(dumps, last_block));
  expect_no_loss();
  if (run == SYM_RUN_SWITCH || run == SYM_RUN_LOST) sym_check_loop_records(loop_records);
  else loop_check_records(loop_records, LOOP_RUN_SHORT);
  check_equal("LOOP_MAILBOX_DROPS", counters["drops"], 0);
  check_equal("LOOP_REFUSALS", counters["refusals"], 0);
  check_equal("LOOP_ABORTS", counters["aborts"], sym_aborts);
  if (run == SYM_RUN_LOST) begin
    bit [31:0] value;
    int lost = 0;
    firmware.read(REG_LOOP_ABORT_CHANNEL, value);
    check(sym_aborts > 0, "the model aborted no routine");
    check_equal("model routines left unaborted", sym_abort_pending.size(), 0);
    // Dumps of one block reach the loop in no specified band order.
    check(sym_aborted.exists(int'(value[6:5]) * 32 + int'(value[4:0])), $sformatf(
          "LOOP_ABORT_CHANNEL %02h names no channel that the model aborted", value));
    check_equal("soft values of the aborted routines", sym_abort_softs, 0);
    foreach (loop_tracks[i]) begin
      int who = 32 * loop_tracks[i].band + loop_tracks[i].channel;
      int missing = sym_missing.exists(who) ? sym_missing[who] : 0;
      $display("sym track: band %0d misses %0d epochs in its soft values", loop_tracks[i].band,
               missing);
      check(missing <= 1, $sformatf("band %0d misses %0d epochs", loop_tracks[i].band, missing));
      lost += missing;
    end
    check_equal("epochs missing from the soft values", lost, sym_aborts);
    check_equal("model SYM_ERASED", sym_model.counter[SYM_COUNT_ERASED], sym_aborts);
  end
  $display("sym track: %0d soft values in the model, %0d symbol records in the ring", sym_softs,
           symbol_records.size());
  check(sym_softs > 0, "the model passed no soft value");
  sym_check_records(symbol_records, run);
  sym_check_counters();
  foreach (loop_tracks[i]) begin
    bit [31:0] value;
    int mask, index = 32 * loop_tracks[i].band + loop_tracks[i].channel;
    int expected = sym_model.status_word(index, mask);
    sym_write(REG_SYM_SELECT, 32'(index));
    firmware.read(REG_SYM_STATUS, value);
    $display("sym track: band %0d SYM_STATUS %02h, model %02h", loop_tracks[i].band, value,
             expected);
    check_equal($sformatf("SYM_STATUS of band %0d", loop_tracks[i].band), value & 32'(mask),
                32'(expected & mask));
  end
  check_equal("IRQ_STATUS detection event", status[IRQ_SYMBOL_LSB+SYM_IRQ_DETECTION],
              sym_model.irq_count[SYM_IRQ_DETECTION] != 0);
  check_equal("IRQ_STATUS sync event", status[IRQ_SYMBOL_LSB+SYM_IRQ_SYNC],
              sym_model.irq_count[SYM_IRQ_SYNC] != 0);
  if (run == SYM_RUN_SWITCH) begin
    int mask;
    int who = 32 * loop_tracks[ML_BAND_L2].band + loop_tracks[ML_BAND_L2].channel;
    bit coded_before = 1'b0;
    foreach (loop_tracks[i])
      check_equal($sformatf("model message result of band %0d", loop_tracks[i].band),
                  (sym_model.status_word(32 * loop_tracks[i].band + loop_tracks[i].channel, mask) >>
                   STATUS_MESSAGE_LSB) & 3, i == ML_BAND_L1 ? SYM_MESSAGE_UNKNOWN :
                  SYM_MESSAGE_UNCODED);

    // CM windows, which must be coded before the signal goes
    if (sym_expected.exists(who))
      foreach (sym_expected[who][k])
        if (record_type(sym_expected[who][k]) == REC_DETECTION) begin
          bit [511:0] record = sym_expected[who][k];
          $display("sym track: CM window to epoch %0d: G %0d, A %0d, passed %0d, result %0d",
                   record[DETECTION_EPOCH_LSB+:16], record[DETECTION_FIRST_LSB+:32],
                   record[DETECTION_SECOND_LSB+:32], record[DETECTION_PASS_BIT],
                   record[DETECTION_RESULT_LSB+:DETECTION_RESULT_BITS]);
          coded_before |= record[DETECTION_RESULT_LSB+:DETECTION_RESULT_BITS] == SYM_MESSAGE_CODED;
        end
    check(coded_before, "the model's CM result was never coded");
  end
endtask

// C/A APPEARING ON L2
// One L2 channel tracks CM with Costas in the L2 detect profile and symbol-path mode 4, so
// the loop program passes the prompt powers of both arms. Once the ring holds the given
// number of L2 signal records, the satellite's L2 switches to C/A at its next millisecond.
// A record reaches the ring a few blocks after its dump, when the next dump has begun, so
// with one dump a window the first record after the request still covers CM. IRQ_STATUS
// is read and its detection bit cleared after every record, and the records and those
// reads are compared with the model.
task automatic sym_start_detect_channel(bit [31:0] start_block);
  ml_loop_track_t track = loop_tracks[0];
  ml_loop_start_t state = loop_start_state(track, start_block);
  bit [26:0] init_state[ML_LFSRS];
  bit [31:0] corr[4];
  satellite_init(KIND_DETECT, loop_prn(0), init_state);
  corr[0] = {corr_field(128, 0, 0), corr_field(0, 0, 0)};
  corr[1] = {corr_field(0, 0, 1), corr_field(-128, 0, 0)};
  corr[2] = {corr_field(0, 1, 0), corr_field(0, 0, 0)};
  corr[3] = {corr_field(512, 0, 0), corr_field(-128, 0, 0)};
  firmware.setup_channel(track.band, track.channel, cfg_lane(KIND_DETECT, 1, 5, 32, 1), corr,
                         init_state, state.carrier_rate, state.code_rate, state.carrier_phase,
                         state.code_fraction, track.count_origin, state.slew_chips,
                         16'(start_block));
endtask

// Detection records of a channel in the ring
function automatic int sym_ring_detections(int who);
  int count = 0;
  foreach (dump_reader.records[k])
    if (record_type(dump_reader.records[k]) == REC_DETECTION && sym_who(dump_reader.records[k]) == who)
      count++;
  return count;
endfunction

task automatic test_sym_detect(int seed);
  ml_random random = new(64'(seed) * 17 + 3);
  int power_dumps = 1;
  int before_switch = 2;  // L2 signal records in the ring when the switch is asked for
  int after_switch = 2;  // records awaited after that
  real wait_ms;  // for each record
  ml_loop_track_t track;
  ml_sym_track_t plan;
  ml_satellite satellite;
  ml_profile profile = new(KIND_L2C);
  int who, mask, expected_status;
  bit [31:0] now, earliest, status, value;
  bit [31:0] counters[string];
  bit [511:0] dumps[$], others[$], loop_records[$], symbol_records[$], expected[$];
  bit irq_read[$];  // detection bit of IRQ_STATUS after each record
  int irq_records[$];  // records in the ring when it was read
  longint unsigned last_block;
  void'($value$plusargs("power_dumps=%d", power_dumps));
  void'($value$plusargs("before_switch=%d", before_switch));
  void'($value$plusargs("after_switch=%d", after_switch));
  wait_ms = 3.0 + 1.5 * real'(power_dumps);

  rf = new(64'(seed) + 71);
  loop_tracks.delete();
  loop_samples.delete();
  loop_expected_records.delete();
  sym_tracks.delete();
  sym_expected.delete();
  sym_expected_irq.delete();
  sym_softs = 0;
  loop_iss_dispatches = 0;
  loop_iss_commands = 0;
  loop_iss_max_cycles = 0;
  sym_model = new();
  sym_soft_sum.delete();
  sym_soft_count.delete();
  sym_abort_limit = 0;
  sym_abort_pending.delete();
  sym_aborts = 0;
  sym_abort_softs = 0;
  sym_aborted.delete();
  sym_last_epoch.delete();
  sym_missing.delete();

  // The satellite sends L2C, and the channel runs the detect profile on its CM period.
  track = loop_plan(ML_BAND_L2, random, LOOP_RUN_SHORT);
  plan = sym_plan(ML_BAND_L2, SYM_RUN_FAST);
  plan.mode = SYM_MODE_DETECT;
  plan.decoded = 0;
  satellite = new(KIND_L2C, loop_prn(0), ML_BAND_L2, random.next());
  satellite.doppler = track.doppler;
  satellite.doppler_rate = track.doppler_rate;
  satellite.doppler_jerk = 0.0;
  satellite.carrier_cycles = track.carrier_cycles;
  satellite.amplitude = loop_amplitude(track, rf.noise_sigma[ML_BAND_L2]);
  satellite.navigation = 1;
  satellite.coded = 1;
  satellite.generator = '{SYM_G1, SYM_G2};
  satellite.chips_per_symbol = profile.ms_chips * 20;
  rf.add(ML_BAND_L2, satellite);
  plan.satellite = satellite;
  track.kind = KIND_DETECT;
  track.period_chips = 20.0 * real'(profile.ms_chips);
  loop_tracks.push_back(track);
  sym_tracks.push_back(plan);
  who = 32 * track.band + track.channel;
  $display("sym detect: band %0d channel %0d, %.1f Hz at %.2f Hz/s, POWER_DUMPS %0d", track.band,
           track.channel, track.doppler, track.doppler_rate, power_dumps);

  bring_up(seed);
  firmware.read(REG_FE_START, now);
  model_reset(combined_rises.size() - 1, now);
  sym_commit_profiles(1'b1);
  dump_reader = new(firmware, memory, ML_RING_DUMP);
  dump_reader.configure(32'h1000_0000, 1024, 512);
  fork
    dump_reader.run();
  join_none
  loop_rf_origin = longint'(combined_rises[segments[0].rise_index]) + 1 -
      longint'(segments[0].start_slot);
  loop_install_program("sw/loop/ml_loop.s");
  loop_write_settings(LOOP_RUN_SHORT);
  firmware.write(REG_LOOP_CTRL, 32'(1) << LOOP_CTRL_RUN_BIT);
  sym_write(REG_SYM_DETECT, 32'(power_dumps) << DETECT_POWER_DUMPS_LSB |
            32'(MESSAGE_STEPS_RESET) << DETECT_MESSAGE_STEPS_LSB |
            32'(CODED_SHIFT_RESET) << DETECT_CODED_SHIFT_LSB |
            32'(MESSAGE_LEVEL_RESET) << DETECT_MESSAGE_LEVEL_LSB);
  sym_configure(track.band, track.channel, SYM_MODE_DETECT, 1'b0, plan.shift);
  clear_irq(32'(3) << IRQ_SYMBOL_LSB);

  firmware.read(REG_BLOCK, earliest);
  earliest += 48;
  sym_choose_start(0, earliest);
  begin
    ml_loop_start_t state = loop_start_state(track, sym_tracks[0].start_block);
    loop_write_channel(track, state.start_hz, state.carrier_rate);
  end
  loop_data_write(11'(512 * track.band + LOOP_CHANNEL_WORDS * track.channel),
                  32'(SYM_ROUTINE_L2_DETECT) | 32'(LOOP_SET_COSTAS) << 8 | SYM_M_SOFT);
  sym_start_detect_channel(sym_tracks[0].start_block);
  firmware.read(REG_BLOCK, now);
  check($signed(sym_tracks[0].start_block - now) > 0, $sformatf(
        "setup ended in block %0d, not before the start block %0d", now, sym_tracks[0].start_block));
  $display("sym detect: starts at block %0d", sym_tracks[0].start_block);

  // RECORDS, INTERRUPT, AND THE SWITCH
  for (int n = 1; n <= before_switch + after_switch; n++) begin
    int seen = sym_ring_detections(who);
    int waited = 0;
    if (n == before_switch + 1) begin
      satellite.switch_at_next_ms(KIND_CA, loop_prn(0));
      firmware.read(REG_BLOCK, now);
      $display("sym detect: L2 switches to C/A at the next millisecond after block %0d", now);
    end
    while (seen < n && real'(waited) * 0.05 < wait_ms) begin
      run_for_ms(0.05);
      waited++;
      seen = sym_ring_detections(who);
    end
    check(seen >= n, $sformatf("%0d detection records after %.1f ms, waiting for %0d", seen,
                               wait_ms, n));
    read_irq(status);
    clear_irq(32'(1) << (IRQ_SYMBOL_LSB + SYM_IRQ_DETECTION));
    check_equal("detection records while IRQ_STATUS was read", sym_ring_detections(who), seen);
    firmware.read(REG_BLOCK, now);
    $display("sym detect: %0d records in block %0d, IRQ_STATUS detection bit %0d", seen, now,
             status[IRQ_SYMBOL_LSB+SYM_IRQ_DETECTION]);
    irq_read.push_back(status[IRQ_SYMBOL_LSB+SYM_IRQ_DETECTION]);
    irq_records.push_back(seen);
  end

  // STOP AND DRAIN
  // The model stops two blocks short of the design, so the last record's dump must lie
  // further back.
  run_for_ms(0.25);
  firmware.read(REG_BLOCK, now);
  last_block = longint'(now) - 2;
  firmware.wait_cycles(3 * ML_BLOCK_CYCLES);
  read_loop_counters(counters);
  dump_reader.poll();
  dump_reader.running = 0;
  split_records(dump_reader.records, dumps, others);
  foreach (others[k])
    if (record_type(others[k]) == REC_LOOP_STATUS) loop_records.push_back(others[k]);
    else symbol_records.push_back(others[k]);

  // AGAINST THE MODEL
  sym_model_run(last_block);
  void'(compare_dumps(dumps, last_block));
  expect_no_loss();
  sym_check_loop_records(loop_records);
  check_equal("LOOP_MAILBOX_DROPS", counters["drops"], 0);
  check_equal("LOOP_REFUSALS", counters["refusals"], 0);
  check_equal("LOOP_ABORTS", counters["aborts"], 0);
  $display("sym detect: %0d soft values in the model, %0d symbol records in the ring, longest routine %0d cycles in the model",
           sym_softs, symbol_records.size(), loop_iss_max_cycles);
  sym_check_records(symbol_records, SYM_RUN_FAST);
  sym_check_counters();
  check_equal("model SYM_IGNORED", sym_model.counter[SYM_COUNT_IGNORED], 0);
  sym_write(REG_SYM_SELECT, 32'(who));
  firmware.read(REG_SYM_STATUS, value);
  expected_status = sym_model.status_word(who, mask);
  $display("sym detect: SYM_STATUS %02h, model %02h", value, expected_status);
  check_equal("SYM_STATUS", value & 32'(mask), 32'(expected_status & mask));

  // Each read of IRQ_STATUS against the events of the records since the one before
  if (sym_expected.exists(who)) expected = sym_expected[who];
  check(expected.size() >= before_switch + after_switch, $sformatf(
        "the model made %0d detection records", expected.size()));
  foreach (expected[k])
    $display("sym detect: record %0d epoch %0d result %0d P_d %0d P_c %0d event %0d", k,
             expected[k][DETECTION_EPOCH_LSB+:16],
             expected[k][DETECTION_RESULT_LSB+:DETECTION_RESULT_BITS],
             expected[k][DETECTION_FIRST_LSB+:32], expected[k][DETECTION_SECOND_LSB+:32],
             sym_expected_irq[who][k]);
  foreach (irq_read[j]) begin
    bit event_expected = 1'b0;
    for (int k = (j == 0) ? 0 : irq_records[j-1]; k < irq_records[j] && k < expected.size(); k++)
      event_expected |= sym_expected_irq[who][k];
    check_equal($sformatf("IRQ_STATUS detection bit after record %0d", irq_records[j]),
                irq_read[j], event_expected);
  end

  // The model must tell the signal that was sent: L2C up to the switch and C/A after it.
  if (expected.size() >= before_switch + after_switch) begin
    check_equal("model result of the first record",
                expected[0][DETECTION_RESULT_LSB+:DETECTION_RESULT_BITS], SYM_L2_L2C);
    check_equal("model result of the last record before the switch",
                expected[before_switch-1][DETECTION_RESULT_LSB+:DETECTION_RESULT_BITS], SYM_L2_L2C);
    check_equal("model result of the last record",
                expected[before_switch+after_switch-1][DETECTION_RESULT_LSB+:DETECTION_RESULT_BITS],
                SYM_L2_CA);
  end
  begin
    bit event_after = 1'b0;
    for (int j = before_switch; j < irq_read.size(); j++) event_after |= irq_read[j];
    check(event_after, "IRQ_STATUS showed no detection event after the switch");
  end
endtask

task automatic run_sym_tests(string name, int seed, output bit found);
  found = 1'b1;
  case (name)
    "sym_fast": test_sym_track(seed, SYM_RUN_FAST);
    "sym_wrong_pair": test_sym_track(seed, SYM_RUN_WRONG_PAIR);
    "sym_switch": test_sym_track(seed, SYM_RUN_SWITCH);
    "sym_real": test_sym_track(seed, SYM_RUN_REAL);
    "sym_lost_value": test_sym_track(seed, SYM_RUN_LOST);
    "sym_detect": test_sym_detect(seed);
    default: found = 1'b0;
  endcase
endtask
