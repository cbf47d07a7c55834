// REFERENCE MODEL HARNESS
// The model is replayed after the run from the recorded RF samples, the command log and the
// commits, so its expected dumps never depend on design timing.
typedef struct {
  longint unsigned first_slot;  // first slot the segment covers
  longint unsigned start_slot;  // FE_START of the segment
  int unsigned     rise_index;  // combined reset rise that began it
} ml_segment_t;

typedef struct {
  longint unsigned boundary;
  int              band;
  bit              dc_enable;
  bit [3:0]        dc_shift;
  bit [7:0]        gain;
} ml_fe_commit_t;

typedef struct {
  longint unsigned boundary;
  bit [31:0]       registers[ML_PROFILES][PROF_USED_REGS];
} ml_profile_commit_t;

ml_model_pkg::ml_fe_model model_fe;
ml_model_pkg::ml_band_model model_band[ML_BANDS];
ml_segment_t segments[$];
int unsigned override_index[$];  // command log position of each context override
bit [31:0] override_lanes[$][CTX_LANES];
int override_band[$];
int override_channel[$];
ml_fe_commit_t fe_commits[$];
ml_profile_commit_t profile_commits[$];
bit [511:0] expected_dumps[ML_BANDS][ML_CHANNELS][$];
int unsigned model_command_index;
int unsigned model_rise_base;  // combined_rises index at the latest core reset

function automatic void model_reset(int unsigned rise_index, longint unsigned start_slot);
  model_fe = new();
  for (int band = 0; band < ML_BANDS; band++) begin
    model_band[band] = new(band);
    model_band[band].defer_slew = 1;
  end
  segments.delete();
  fe_commits.delete();
  profile_commits.delete();
  for (int band = 0; band < ML_BANDS; band++)
  for (int channel = 0; channel < ML_CHANNELS; channel++) expected_dumps[band][channel].delete();
  segments.push_back('{0, start_slot, rise_index});
  override_index.delete();
  override_lanes.delete();
  override_band.delete();
  override_channel.delete();
  loose_windows.delete();
  model_command_index = firmware.command_log.size();
endfunction

function automatic void model_input(longint unsigned slot, output bit gap, output bit [23:0] data);
  int index = 0;
  longint unsigned edge_number;
  foreach (segments[k]) if (segments[k].first_slot <= slot) index = k;
  gap  = 1;
  data = 0;
  if (slot < segments[index].start_slot) return;
  edge_number = combined_rises[segments[index].rise_index] + 2 +
      (slot - segments[index].start_slot);
  if (edge_number >= rf_history.size()) return;
  for (int band = 0; band < ML_BANDS; band++)
  data[8*band+:8] = {rf_history[edge_number][8*band+:4], rf_history[edge_number][8*band+4+:4]};
  gap = 0;
endfunction

function automatic void model_command(ml_command_log_t entry, bit check_read);
  ml_model_pkg::ml_command command = new();
  bit [RESULT_BITS-1:0] result;
  if (entry.opcode == SLEW_DONE_MARKER) begin
    model_band[entry.band].finish_slew();
    return;
  end
  command.op = entry.opcode;
  command.channel = entry.channel;
  command.lane = entry.lane;
  command.data = entry.data;
  command.arg[0] = entry.arguments[0];
  command.arg[1] = entry.arguments[1];
  command.arg[2] = entry.arguments[2];
  command.source = 0;
  command.generation = 0;
  result = model_band[entry.band].command(command);
  check_equal(
      $sformatf(
      "model status of opcode %0d, band %0d channel %0d", entry.opcode, entry.band, entry.channel),
      entry.result[CMDST_STATUS_LSB+:CMD_STATUS_BITS], result[RESULT_STATUS_LSB+:CMD_STATUS_BITS]);
  if (entry.opcode == CMD_READ && check_read)
    check_equal($sformatf("lane %0d of band %0d channel %0d", entry.lane, entry.band, entry.channel
                ), entry.read_data, result[RESULT_DATA_LSB+:32]);
endfunction

// Runs passes over blocks up to last_block; commands are placed by the block read after them
function automatic void model_run(longint unsigned last_block);
  bit gap;
  bit [23:0] data;
  bit [7:0] track[ML_BANDS];
  longint unsigned block;
  longint unsigned slot = model_fe.input_index;
  while (1) begin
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
      bit quiet;
      foreach (override_index[k])
      if (override_index[k] == model_command_index)
        for (int lane = ML_CTX_CONFIG_WORDS * ML_CTX_LANES; lane < CTX_LANES; lane++)
        model_band[override_band[k]].ctx[override_channel[k]].write_lane(lane,
                                                                         override_lanes[k][lane]);
      quiet = model_band[entry.band].state[entry.channel] != RUN_ACTIVE &&
          entry.block_before == entry.block_after;
      model_command(entry, quiet);
      model_command_index++;
    end
    for (int band = 0; band < ML_BANDS; band++) begin
      ml_model_pkg::ml_dump dumps[$];
      model_band[band].pass(32'(block), model_fe.block_samples[band], dumps);
      foreach (dumps[k])
      if (dumps[k].raw_log) expected_dumps[band][dumps[k].channel].push_back(dumps[k].record);
    end
    if (block >= last_block) break;
  end
endfunction

// Dumps are matched by band, channel, generation, block and position. A test lists the
// windows where a park or disable on an active channel makes the last dump uncertain.
typedef struct {
  int              band;
  int              channel;
  longint unsigned first_block;
  longint unsigned last_block;
} ml_loose_window_t;

ml_loose_window_t loose_windows[$];

function automatic bit [63:0] dump_key(bit [511:0] record);
  return {
    27'h0,
    record[REC_BAND_LSB+:ML_BAND_BITS],
    record[REC_CHANNEL_LSB+:ML_CHANNEL_BITS],
    record[REC_GENERATION_LSB+:ML_GENERATION_BITS],
    record[DUMP_BLOCK_LSB+:16],
    record[DUMP_SAMPLE_LSB+:ML_BLOCK_SAMPLE_BITS]
  };
endfunction

function automatic bit loose(bit [511:0] record);
  int band = int'(record[REC_BAND_LSB+:ML_BAND_BITS]);
  int channel = int'(record[REC_CHANNEL_LSB+:ML_CHANNEL_BITS]);
  longint unsigned block = record[DUMP_BLOCK_LSB+:16];
  foreach (loose_windows[k])
  if (loose_windows[k].band == band && loose_windows[k].channel == channel &&
        block >= loose_windows[k].first_block && block <= loose_windows[k].last_block)
    return 1;
  return 0;
endfunction

// Every dump the model made up to last_block must be in records, bit for bit, and every
// record labelled up to last_block must be one the model made.
function automatic int unsigned compare_dumps(bit [511:0] records[$], longint unsigned last_block);
  bit [511:0] actual[bit [63:0]];
  bit [511:0] expected[bit [63:0]];
  int unsigned compared = 0;
  int unsigned nonzero = 0;
  foreach (records[k]) begin
    bit [63:0] key = dump_key(records[k]);
    check_equal("record type", records[k][REC_TYPE_LSB+:REC_TYPE_BITS], REC_DUMP);
    check(!actual.exists(key), $sformatf("dump delivered twice: %s", dump_name(records[k])));
    actual[key] = records[k];
  end
  for (int band = 0; band < ML_BANDS; band++)
  for (int channel = 0; channel < ML_CHANNELS; channel++)
  foreach (expected_dumps[band][channel][k])
  expected[dump_key(expected_dumps[band][channel][k])] = expected_dumps[band][channel][k];

  foreach (expected[key]) if (expected[key][ML_RECORD_BITS-1:DUMP_CORR_LSB] != 0) nonzero++;
  check(expected.size() == 0 || nonzero * 2 > expected.size(), $sformatf(
        "only %0d of %0d expected dumps carry correlation", nonzero, expected.size()));

  foreach (expected[key]) begin
    if (!actual.exists(key)) begin
      if (!loose(expected[key])) fail({"dump missing: ", dump_name(expected[key])});
      continue;
    end
    compared++;
    if (actual[key] != expected[key]) begin
      fail({"dump differs: ", dump_name(expected[key])});
      $display("  expected %0128h", expected[key]);
      $display("  actual   %0128h", actual[key]);
    end
  end
  foreach (actual[key])
  if (!expected.exists(
          key
      ) && actual[key][DUMP_BLOCK_LSB+:16] <= 16'(last_block) && !loose(
          actual[key]
      ))
    fail({"dump not made by the model: ", dump_name(actual[key])});
  $display("model: %0d dumps compared bit for bit, %0d delivered, %0d expected", compared,
           records.size(), expected.size());
  check(compared != 0, "no dump was compared with the model");
  return compared;
endfunction

function automatic string dump_name(bit [511:0] record);
  return $sformatf(
      "band %0d channel %0d generation %0d block %0d position %0d epoch %0d flags %04b gaps %0d",
      record[REC_BAND_LSB+:ML_BAND_BITS],
      record[REC_CHANNEL_LSB+:ML_CHANNEL_BITS],
      record[REC_GENERATION_LSB+:ML_GENERATION_BITS],
      record[DUMP_BLOCK_LSB+:16],
      record[DUMP_SAMPLE_LSB+:ML_BLOCK_SAMPLE_BITS],
      record[DUMP_EPOCH_LSB+:16],
      record[DUMP_OVERRUN_BIT:DUMP_STARTED_BIT],
      record[DUMP_GAP_LSB+:ML_COUNT_SAT_BITS]
  );
endfunction
