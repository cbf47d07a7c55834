// LOOP NCO UPDATES SERVED AFTER THEIR EFFECTIVE BLOCK
// The model replays every loop command before the pass over the block in which the
// scheduler took it, so a command taken after its effective block is promoted late.
localparam int LATE_MARGIN = 600;  // cycles kept clear of a pass start
localparam int LATE_STOP_BLOCKS = 36;
localparam bit [23:0] LATE_SLEW_CHIPS = 24'h7F_FFFF;

typedef struct {
  longint unsigned   edge_number;
  bit [CMD_BITS-1:0] word;
} ml_late_taken_t;

bit late_monitor_on;
ml_late_taken_t late_taken[ML_BANDS][$];
longint unsigned late_longest_wait[ML_BANDS];
longint unsigned late_slew_first, late_slew_last;  // edges of the SLEW result and its end
int unsigned late_slew_words;
longint unsigned late_slew_wait;

// Block boundaries in core edges, from one change of REG_BLOCK seen by polling
longint unsigned late_origin_edge;
longint unsigned late_origin_block;

// Pending loop commands of the model, in the order the program sent them
bit [CMD_BITS-1:0] late_model_cmds[ML_BANDS][$];
int unsigned late_replayed[ML_BANDS];
int unsigned late_ambiguous;
int unsigned late_after_effective;  // updates taken after the pass over their block

// MONITOR
task automatic late_monitor();
  longint unsigned waited[ML_BANDS] = '{default: 0};
  forever begin
    @(negedge clk_core);
    if (!late_monitor_on) continue;
    for (int band = 0; band < ML_BANDS; band++) begin
      bit in_slew = core_edges >= late_slew_first && core_edges <= late_slew_last;
      if (probe_loop_cmd_valid[band] && probe_loop_cmd_ready[band]) begin
        late_taken[band].push_back('{core_edges, probe_loop_cmd_data[CMD_BITS*band+:CMD_BITS]});
        if (in_slew && band == ML_BAND_L1) late_slew_words++;
      end
      if (probe_loop_cmd_valid[band] && !probe_loop_cmd_ready[band]) begin
        waited[band]++;
        if (waited[band] > late_longest_wait[band]) late_longest_wait[band] = waited[band];
        if (in_slew && band == ML_BAND_L1 && waited[band] > late_slew_wait)
          late_slew_wait = waited[band];
      end else waited[band] = 0;
    end
  end
endtask

task automatic late_block_change(output bit [31:0] block, output longint unsigned edge_number);
  bit [31:0] first;
  firmware.read(REG_BLOCK, first);
  do firmware.read(REG_BLOCK, block); while (block == first);
  edge_number = core_edges;
endtask

function automatic longint unsigned late_block_at(longint unsigned edge_number);
  return late_origin_block + (edge_number - late_origin_edge) / ML_BLOCK_CYCLES;
endfunction

function automatic longint unsigned late_phase_at(longint unsigned edge_number);
  return (edge_number - late_origin_edge) % ML_BLOCK_CYCLES;
endfunction

// SLEW written straight to the window, because loop commands of the band can change
// CMD_STATUS while the host waits for its own result
task automatic late_slew(int band, int channel, bit [23:0] chips);
  ml_command_log_t entry;
  bit [31:0] result;
  int unsigned polls = 0;
  firmware.read(REG_BLOCK, entry.block_before);
  firmware.channel_write(band, channel, CH_SLEW_OFFSET, 32'(chips));
  do begin
    firmware.read(REG_CMD_STATUS + 16'(4 * band), result);
    polls++;
  end while (!(result[CMDST_SOURCE_BIT] == 0 && result[CMDST_OP_LSB+:CMD_OP_BITS] == CMD_SLEW &&
               result[CMDST_CHANNEL_LSB+:ML_CHANNEL_BITS] == channel) && polls < 2000);
  late_slew_first = core_edges;
  firmware.read(REG_BLOCK, entry.block_after);
  check(polls < 2000, "no result of the host SLEW");
  check_equal("host SLEW status", result[CMDST_STATUS_LSB+:CMD_STATUS_BITS], CMD_OK);
  entry.band = band;
  entry.channel = channel;
  entry.opcode = CMD_SLEW;
  entry.lane = CH_SLEW_OFFSET / 4;
  entry.data = 32'(chips);
  entry.arguments = firmware.arguments;
  entry.result = result;
  entry.read_data = 0;
  firmware.command_log.push_back(entry);
endtask

// MODEL
function automatic void late_model_dispatch(bit [511:0] record);
  int band = int'(record[REC_BAND_LSB+:ML_BAND_BITS]);
  ml_loop_outputs outputs;
  if (record[REC_GENERATION_LSB+:ML_GENERATION_BITS] !=
      model_band[band].generation[int'(record[REC_CHANNEL_LSB+:ML_CHANNEL_BITS])]) begin
    fail({"model dump of an old generation: ", dump_name(record)});
    return;
  end
  outputs = loop_iss.run(record, loop_ready);
  loop_iss_dispatches++;
  check(!outputs.aborted && !outputs.halted, {"model routine aborted or halted: ",
                                              dump_name(record)});
  if (outputs.cycles > int'(loop_iss_max_cycles)) loop_iss_max_cycles = outputs.cycles;
  check_equal("model jobs", outputs.jobs.size(), 0);
  check_equal("model soft values", outputs.softs.size(), 0);
  check_equal("model refusals", outputs.refusals, 0);
  foreach (outputs.cmds[k]) late_model_cmds[band].push_back(outputs.cmds[k]);
  foreach (outputs.records[k])
    loop_expected_records[32*band+int'(record[REC_CHANNEL_LSB+:ML_CHANNEL_BITS])].push_back(
        outputs.records[k]);
endfunction

// Loop commands the scheduler took while block `block` was filled, which reach the
// context before the pass over it
function automatic void late_replay(longint unsigned block);
  for (int band = 0; band < ML_BANDS; band++)
    while (late_replayed[band] < late_taken[band].size() &&
           late_block_at(late_taken[band][late_replayed[band]].edge_number) <= block) begin
      ml_late_taken_t taken = late_taken[band][late_replayed[band]];
      ml_model_pkg::ml_command command = new();
      bit [RESULT_BITS-1:0] result;
      longint unsigned phase = late_phase_at(taken.edge_number);
      bit [15:0] effective = taken.word[CMD_DATA_LSB+:16];
      bit [15:0] distance = 16'(late_block_at(taken.edge_number)) - effective;
      late_replayed[band]++;
      if (!distance[15] && distance != 0) begin
        late_after_effective++;
        $display("loop late: band %0d update for block %0d taken in block %0d", band, effective,
                 late_block_at(taken.edge_number));
      end
      if (phase < LATE_MARGIN || phase > ML_BLOCK_CYCLES - LATE_MARGIN) late_ambiguous++;
      if (late_model_cmds[band].size() == 0) begin
        fail($sformatf("band %0d: loop command %029h taken before the model sent it", band,
                       taken.word));
        continue;
      end
      if (taken.word != late_model_cmds[band][0])
        fail($sformatf("band %0d: loop command %029h, model %029h", band, taken.word,
                       late_model_cmds[band][0]));
      command.from_word(late_model_cmds[band].pop_front());
      check_equal("loop command opcode", command.op, CMD_NCO);
      result = model_band[band].command(command);
      check_equal("model status of a loop NCO", result[RESULT_STATUS_LSB+:CMD_STATUS_BITS],
                  CMD_OK);
      loop_iss_commands++;
    end
endfunction

function automatic void late_model_run(longint unsigned last_block);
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
    late_replay(block);
    for (int band = 0; band < ML_BANDS; band++) begin
      ml_model_pkg::ml_dump dumps[$];
      model_band[band].pass(32'(block), model_fe.block_samples[band], dumps);
      foreach (dumps[k]) begin
        if (dumps[k].raw_log) expected_dumps[band][dumps[k].channel].push_back(dumps[k].record);
        pass_dumps.push_back(dumps[k].record);
      end
    end
    foreach (pass_dumps[k]) late_model_dispatch(pass_dumps[k]);
    if (block >= last_block) break;
  end
endfunction

// TEST
task automatic test_loop_late_nco(int seed);
  ml_random random = new(64'(seed) * 13 + 5);
  int hold_band = ML_BAND_L1;
  int stops = 3;
  int parked;
  bit [31:0] now, start, status, block;
  bit [31:0] counters[string];
  bit [511:0] dumps[$], loop_records[$];
  bit [511:0] expected[bit [63:0]];
  longint unsigned last_block, edge_number, phase;
  int unsigned late_dumps = 0, replaced_dumps = 0, late_model = 0, replaced_model = 0;
  int unsigned compared = 0;
  ml_loop_track_t track;

  void'($value$plusargs("stops=%d", stops));
  rf = new(64'(seed) + 53);
  loop_tracks.delete();
  loop_expected_records.delete();
  loop_iss_dispatches = 0;
  loop_iss_commands = 0;
  loop_iss_max_cycles = 0;
  for (int band = 0; band < ML_BANDS; band++) begin
    ml_satellite satellite;
    track = loop_plan(band, random, LOOP_RUN_SHORT);
    satellite = new(track.kind, loop_prn(band), band, random.next());
    satellite.doppler = track.doppler;
    satellite.doppler_rate = track.doppler_rate;
    satellite.doppler_jerk = 0.0;
    satellite.carrier_cycles = track.carrier_cycles;
    satellite.amplitude = loop_amplitude(track, rf.noise_sigma[band]);
    rf.add(band, satellite);
    loop_tracks.push_back(track);
  end
  parked = (loop_tracks[hold_band].channel + 1 + int'(random.range(0, ML_CHANNELS - 2))) %
      ML_CHANNELS;

  bring_up(seed);
  start_traffic(1024, 0);
  loop_rf_origin = longint'(combined_rises[segments[0].rise_index]) + 1 -
      longint'(segments[0].start_slot);
  loop_install_program("sw/loop/ml_loop.s");
  loop_write_settings(LOOP_RUN_SHORT);
  firmware.write(REG_LOOP_CTRL, 32'(1) << LOOP_CTRL_RUN_BIT);

  // CHANNELS
  // The SLEW channel is set up before any loop command can reach its band.
  firmware.enable(hold_band, parked);
  firmware.lane_write(hold_band, parked, 0, cfg_lane(KIND_CA, 1, 0, 32, 0));
  firmware.init(hold_band, parked, 0, 0, 0);
  firmware.wait_state(hold_band, parked, RUN_PARKED);
  firmware.read(REG_BLOCK, now);
  start = now + 48;
  loop_start = start;
  foreach (loop_tracks[i]) begin
    ml_loop_start_t state = loop_start_state(loop_tracks[i], start);
    loop_write_channel(loop_tracks[i], state.start_hz, state.carrier_rate);
  end
  loop_channels_started = 0;
  for (int index = 0; index < ML_BANDS; index++) begin
    automatic int i = index;
    fork
      loop_start_channel(i, start);
    join_none
  end
  wait (loop_channels_started == ML_BANDS);
  firmware.read(REG_BLOCK, now);
  check($signed(start - now) > 0, $sformatf(
        "setup ended in block %0d, not before the start block %0d", now, start));

  late_block_change(block, edge_number);
  late_origin_block = block;
  late_origin_edge = edge_number;
  foreach (late_taken[band]) late_taken[band].delete();
  late_longest_wait = '{default: 0};
  late_slew_first = '1;
  late_slew_last = '1;
  late_slew_words = 0;
  late_slew_wait = 0;
  late_monitor_on = 1'b1;
  fork
    late_monitor();
  join_none
  firmware.wait_block(start + 2);
  foreach (loop_tracks[i]) begin
    firmware.channel_status(loop_tracks[i].band, loop_tracks[i].channel, status);
    check_equal("channel state after the start block", status[CHST_STATE_LSB+:RUN_STATE_BITS],
                RUN_ACTIVE);
  end

  // LONG SLEW ON THE TRACKED BAND
  run_for_ms(0.5);
  late_slew(hold_band, parked, LATE_SLEW_CHIPS);
  firmware.wait_state(hold_band, parked, RUN_PARKED, 2 * ML_BLOCK_CYCLES * 100);
  late_slew_last = core_edges;
  $display("loop late: SLEW of %0d chips on band %0d channel %0d over %0d cycles", LATE_SLEW_CHIPS,
           hold_band, parked, late_slew_last - late_slew_first);

  // PROCESSOR STOPS
  // Each restart falls well inside a block, so that the commands it releases are taken
  // far from every pass start. The host update in the first stop is due far ahead, so the
  // loop's next update replaces it.
  for (int stop = 0; stop < stops; stop++) begin
    firmware.write(REG_LOOP_CTRL, 0);
    wait_loop_stopped();
    if (stop == 0) begin
      ml_loop_start_t state = loop_start_state(loop_tracks[ML_BAND_L2], start);
      firmware.read(REG_BLOCK, now);
      firmware.nco(ML_BAND_L2, loop_tracks[ML_BAND_L2].channel, state.carrier_rate,
                   state.code_rate, 16'(now + 4000));
    end
    firmware.wait_cycles(LATE_STOP_BLOCKS * ML_BLOCK_CYCLES - 2 * LATE_MARGIN);
    late_block_change(block, edge_number);
    phase = late_phase_at(edge_number + 100);
    check(phase <= 200 && late_block_at(edge_number + 100) == longint'(block), $sformatf(
          "REG_BLOCK turned %0d at %0d cycles from the calibrated start of block %0d", block,
          int'(phase) - 100, late_block_at(edge_number + 100)));
    firmware.wait_cycles(2 * LATE_MARGIN);
    firmware.write(REG_LOOP_CTRL, 32'(1) << LOOP_CTRL_RUN_BIT);
    firmware.wait_cycles(int'(real'(ML_BLOCK_CYCLES) * (7.0 + 3.0 * random.uniform())));
  end
  run_for_ms(0.3);

  // STOP AND DRAIN
  firmware.read(REG_BLOCK, now);
  last_block = longint'(now) - 2;
  firmware.wait_cycles(3 * ML_BLOCK_CYCLES);
  late_monitor_on = 1'b0;
  read_loop_counters(counters);
  dump_reader.poll();
  dump_reader.running = 0;
  split_records(dump_reader.records, dumps, loop_records);

  // DUMPS AND RECORDS AGAINST THE MODEL
  late_replayed = '{default: 0};
  late_ambiguous = 0;
  late_after_effective = 0;
  foreach (late_model_cmds[band]) late_model_cmds[band].delete();
  late_model_run(last_block);
  check_equal("loop commands taken near a pass start", late_ambiguous, 0);
  void'(compare_dumps(dumps, last_block));
  expect_no_loss();
  loop_check_records(loop_records, LOOP_RUN_SHORT);

  // LATE FLAGS
  for (int band = 0; band < ML_BANDS; band++)
    for (int channel = 0; channel < ML_CHANNELS; channel++)
      foreach (expected_dumps[band][channel][k]) begin
        bit [511:0] record = expected_dumps[band][channel][k];
        expected[dump_key(record)] = record;
        if (record[DUMP_LATE_BIT]) late_model++;
        if (record[DUMP_REPLACED_BIT]) replaced_model++;
      end
  foreach (dumps[k]) begin
    bit [63:0] key = dump_key(dumps[k]);
    if (dumps[k][DUMP_LATE_BIT]) late_dumps++;
    if (dumps[k][DUMP_REPLACED_BIT]) replaced_dumps++;
    if (!expected.exists(key)) continue;
    compared++;
    check_equal({"late flag of ", dump_name(dumps[k])}, dumps[k][DUMP_LATE_BIT],
                expected[key][DUMP_LATE_BIT]);
    check_equal({"replaced flag of ", dump_name(dumps[k])}, dumps[k][DUMP_REPLACED_BIT],
                expected[key][DUMP_REPLACED_BIT]);
    if (dumps[k][DUMP_LATE_BIT] || dumps[k][DUMP_REPLACED_BIT])
      $display("loop late: %s", dump_name(dumps[k]));
  end
  check(late_dumps > 0, "no loop update was promoted late");
  check(late_after_effective > 0, "no loop update was taken after its effective block");
  check_equal("late dumps against the model", late_dumps, late_model);
  check(replaced_dumps > 0, "no dump reports a replaced update");
  check_equal("replaced dumps against the model", replaced_dumps, replaced_model);

  // COMMAND PORT
  // A SLEW runs in the slew engine, so the loop's commands of its band go on meanwhile.
  check(late_slew_words > 0, "no loop command of the SLEW band was taken during the SLEW");
  check(late_slew_wait < 64, $sformatf(
        "loop command of the SLEW band waited %0d cycles during the SLEW", late_slew_wait));
  for (int band = 0; band < ML_BANDS; band++) begin
    check(late_taken[band].size() - late_replayed[band] <= 1, $sformatf(
          "band %0d: %0d loop commands taken after the last block", band,
          late_taken[band].size() - late_replayed[band]));
    check(late_model_cmds[band].size() <= 1, $sformatf(
          "band %0d: %0d model commands never taken", band, late_model_cmds[band].size()));
    $display("loop late: band %0d, %0d loop commands taken, longest wait %0d cycles", band,
             late_taken[band].size(), late_longest_wait[band]);
  end

  // COUNTERS
  check(
      counters["dispatches"] >= loop_iss_dispatches &&
        counters["dispatches"] <= loop_iss_dispatches + 3,
      $sformatf(
      "LOOP_DISPATCHES %0d, the model dispatched %0d up to block %0d",
      counters["dispatches"],
      loop_iss_dispatches,
      last_block
      ));
  check_equal("LOOP_MAILBOX_DROPS", counters["drops"], 0);
  check_equal("LOOP_STALE", counters["stale"], 0);
  check_equal("LOOP_REFUSALS", counters["refusals"], loop_iss.refusals);
  check_equal("LOOP_ABORTS", counters["aborts"], 0);
  check_equal("LOOP_RESULT_ERRORS", counters["result errors"], 0);
  status = counters["status"];
  check(!status[LOOP_STATUS_HALTED_BIT], "loop processor halted");
  for (int band = 0; band < ML_BANDS; band++)
    firmware.expect_read(REG_CMD_REJECTS + 16'(4 * band), 0, "CMD_REJECTS");
  firmware.read(REG_LOOP_MAX_CYCLES, status);
  check(status <= LOOP_LIMIT_RESET, $sformatf("LOOP_MAX_CYCLES %0d", status));
  $display(
      "loop late: %0d late and %0d replaced of %0d dumps checked, %0d of %0d rate updates taken after their block, %0d dispatches",
      late_dumps, replaced_dumps, compared, late_after_effective, loop_iss_commands,
      loop_iss_dispatches);
  $display("loop late: %0d processor stops", stops);
endtask

task automatic run_late_tests(string name, int seed, output bit found);
  found = 1'b1;
  case (name)
    "loop_late_nco": if (probes_present(name)) test_loop_late_nco(seed);
    default: found = 1'b0;
  endcase
endtask
