// L1C ON THE L1 ENGINE
// Profiles 1 to 3 carry L1C. Profile 2 XORs both overlay LFSRs into the pilot, and profile 3
// gives the pilot a BOC(1,1) reference, so a TMBOC signal is tracked with its BOC(6,1)
// slots lost.
localparam int L1cBand = ML_BAND_L1;
localparam int L1cProfileCa = 0;
localparam int L1cProfileTmboc = 1;
localparam int L1cProfileTwoOverlays = 2;
localparam int L1cProfileBoc = 3;
localparam real L1cChipRate = 1.023e6;
localparam int L1cSlotOverheadLimit = 40;
localparam int L1cPassLimit = 13248;

function automatic ml_profile l1c_profile(int number);
  ml_profile profile = new(number == L1cProfileCa ? KIND_CA : KIND_L1C);
  if (number == L1cProfileCa) return profile;
  if (number == L1cProfileTwoOverlays) profile.overlay_select = 2'b11;
  if (number == L1cProfileBoc) profile.modulation[ML_ARM_PILOT] = MOD_BOC11;
  return profile;
endfunction

// Profile of a satellite code: two overlay LFSRs need profile 2
function automatic int l1c_profile_of(ml_l1c_code_t code, bit boc_reference);
  if (code.select == 2'b11) return L1cProfileTwoOverlays;
  return boc_reference ? L1cProfileBoc : L1cProfileTmboc;
endfunction

// TRAFFIC
task automatic l1c_commit_profiles();
  ml_profile_commit_t entry;
  bit [31:0] block;
  for (int number = 0; number < ML_PROFILES; number++) begin
    ml_profile profile = l1c_profile(number);
    firmware.program_profile(number, profile);
    for (int index = 0; index < PROF_USED_REGS; index++)
    entry.registers[number][index] = profile.register_value(index);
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

// The model takes the table as firmware stored it.
function automatic void l1c_model_table();
  bit [31:0] unused;
  check(model_band[L1cBand].table_access(1, TABLE_INDEX_OFFSET, 0, unused), "model refused TABLE_INDEX");
  foreach (firmware.table_words[k])
  check(model_band[L1cBand].table_access(1, TABLE_DATA_OFFSET, firmware.table_words[k], unused),
        $sformatf("model refused table word %0d", k));
endfunction

// Model, profiles, the table and the dump ring. The table is loaded while no channel is on
// a Weil profile, and TABLE_STATUS must then read idle.
task automatic l1c_start_traffic(int unsigned ring_size);
  bit [31:0] start, status;
  firmware.read(REG_FE_START, start);
  model_reset(combined_rises.size() - 1, start);
  l1c_commit_profiles();
  firmware.read(table_address(TABLE_STATUS_OFFSET), status);
  check_equal("TABLE_STATUS busy with no Weil channel", status[TABLE_BUSY_BIT], 0);
  firmware.load_table();
  l1c_model_table();
  loop_rf_origin = longint'(combined_rises[segments[0].rise_index]) + 1 -
      longint'(segments[0].start_slot);
  dump_reader = new(firmware, memory, ML_RING_DUMP);
  dump_reader.configure(32'h1000_0000, ring_size, ring_size / 2);
  fork
    dump_reader.run();
  join_none
endtask

// SLOT AND PASS MONITOR
// The band's scheduler checker already counts the overhead of each slot. We take its count
// at every slot start and pass release, and time each pass from its start to its release.
int unsigned l1c_worst_overhead;
int unsigned l1c_worst_pass;
int unsigned l1c_full_passes;
int unsigned l1c_slots_seen;
bit l1c_watching;

// Commands of a channel written into the context inside that channel's own slot
int l1c_own_channel = -1;
int unsigned l1c_own_writes;
int unsigned l1c_other_writes;

`ifndef ML_GATE_NETLIST
task automatic l1c_watch_slots();
  longint unsigned pass_begin = 0;
  bit in_pass = 0;
  int unsigned pass_slots = 0;
  bit own_slot = 0;
  while (l1c_watching) begin
    @(negedge clk_core);
    if (!rst_core_n) continue;
    if (dut.g_band[0].u_band.u_sched.u_ml_sched_checker.eng_slot_start === 1'b1) begin
      l1c_slots_seen++;
      pass_slots++;
      own_slot = int'(dut.g_band[0].u_band.u_sched.u_ml_sched_checker.eng_channel) ==
          l1c_own_channel;
      if (dut.g_band[0].u_band.u_sched.u_ml_sched_checker.counting &&
          !dut.g_band[0].u_band.u_sched.u_ml_sched_checker.held &&
          dut.g_band[0].u_band.u_sched.u_ml_sched_checker.overhead > int'(l1c_worst_overhead))
        l1c_worst_overhead = dut.g_band[0].u_band.u_sched.u_ml_sched_checker.overhead;
    end
    if (dut.g_band[0].u_band.u_sched.u_ml_sched_checker.eng_store_request === 1'b1 &&
        int'(dut.g_band[0].u_band.u_sched.u_ml_sched_checker.eng_store_index) == ML_CTX_WORDS - 1)
      own_slot = 0;
    if (dut.g_band[0].u_band.u_sched.u_ml_sched_checker.cmd_ctx_write === 1'b1 && l1c_own_channel >= 0)
    begin
      int channel = int'(dut.g_band[0].u_band.u_sched.u_ml_sched_checker.ctx_address) / ML_CTX_WORDS;
      if (channel == l1c_own_channel) begin
        if (own_slot) l1c_own_writes++;
        else l1c_other_writes++;
      end
    end
    if (dut.g_band[0].u_band.u_sched.u_ml_sched_checker.sched_pass_start === 1'b1) begin
      pass_begin = core_edges;
      in_pass = 1;
      pass_slots = 0;
    end
    if (dut.g_band[0].u_band.u_sched.u_ml_sched_checker.seq_pass_release === 1'b1 && in_pass) begin
      int unsigned cycles = int'(core_edges - pass_begin) + 1;
      if (dut.g_band[0].u_band.u_sched.u_ml_sched_checker.counting &&
          !dut.g_band[0].u_band.u_sched.u_ml_sched_checker.held &&
          dut.g_band[0].u_band.u_sched.u_ml_sched_checker.overhead + 1 > int'(l1c_worst_overhead))
        l1c_worst_overhead = dut.g_band[0].u_band.u_sched.u_ml_sched_checker.overhead + 1;
      if (pass_slots == ML_CHANNELS) begin
        l1c_full_passes++;
        if (cycles > l1c_worst_pass) l1c_worst_pass = cycles;
      end
      in_pass = 0;
    end
  end
endtask
`endif

task automatic l1c_start_watch();
  l1c_worst_overhead = 0;
  l1c_worst_pass = 0;
  l1c_full_passes = 0;
  l1c_slots_seen = 0;
  l1c_own_writes = 0;
  l1c_other_writes = 0;
  l1c_watching = 1;
`ifndef ML_GATE_NETLIST
  fork
    l1c_watch_slots();
  join_none
`endif
endtask

// CHANNELS
// Random correlators on a Weil profile. Gated kinds are refused on BOC arms, and the
// BOC(1,1)-only bit only exists on a TMBOC arm.
function automatic bit [31:0] l1c_random_corr(int profile, ml_random random);
  bit [15:0] fields[2];
  for (int half = 0; half < 2; half++) begin
    bit pilot = random.chance(60);
    int offset;
    case (random.range(0, 7))
      0: offset = -512;
      1: offset = 512;
      2: offset = 0;
      default: offset = int'(random.range(0, 1024)) - 512;
    endcase
    fields[half] = corr_field(offset, pilot, 0,
                              pilot && profile != L1cProfileBoc && random.chance(40));
  end
  return {fields[1], fields[0]};
endfunction

// A satellite of the sky and its channel, placed at random in the code
task automatic l1c_sky_channel(int channel, int prn, int dump_ms, ml_random random,
                               bit [15:0] start_block, output int profile);
  ml_satellite satellite;
  ml_l1c_code_t code = l1c_code(prn);
  real doppler = real'(random.range(0, 8000)) - 4000.0;
  bit [31:0] corr[4];
  profile = l1c_profile_of(code, random.chance(30));
  satellite = new(KIND_L1C, prn, L1cBand, random.next());
  satellite.doppler = doppler;
  satellite.doppler_rate = real'(random.range(0, 2000)) - 1000.0;
  satellite.amplitude = 0.5 + real'(random.range(0, 100)) / 100.0;
  satellite.carrier_cycles = random.uniform();
  satellite.delay_chips(random.range(0, 12000));
  rf.add(L1cBand, satellite);
  for (int k = 0; k < 4; k++) corr[k] = l1c_random_corr(profile, random);
  firmware.setup_l1c_channel(L1cBand, channel, cfg_lane(profile, dump_ms, random.range(0, 8),
                                                        random.range(0, 255), 1), corr, code,
                             carrier_rate_word(doppler), code_rate_word(KIND_L1C, L1cBand, doppler),
                             random.next(), random.next(), random.next(), random.range(0, 25000),
                             start_block);
endtask

// An L1C satellite whose code starts at chip 0 at RF sample 0, so loop_start_state places
// its channel on the signal.
function automatic ml_loop_track_t l1c_track(int channel, real doppler, ml_random random);
  ml_loop_track_t track;
  track.band = L1cBand;
  track.channel = channel;
  track.kind = KIND_L1C;
  track.pilot = 1;
  track.arm_cn0 = 50.0;
  track.doppler = doppler;
  track.doppler_rate = 0.0;
  track.carrier_cycles = random.uniform();
  track.chip_rate = L1cChipRate;
  track.carrier_hz = BAND_CARRIER[L1cBand];
  track.phase_offset = 0.0;
  track.period_chips = real'(L1C_CHIPS);
  track.frequency_error = 0.0;
  track.code_error = 0.0;
  track.phase_error = 0.0;
  track.count_origin = random.next();
  track.dll_bandwidth = 0.0;
  return track;
endfunction

// Amplitude for a C/N0 of the whole L1C signal
function automatic real l1c_amplitude(real cn0, real sigma);
  return $sqrt(2.0 * sigma * sigma * $pow(10.0, cn0 / 10.0) / SAMPLE_RATE);
endfunction

function automatic ml_satellite l1c_aligned_satellite(ml_loop_track_t track, int prn,
                                                      ml_l1c_code_t code, ml_random random);
  ml_satellite satellite = new(KIND_L1C, prn, L1cBand, random.next());
  satellite.navigation = 1;
  satellite.set_l1c_code(code);
  satellite.doppler = track.doppler;
  satellite.carrier_cycles = track.carrier_cycles;
  satellite.amplitude = l1c_amplitude(track.arm_cn0, rf.noise_sigma[L1cBand]);
  return satellite;
endfunction

task automatic l1c_start_aligned(ml_loop_track_t track, int profile, int dump_ms,
                                 bit [31:0] corr[4], ml_l1c_code_t code, bit [15:0] start_block);
  ml_loop_start_t state = loop_start_state(track, start_block);
  firmware.setup_l1c_channel(L1cBand, track.channel, cfg_lane(profile, dump_ms, 3, 32, 1), corr,
                             code, state.carrier_rate, state.code_rate, state.carrier_phase,
                             state.code_fraction, track.count_origin, state.slew_chips,
                             start_block);
endtask

// Code period of the RF signal that a dump's integration ends with, from the block and
// position of its epoch
function automatic longint l1c_dump_period(ml_loop_track_t track, bit [511:0] record,
                                           int dump_ms);
  longint unsigned epoch = longint'(record[DUMP_BLOCK_LSB+:16]) * ML_BLOCK_SAMPLES +
      longint'(record[DUMP_SAMPLE_LSB+:ML_BLOCK_SAMPLE_BITS]);
  real middle = loop_rf_sample(epoch) - 0.5 * real'(dump_ms) * 1.0e-3 * SAMPLE_RATE;
  return longint'($floor(loop_true_code(track, middle) / real'(L1C_CHIPS)));
endfunction

// Full block number of a 16-bit block field near a known block
function automatic longint unsigned l1c_near_block(bit [15:0] field, longint unsigned near);
  return near + longint'($signed(16'(field - 16'(near))));
endfunction

function automatic longint unsigned l1c_full_block(bit [511:0] record, longint unsigned near);
  return l1c_near_block(record[DUMP_BLOCK_LSB+:16], near);
endfunction

function automatic real l1c_corr(bit [511:0] record, int lane, bit quadrature);
  int base = DUMP_CORR_LSB + DUMP_CORR_STRIDE * lane + (quadrature ? ML_ACC_BITS : 0);
  return real'($signed(record[base+:ML_ACC_BITS]));
endfunction

function automatic real l1c_power(bit [511:0] record, int lane);
  real i = l1c_corr(record, lane, 0);
  real q = l1c_corr(record, lane, 1);
  return i * i + q * q;
endfunction

function automatic void l1c_channel_dumps(bit [511:0] records[$], int channel,
                                          output bit [511:0] dumps[$]);
  dumps.delete();
  foreach (records[k])
  if (record_type(records[k]) == REC_DUMP &&
        int'(records[k][REC_BAND_LSB+:ML_BAND_BITS]) == L1cBand &&
        int'(records[k][REC_CHANNEL_LSB+:ML_CHANNEL_BITS]) == channel)
    dumps.push_back(records[k]);
endfunction

// Epoch field of the last dump of a channel that the ring has delivered
task automatic l1c_last_epoch(int channel, output bit [15:0] epoch, output bit found);
  bit [511:0] dumps[$];
  dump_reader.poll();
  l1c_channel_dumps(dump_reader.records, channel, dumps);
  found = 0;
  epoch = 0;
  foreach (dumps[k])
  if (!dumps[k][DUMP_STARTED_BIT]) begin
    epoch = dumps[k][DUMP_EPOCH_LSB+:16];
    found = 1;
  end
endtask

// OVERLAY ENTRY
task automatic l1c_entry_state(int channel, output bit [2:0] state);
  bit [31:0] status;
  firmware.channel_status(L1cBand, channel, status);
  state = status[CL_STATUS_LSB+:CL_STATE_BITS];
endtask

// Waits until the entry leaves computing, then marks the slew engine idle for the model
task automatic l1c_entry_settled(int channel, output bit [2:0] state);
  int unsigned polls = 0;
  do begin
    firmware.wait_cycles(128);
    l1c_entry_state(channel, state);
    polls++;
  end while (state == CL_COMPUTING && polls < 400);
  check(state != CL_COMPUTING, $sformatf("overlay entry of channel %0d still computing", channel));
  firmware.log_marker(L1cBand, channel);
endtask

task automatic l1c_wait_entry(int channel, bit [2:0] wanted, int unsigned timeout_blocks);
  bit [2:0] state;
  bit [31:0] first, now;
  firmware.read(REG_BLOCK, first);
  forever begin
    l1c_entry_state(channel, state);
    if (state == wanted) break;
    firmware.read(REG_BLOCK, now);
    if (now - first > timeout_blocks) begin
      fail($sformatf("overlay entry of channel %0d in state %0d, expected %0d", channel, state,
                     wanted));
      break;
    end
    firmware.wait_cycles(512);
  end
endtask

// STOP
task automatic l1c_stop(output longint unsigned last_block);
  bit [31:0] block;
  firmware.read(REG_BLOCK, block);
  last_block = longint'(block) - 2;
  firmware.wait_cycles(3 * ML_BLOCK_CYCLES);
  dump_reader.poll();
  dump_reader.running = 0;
  l1c_watching = 0;
endtask

task automatic l1c_stop_and_compare(output longint unsigned last_block,
                                    output int unsigned compared);
  l1c_stop(last_block);
  model_run(last_block);
  compared = compare_dumps(dump_reader.records, last_block);
endtask

function automatic int unsigned l1c_count_weil_dumps(bit [511:0] records[$], bit weil[ML_CHANNELS]);
  int unsigned count = 0;
  foreach (records[k])
  if (int'(records[k][REC_BAND_LSB+:ML_BAND_BITS]) == L1cBand &&
        weil[records[k][REC_CHANNEL_LSB+:ML_CHANNEL_BITS]])
    count++;
  return count;
endfunction

task automatic l1c_report_slots(string test_name);
`ifndef ML_GATE_NETLIST
  check(l1c_full_passes > 0, "no pass of 24 channels seen on L1");
  check(l1c_worst_overhead <= L1cSlotOverheadLimit, $sformatf(
        "slot overhead of %0d cycles", l1c_worst_overhead));
  check(l1c_worst_pass <= L1cPassLimit, $sformatf("pass of %0d cycles", l1c_worst_pass));
  $display("%s: worst slot overhead %0d cycles against %0d, worst pass of 24 channels %0d cycles against %0d (%0d full passes, %0d slots)",
           test_name, l1c_worst_overhead, L1cSlotOverheadLimit, l1c_worst_pass, L1cPassLimit,
           l1c_full_passes, l1c_slots_seen);
`else
  $display("%s: gate build, slot and pass monitor left out", test_name);
`endif
endtask

// TEST 1: L1 FULL SKY, C/A AND L1C
// 24 channels, at least 12 of them on L1C satellites with their own codes and overlays,
// under host NCO updates with code moves and overlay requests.
task automatic test_l1c_sky(int seed);
  ml_random random = new(64'(seed));
  int run_ms = 3;
  int l1c_count;
  bit weil[ML_CHANNELS];
  int profiles[ML_CHANNELS];
  int dump_periods[ML_CHANNELS];
  bit short_found = 0;
  int profile_use[ML_PROFILES] = '{0, 0, 0, 0};
  int unsigned moves = 0, requests = 0, installs = 0, lates = 0, waiting = 0;
  int last_request = -1;
  bit [31:0] now, status;
  longint unsigned last_block;
  int unsigned compared, weil_dumps;
  bit [15:0] start_block;
  void'($value$plusargs("run_ms=%d", run_ms));
  rf = new(64'(seed) + 11);
  bring_up(seed);
  l1c_start_traffic(512);

  // CHANNELS
  l1c_count = int'(random.range(12, 18));
  foreach (weil[c]) weil[c] = 0;
  for (int placed = 0; placed < l1c_count;) begin
    int c = int'(random.range(0, ML_CHANNELS - 1));
    if (!weil[c]) begin
      weil[c] = 1;
      placed++;
    end
  end
  l1c_start_watch();
  firmware.read(REG_BLOCK, now);
  start_block = 16'(now + 3);
  for (int c = 0; c < ML_CHANNELS; c++) begin
    int dump_options[4] = '{1, 2, 5, 10};
    firmware.read(REG_BLOCK, now);
    if (weil[c]) begin
      // The first L1C channel dumps every millisecond, so overlay requests always find one.
      dump_periods[c] = dump_options[random.range(0, run_ms < 10 ? 1 : 3)];
      if (!short_found) dump_periods[c] = 1;
      short_found = 1;
      l1c_sky_channel(c, 40 + c, dump_periods[c], random, 16'(now + 3), profiles[c]);
    end else begin
      profiles[c] = L1cProfileCa;
      start_sky_channel(L1cBand, c, KIND_CA, c + 1, int'(random.range(1, run_ms < 10 ? 2 : 10)),
                        random, 16'(now + 3));
    end
    profile_use[profiles[c]]++;
  end
  firmware.read(REG_BLOCK, now);
  $display("l1c sky: %0d L1C and %0d C/A channels started by block %0d, profiles in use %0d %0d %0d %0d",
           l1c_count, ML_CHANNELS - l1c_count, now, profile_use[0], profile_use[1], profile_use[2],
           profile_use[3]);
  for (int c = 0; c < ML_CHANNELS; c++) firmware.wait_state(L1cBand, c, RUN_ACTIVE);

  // A TABLE WRITE IS REFUSED WHILE WEIL CHANNELS RUN
  firmware.table_write_refused(9'(random.range(0, 321)), random.next());

  // NCO UPDATES WITH MOVES, OVERLAY REQUESTS
  for (int step = 0; step < run_ms; step++) begin
    for (int k = 0; k < 6; k++) begin
      int c = int'(random.range(0, ML_CHANNELS - 1));
      real doppler = real'(random.range(0, 8000)) - 4000.0;
      bit [1:0] move = MOVE_NONE;
      if (weil[c]) begin
        case (random.range(0, 3))
          0: move = MOVE_AHEAD;
          1: move = MOVE_BACK;
          default: move = MOVE_NONE;
        endcase
        if (move != MOVE_NONE) moves++;
      end
      firmware.read(REG_BLOCK, now);
      firmware.nco_move(L1cBand, c, carrier_rate_word(doppler), code_rate_word(
                        weil[c] ? KIND_L1C : KIND_CA, L1cBand, doppler), 16'(now + random.range(1, 4)
                        ), move);
    end
    if (step % 2 == 0) begin
      int c;
      bit [15:0] epoch;
      bit found;
      bit [2:0] state;
      // One entry a band, so the last request must be installed or late first
      if (last_request >= 0) begin
        int unsigned polls = 0;
        do begin
          l1c_entry_state(last_request, state);
          if (state == CL_WAITING) firmware.wait_cycles(2000);
          polls++;
        end while (state == CL_WAITING && polls < 4000);
        check(state != CL_WAITING, "overlay entry still waiting after 15 ms");
      end
      do c = int'(random.range(0, ML_CHANNELS - 1)); while (!weil[c] || dump_periods[c] > 2);
      last_request = c;
      l1c_last_epoch(c, epoch, found);
      firmware.overlay_request(L1cBand, c, random.range(0, L1C_OVERLAY_LENGTH - 1),
                               found ? epoch + 16'(random.range(1, 3)) : 16'(start_block));
      requests++;
      l1c_entry_settled(c, state);
    end
    run_for_ms(1.0);
  end
  foreach (weil[c])
  if (weil[c]) begin
    bit [2:0] state;
    l1c_entry_state(c, state);
    if (state == CL_INSTALLED) installs++;
    if (state == CL_LATE) lates++;
    if (state == CL_WAITING) waiting++;
  end

  l1c_stop_and_compare(last_block, compared);
  expect_no_loss();
  firmware.expect_read(REG_CMD_REJECTS + 16'(4 * L1cBand), 0, "CMD_REJECTS");
  weil_dumps = l1c_count_weil_dumps(dump_reader.records, weil);
  check(weil_dumps > 0, "no dump of an L1C channel");
  $display("l1c sky: %0d ms, %0d dumps bit exact against the model, %0d of them from %0d L1C channels, no overrun",
           run_ms, compared, weil_dumps, l1c_count);
  $display("l1c sky: %0d NCO updates with a code move, %0d overlay requests (last entry %0d installed, %0d late, %0d waiting)",
           moves, requests, installs, lates, waiting);
  l1c_report_slots("l1c sky");
endtask

// TEST 2: TMBOC AGAINST A BOC(1,1)-ONLY PILOT REFERENCE
// One channel holds the pilot prompt with both references and the data prompt. A second
// channel on the same satellite uses profile 3, whose pilot reference is BOC(1,1) for every
// chip. A correlator two chips late measures the noise floor.
localparam real L1cTmbocTheory = (29.0 / 33.0) * (29.0 / 33.0);

task automatic test_l1c_tmboc(int seed);
  ml_random random = new(64'(seed));
  ml_loop_track_t tracks[2];
  ml_l1c_code_t code = l1c_code(61);
  bit [31:0] corr[4];
  bit [31:0] now;
  bit [15:0] start_block;
  bit [511:0] dumps[$];
  longint unsigned last_block;
  int unsigned compared, used = 0;
  real tmboc = 0.0, boc = 0.0, data = 0.0, floor_power = 0.0, profile_boc = 0.0;
  real ratio, profile_ratio;
  int run_ms = 12;
  void'($value$plusargs("run_ms=%d", run_ms));
  code.select = 2'b01;
  rf = new(64'(seed) + 19);
  tracks[0] = l1c_track(4, real'(random.range(0, 6000)) - 3000.0, random);
  tracks[1] = tracks[0];
  tracks[1].channel = 9;
  tracks[1].count_origin = random.next();
  rf.add(L1cBand, l1c_aligned_satellite(tracks[0], 61, code, random));
  bring_up(seed);
  l1c_start_traffic(256);
  firmware.read(REG_BLOCK, now);
  start_block = 16'(now + 12);
  corr[0] = {corr_field(0, 1, 0, 1), corr_field(0, 1, 0, 0)};
  corr[1] = {corr_field(512, 1, 0, 0), corr_field(0, 0, 0, 0)};
  corr[2] = {corr_field(-64, 1, 0, 0), corr_field(64, 1, 0, 0)};
  corr[3] = {corr_field(-128, 0, 0, 0), corr_field(128, 0, 0, 0)};
  l1c_start_aligned(tracks[0], L1cProfileTmboc, 1, corr, code, start_block);
  corr[0] = {corr_field(512, 1, 0, 0), corr_field(0, 1, 0, 0)};
  l1c_start_aligned(tracks[1], L1cProfileBoc, 1, corr, code, start_block);
  firmware.wait_block(32'(start_block) + 2);
  firmware.wait_state(L1cBand, tracks[0].channel, RUN_ACTIVE);
  run_for_ms(real'(run_ms));
  l1c_stop_and_compare(last_block, compared);
  expect_no_loss();

  // POWERS OVER EVERY DUMP AFTER THE STARTED ONE
  l1c_channel_dumps(dump_reader.records, tracks[0].channel, dumps);
  foreach (dumps[k]) begin
    if (dumps[k][DUMP_STARTED_BIT] || l1c_full_block(dumps[k], last_block) > last_block) continue;
    tmboc += l1c_power(dumps[k], 0);
    boc += l1c_power(dumps[k], 1);
    data += l1c_power(dumps[k], 2);
    floor_power += l1c_power(dumps[k], 3);
    used++;
  end
  l1c_channel_dumps(dump_reader.records, tracks[1].channel, dumps);
  foreach (dumps[k]) begin
    if (dumps[k][DUMP_STARTED_BIT] || l1c_full_block(dumps[k], last_block) > last_block) continue;
    profile_boc += l1c_power(dumps[k], 0);
  end
  check(used >= 5, $sformatf("only %0d dumps for the power ratio", used));
  if (used == 0) return;
  ratio = (boc - floor_power) / (tmboc - floor_power);
  profile_ratio = (profile_boc - floor_power) / (tmboc - floor_power);
  $display("l1c tmboc: %0d dumps of 1 ms at 50 dB-Hz, %0d bit exact against the model", used,
           compared);
  $display("l1c tmboc: pilot prompt power with the BOC(1,1)-only reference over TMBOC %.3f (profile reference %.3f), theory %.3f for the BOC(6,1) share of 4/33",
           ratio, profile_ratio, L1cTmbocTheory);
  $display("l1c tmboc: data over pilot prompt power %.3f, noise floor %.4f of the pilot", (data -
           floor_power) / (tmboc - floor_power), floor_power / tmboc);
  // The BOC(6,1) replica must add power: a ratio at or above 1 means the slots lost it.
  check(ratio > 0.70 && ratio < 0.90, $sformatf(
        "BOC(1,1)-only over TMBOC %.3f, outside 0.70 to 0.90 around the theory %.3f", ratio,
        L1cTmbocTheory));
  check(profile_ratio > 0.70 && profile_ratio < 0.90, $sformatf(
        "profile BOC(1,1) pilot over TMBOC %.3f, outside 0.70 to 0.90", profile_ratio));
endtask

// TEST 3: CORNER CASES
// Channels 0 to 2 put a primary epoch from one sample before to one after the last sample
// of a block, with the pad at both code ends. Channel 3 has both pads across a 1 ms dump
// boundary. Channel 4 is slewed across the code end twice. Channel 5 sits on its signal and
// takes an overlay request on time, channel 6 one that is late, and channel 7 takes rate
// updates and correlator writes inside its own slot.
localparam int L1cCornerChannels = 8;
localparam int L1cSlewChannel = 4;
localparam int L1cOnTimeChannel = 5;
localparam int L1cLateChannel = 6;
localparam int L1cOwnChannel = 7;
localparam int L1cOwnWrites = 10;
localparam int L1cPeriodsAfterInstall = 2;  // +periods_after=N for longer runs

task automatic l1c_timed_channel(int channel, int prn, ml_l1c_code_t code, longint epoch_sample,
                                 real doppler, ml_random random, bit [15:0] start_block);
  ml_satellite satellite;
  ml_timed_channel_t timed;
  bit [31:0] corr[4];
  bit [63:0] before_epoch, whole;
  timed.band = L1cBand;
  timed.channel = channel;
  timed.kind = KIND_L1C;
  timed.epoch_sample = epoch_sample;
  timed.code_rate = code_rate_word(KIND_L1C, L1cBand, doppler);
  timed.start_block = start_block;
  before_epoch = (64'(timed.code_rate) * 64'(2 * epoch_sample - 1)) >> 1;
  whole = (before_epoch + 64'hFFFF_FFFF) >> 32;
  timed.code_fraction = 32'((whole << 32) - before_epoch);
  timed.slew_chips = int'(L1C_CHIPS) - 2 - int'(whole);
  timed.chip_count = random.next();
  check(timed.slew_chips >= 0, $sformatf("epoch sample %0d is out of reach", epoch_sample));
  satellite = new(KIND_L1C, prn, L1cBand, random.next());
  satellite.set_l1c_code(code);
  satellite.doppler = doppler;
  satellite.amplitude = 0.8 + real'(random.range(0, 60)) / 100.0;
  satellite.carrier_cycles = random.uniform();
  satellite.delay_chips(random.range(0, 3000));
  rf.add(L1cBand, satellite);
  for (int k = 0; k < 4; k++) corr[k] = l1c_random_corr(l1c_profile_of(code, 0), random);
  firmware.setup_l1c_channel(L1cBand, channel, cfg_lane(l1c_profile_of(code, 0), 10, 0,
                                                        random.range(1, 255), 1), corr, code,
                             carrier_rate_word(doppler), timed.code_rate, random.next(),
                             timed.code_fraction, timed.chip_count, 32'(timed.slew_chips),
                             start_block);
  timed_channels.push_back(timed);
endtask

// Word 5 of a parked channel in Weil mode against the chip rule: after T0 at entry 0 and a
// SLEW of N chips, T is T0 + N, the slot follows T, and the overlay is clocked once for
// every chip 0 among the chips T0 + 5 to T0 + N + 4 that the generator makes.
typedef struct {
  int unsigned index;
  int unsigned slot;
  int unsigned count;
  bit [10:0]   state[2];
  bit [31:0]   chips;
} ml_l1c_code_state_t;

task automatic l1c_read_code_state(int channel, output ml_l1c_code_state_t state);
  bit [31:0] lanes[4];
  bit [127:0] word;
  for (int k = 0; k < 4; k++) firmware.lane_read(L1cBand, channel, 4 * CTX_W_CODE + k, lanes[k]);
  word = {lanes[3], lanes[2], lanes[1], lanes[0]};
  state.index = int'(word[CTX_WEIL_INDEX_LSB+:WEIL_LENGTH_BITS]);
  state.slot = int'(word[CTX_WEIL_SLOT_LSB+:TMBOC_SLOT_BITS]);
  state.count = int'(word[CTX_OVERLAY_COUNT_LSB+:OVERLAY_COUNT_BITS]);
  state.state[0] = word[CTX_OVERLAY0_LSB+:OVERLAY_BITS];
  state.state[1] = word[CTX_OVERLAY1_LSB+:OVERLAY_BITS];
  firmware.lane_read(L1cBand, channel, 4 * CTX_W_PHASE + 3, state.chips);
endtask

task automatic l1c_check_slew(string what, ml_l1c_code_t code, ml_l1c_code_state_t old_state,
                              int unsigned chips, ml_l1c_code_state_t new_state);
  int unsigned clocks = (old_state.index + 4 + chips) / L1C_CHIPS - (old_state.index + 4) / L1C_CHIPS;
  int unsigned count = (old_state.count + clocks) % L1C_OVERLAY_LENGTH;
  bit [10:0] state[2] = code.start;
  repeat (count) for (int j = 0; j < 2; j++) state[j] = overlay_step(state[j], code.taps[j]);
  check_equal({what, ": code index of entry 0"}, new_state.index, (old_state.index + chips) % L1C_CHIPS);
  check_equal({what, ": TMBOC slot of entry 0"}, new_state.slot, (old_state.index + chips) % TMBOC_SLOTS);
  check_equal({what, ": overlay count"}, new_state.count, count);
  check_equal({what, ": overlay LFSR 0"}, new_state.state[0], state[0]);
  check_equal({what, ": overlay LFSR 1"}, new_state.state[1], state[1]);
  check_equal({what, ": integrated chip count"}, new_state.chips, old_state.chips + chips);
  $display("l1c corners: %s, %0d chips from index %0d to %0d, %0d overlay clocks", what, chips,
           old_state.index, new_state.index, clocks);
endtask

`ifndef ML_GATE_NETLIST
task automatic l1c_wait_own_slot(int channel);
  do @(negedge clk_core);
  while (!(dut.g_band[0].u_band.u_sched.u_ml_sched_checker.eng_slot_start === 1'b1 &&
           int'(dut.g_band[0].u_band.u_sched.u_ml_sched_checker.eng_channel) == channel));
endtask
`else
task automatic l1c_wait_own_slot(int channel);
  firmware.wait_cycles(1);
endtask
`endif

// Pilot prompt signs of the on-time channel against the overlay bits sent and the bits its
// own generator makes. Before the install the two sequences differ, after it they must
// agree, and the data prompt must carry the symbol sent in every code period.
task automatic l1c_check_overlay_signs(ml_loop_track_t track, ml_l1c_code_t code,
                                       longint origin_period, bit [15:0] install_epoch,
                                       longint install_period, ml_satellite satellite,
                                       longint unsigned last_block, int periods_after);
  bit [511:0] dumps[$];
  int reference_sign = 0;
  int unsigned count_before = 0, count_after = 0, flips_before = 0, data_checked = 0;
  l1c_channel_dumps(dump_reader.records, track.channel, dumps);
  foreach (dumps[k]) begin
    longint period;
    bit received, sent, installed;
    int sign, expected;
    real pilot, data;
    if (dumps[k][DUMP_STARTED_BIT] || l1c_full_block(dumps[k], last_block) > last_block) continue;
    period = l1c_dump_period(track, dumps[k], 1);
    installed = $signed(16'(dumps[k][DUMP_EPOCH_LSB+:16] - install_epoch)) > 0;
    sent = l1c_overlay_bit(code, code.overlay_bit + int'(period));
    received = installed ? l1c_overlay_bit(code, code.overlay_bit + int'(install_period) +
                                           int'(period - install_period)) :
        l1c_overlay_bit(code, int'(period - origin_period));
    pilot = l1c_corr(dumps[k], 0, 0);
    data = l1c_corr(dumps[k], 1, 0);
    sign = pilot < 0.0 ? -1 : 1;
    expected = received ^ sent ? -1 : 1;
    if (reference_sign == 0) reference_sign = sign * expected;
    check_equal($sformatf("pilot prompt sign of epoch %0d (period %0d, overlay sent %0d, made %0d)",
                          dumps[k][DUMP_EPOCH_LSB+:16], period, sent, received), sign,
                reference_sign * expected);
    if (installed) count_after++;
    else begin
      count_before++;
      if (received != sent) flips_before++;
    end
    if (installed && period >= 0 && period < satellite.symbols.size()) begin
      int symbol_sign = satellite.symbols[period] ? -1 : 1;
      check_equal($sformatf("data prompt sign of epoch %0d against the symbol of period %0d",
                            dumps[k][DUMP_EPOCH_LSB+:16], period), (data < 0.0 ? -1 : 1) * sign,
                  symbol_sign);
      data_checked++;
    end
  end
  check(count_after >= 10 * periods_after, $sformatf("only %0d dumps after the overlay install",
                                                      count_after));
  $display("l1c corners: on-time overlay, %0d dumps before the install (%0d with the wrong overlay bit), %0d after it with the pilot sign constant, %0d data symbols as sent",
           count_before, flips_before, count_after, data_checked);
endtask

task automatic test_l1c_corners(int seed);
  ml_random random = new(64'(seed));
  ml_l1c_code_t codes[L1cCornerChannels];
  ml_loop_track_t track;
  ml_loop_start_t start_state;
  ml_satellite on_time;
  ml_l1c_code_state_t old_state, new_state;
  bit [31:0] corr[4];
  bit [31:0] now, status;
  bit [15:0] start_block, epoch, install_epoch;
  bit [2:0] state;
  bit found;
  longint unsigned last_block;
  longint origin_period, install_period, ms_index;
  int unsigned compared, positions[int];
  int unsigned slews[2];
  int own_profile;
  int code_lanes[4] = '{CTX_LANE_INIT0, CTX_LANE_INIT1, CTX_LANE_INIT2, CTX_LANE_WEIL};
  int periods_after = L1cPeriodsAfterInstall;
  bit [511:0] dumps[$];
  void'($value$plusargs("periods_after=%d", periods_after));
  if (!probes_present("l1c_corners")) return;
  for (int c = 0; c < L1cCornerChannels; c++) codes[c] = l1c_code(80 + c);
  codes[0].insert = '{1, L1C_WEIL_LENGTH};
  codes[1].insert = '{L1C_WEIL_LENGTH, 1};
  codes[3].insert = '{7157, 3067};  // pads around chips 7,161 and 3,069, both dump boundaries
  codes[L1cOnTimeChannel].select = 2'b11;
  rf = new(64'(seed) + 23);
  track = l1c_track(L1cOnTimeChannel, real'(random.range(0, 6000)) - 3000.0, random);
  on_time = l1c_aligned_satellite(track, 80 + L1cOnTimeChannel, codes[L1cOnTimeChannel], random);
  rf.add(L1cBand, on_time);
  bring_up(seed);
  l1c_start_traffic(512);
  firmware.write(REG_IRQ_ENABLE, 0);
  clear_irq(32'(1) << IRQ_ENTRY_LATE_BIT);
  l1c_start_watch();
  timed_channels.delete();

  // EPOCHS AROUND THE LAST SAMPLE, PADS AT THE CODE ENDS AND ACROSS DUMP BOUNDARIES
  firmware.read(REG_BLOCK, now);
  start_block = 16'(now + 24);
  for (int c = 0; c < 3; c++)
    l1c_timed_channel(c, 80 + c, codes[c], longint'(LastSampleBlocks * ML_BLOCK_SAMPLES - 2 + c),
                      real'(random.range(0, 6000)) - 3000.0, random, start_block);
  begin
    ml_satellite satellite = new(KIND_L1C, 83, L1cBand, random.next());
    satellite.set_l1c_code(codes[3]);
    satellite.doppler = 700.0;
    satellite.amplitude = 1.2;
    rf.add(L1cBand, satellite);
    for (int k = 0; k < 4; k++) corr[k] = {corr_field(-512 + 256 * k, 1, 0, k[0]), corr_field(512 - 256 * k, 0, 0, 0)};
    firmware.setup_l1c_channel(L1cBand, 3, cfg_lane(l1c_profile_of(codes[3], 0), 1, 5, 9, 1), corr,
                               codes[3], carrier_rate_word(700.0), code_rate_word(KIND_L1C, L1cBand,
                               700.0), random.next(), random.next(), random.next(), 3000, 16'(now + 24));
  end

  // SLEW ACROSS THE CODE END
  slews[0] = L1C_CHIPS - 5 + random.range(0, 8);
  slews[1] = L1C_CHIPS + random.range(0, 40);
  for (int k = 0; k < 4; k++) corr[k] = l1c_random_corr(l1c_profile_of(codes[L1cSlewChannel], 0), random);
  firmware.lane_write(L1cBand, L1cSlewChannel, CTX_LANE_CFG, cfg_lane(l1c_profile_of(codes[L1cSlewChannel], 0), 2, 2, 9, 1));
  firmware.enable(L1cBand, L1cSlewChannel);
  foreach (code_lanes[k])
    firmware.lane_write(L1cBand, L1cSlewChannel, code_lanes[k], l1c_lane(codes[L1cSlewChannel],
                                                                          code_lanes[k]));
  for (int k = 0; k < 4; k++) firmware.lane_write(L1cBand, L1cSlewChannel, 4 + k, corr[k]);
  firmware.nco(L1cBand, L1cSlewChannel, carrier_rate_word(-1200.0), code_rate_word(KIND_L1C, L1cBand, -1200.0), 0);
  firmware.init(L1cBand, L1cSlewChannel, random.next(), random.next(), random.next());
  firmware.wait_state(L1cBand, L1cSlewChannel, RUN_PARKED);
  l1c_read_code_state(L1cSlewChannel, old_state);
  check_equal("code index after INIT", old_state.index, 0);
  check_equal("overlay count after INIT", old_state.count, 0);
  check_equal("overlay LFSR 0 after INIT", old_state.state[0], codes[L1cSlewChannel].start[0]);
  firmware.slew(L1cBand, L1cSlewChannel, slews[0]);
  firmware.wait_state(L1cBand, L1cSlewChannel, RUN_PARKED);
  l1c_read_code_state(L1cSlewChannel, new_state);
  l1c_check_slew("SLEW after INIT", codes[L1cSlewChannel], old_state, slews[0], new_state);
  firmware.read(REG_BLOCK, now);
  firmware.start(L1cBand, L1cSlewChannel, 16'(now + 4));

  // ON-TIME, LATE AND OWN-SLOT CHANNELS
  for (int k = 0; k < 4; k++) corr[k] = 0;
  corr[0] = {corr_field(0, 0, 0, 0), corr_field(0, 1, 0, 0)};
  corr[1] = {corr_field(-128, 1, 0, 0), corr_field(128, 1, 0, 1)};
  firmware.read(REG_BLOCK, now);
  start_block = 16'(now + 8);
  l1c_start_aligned(track, l1c_profile_of(codes[L1cOnTimeChannel], 0), 1, corr,
                    codes[L1cOnTimeChannel], start_block);
  firmware.lane_read(L1cBand, L1cOnTimeChannel, CTX_LANE_START, status);
  check_equal("start block of the on-time channel", status[15:0], start_block);
  start_state = loop_start_state(track, 32'(start_block));
  origin_period = longint'($floor((loop_true_code(track, loop_rf_sample(longint'(start_block) *
      ML_BLOCK_SAMPLES)) - 2.0 - real'(start_state.slew_chips)) / real'(L1C_CHIPS) + 0.5));
  for (int c = L1cLateChannel; c <= L1cOwnChannel; c++) begin
    firmware.read(REG_BLOCK, now);
    l1c_sky_channel(c, 80 + c, 1, random, 16'(now + 3), own_profile);
  end
  for (int c = 0; c < L1cCornerChannels; c++) firmware.wait_state(L1cBand, c, RUN_ACTIVE, 2000000);
  firmware.table_write_refused(9'(random.range(0, 321)), random.next());

  // RATE UPDATES AND CORRELATOR WRITES IN THE CHANNEL'S OWN SLOT
  l1c_own_channel = L1cOwnChannel;
  for (int step = 0; step < L1cOwnWrites; step++) begin
    l1c_wait_own_slot(L1cOwnChannel);
    if (step % 2 == 0) begin
      firmware.read(REG_BLOCK, now);
      firmware.nco_move(L1cBand, L1cOwnChannel, carrier_rate_word(real'(random.range(0, 4000)) - 2000.0),
                        code_rate_word(KIND_L1C, L1cBand, real'(random.range(0, 4000)) - 2000.0),
                        16'(now + step % 4 / 2), step % 3 == 0 ? MOVE_AHEAD : step % 3 == 1 ? MOVE_BACK :
                        MOVE_NONE);
    end else begin
      firmware.lane_write(L1cBand, L1cOwnChannel, 4 + int'(random.range(0, 3)),
                          l1c_random_corr(own_profile, random));
    end
    firmware.wait_cycles(random.range(ML_BLOCK_CYCLES, 3 * ML_BLOCK_CYCLES));
  end
  l1c_own_channel = -1;

  // OVERLAY ON TIME
  // The dump that ends on a primary epoch at least four dumps ahead names the install, and
  // the code period after it takes its overlay bit.
  do begin
    firmware.wait_cycles(ML_BLOCK_CYCLES);
    l1c_last_epoch(L1cOnTimeChannel, epoch, found);
  end while (!found);
  l1c_channel_dumps(dump_reader.records, L1cOnTimeChannel, dumps);
  begin
    bit [511:0] last = dumps[dumps.size()-1];
    longint unsigned sample = longint'(l1c_full_block(last, now)) * ML_BLOCK_SAMPLES +
        longint'(last[DUMP_SAMPLE_LSB+:ML_BLOCK_SAMPLE_BITS]);
    ms_index = longint'($floor(loop_true_code(track, loop_rf_sample(sample)) / real'(L1C_MS_CHIPS) + 0.5));
  end
  install_epoch = epoch + 16'(4 + (10 - (ms_index + 4) % 10) % 10);
  install_period = (ms_index + longint'(16'(install_epoch - epoch))) / 10;
  firmware.overlay_request(L1cBand, L1cOnTimeChannel, L1C_OVERLAY_LENGTH, install_epoch,
                           CMD_BAD_VALUE);
  firmware.overlay_request(L1cBand, L1cOnTimeChannel, (codes[L1cOnTimeChannel].overlay_bit +
                           int'(install_period)) % L1C_OVERLAY_LENGTH, install_epoch);
  firmware.overlay_request(L1cBand, L1cLateChannel, 0, install_epoch, CMD_BUSY);
  l1c_entry_settled(L1cOnTimeChannel, state);
  check_equal("on-time overlay entry after its computation", state, CL_WAITING);
  l1c_wait_entry(L1cOnTimeChannel, CL_INSTALLED, 1200);
  expect_irq_bit(IRQ_ENTRY_LATE_BIT, 0, "no entry late yet");
  $display("l1c corners: overlay bit %0d installed at epoch %0d, code period %0d",
           (codes[L1cOnTimeChannel].overlay_bit + int'(install_period)) % L1C_OVERLAY_LENGTH,
           install_epoch, install_period);

  // OVERLAY LATE
  l1c_last_epoch(L1cLateChannel, epoch, found);
  check(found, "no dump of the late channel");
  firmware.overlay_request(L1cBand, L1cLateChannel, random.range(0, L1C_OVERLAY_LENGTH - 1), epoch);
  l1c_wait_entry(L1cLateChannel, CL_LATE, 20);
  firmware.log_marker(L1cBand, L1cLateChannel);
  expect_irq_bit(IRQ_ENTRY_LATE_BIT, 1, "late overlay entry");
  clear_irq(32'(1) << IRQ_ENTRY_LATE_BIT);
  expect_irq_bit(IRQ_ENTRY_LATE_BIT, 0, "late overlay entry cleared");

  // SECOND SLEW FROM A TRACKING STATE
  // The dump next to the park may or may not be made, so it is not compared.
  firmware.read(REG_BLOCK, now);
  loose_windows.push_back('{L1cBand, L1cSlewChannel, longint'(now) - 1, longint'(now) + 4});
  firmware.park(L1cBand, L1cSlewChannel);
  firmware.wait_state(L1cBand, L1cSlewChannel, RUN_PARKED);
  l1c_read_code_state(L1cSlewChannel, old_state);
  firmware.slew(L1cBand, L1cSlewChannel, slews[1]);
  firmware.wait_state(L1cBand, L1cSlewChannel, RUN_PARKED);
  l1c_read_code_state(L1cSlewChannel, new_state);
  l1c_check_slew("SLEW after tracking", codes[L1cSlewChannel], old_state, slews[1], new_state);
  firmware.read(REG_BLOCK, now);
  firmware.start(L1cBand, L1cSlewChannel, 16'(now + 4));

  // SIGNS AFTER THE INSTALL
  do begin
    run_for_ms(2.0);
    l1c_last_epoch(L1cOnTimeChannel, epoch, found);
  end while ($signed(16'(epoch - install_epoch)) < 10 * periods_after + 2);
  l1c_stop_and_compare(last_block, compared);
  expect_no_loss();
  check_first_dumps(dump_reader.records, positions);
  foreach (positions[position])
    $display("l1c corners: %0d first dumps at position %0d", positions[position], position);
  check(positions.exists(ML_BLOCK_SAMPLES - 1), "no L1C epoch on the last sample of a block");
  check(positions.exists(0), "no L1C epoch made by the advance of the last sample");
  l1c_check_overlay_signs(track, codes[L1cOnTimeChannel], origin_period, install_epoch,
                          install_period, on_time, last_block, periods_after);
  check(l1c_own_writes >= L1cOwnWrites / 2, $sformatf(
        "%0d of %0d commands reached the context inside the channel's own slot", l1c_own_writes,
        L1cOwnWrites));
  $display("l1c corners: %0d commands written into the context inside the channel's own slot, %0d outside it",
           l1c_own_writes, l1c_other_writes);
  $display("l1c corners: %0d dumps bit exact against the model", compared);

  // TABLE WRITES ARE TAKEN AGAIN ONCE EVERY WEIL CHANNEL IS DISABLED
  for (int c = 0; c < L1cCornerChannels; c++) firmware.disable_channel(L1cBand, c);
  for (int c = 0; c < L1cCornerChannels; c++) firmware.wait_state(L1cBand, c, RUN_DISABLED);
  firmware.read(table_address(TABLE_STATUS_OFFSET), status);
  check_equal("TABLE_STATUS busy with every Weil channel disabled", status[TABLE_BUSY_BIT], 0);
  firmware.write(table_address(TABLE_INDEX_OFFSET), 17);
  firmware.write(table_address(TABLE_DATA_OFFSET), firmware.table_words[17]);
  firmware.expect_read(table_address(TABLE_INDEX_OFFSET), 18, "TABLE_INDEX after a write");
endtask

// TEST 3: SIGNAL SWITCH ON ONE CHANNEL
// Channel 2 tracks C/A, is moved to L1C and then back to C/A. Each time an update for a
// block well after the switch is pending and the ring still holds dumps of the old signal.
// The profile may change only while the channel is disabled, so nothing of the old signal
// can reach the new track: its dumps carry the new generation, and the pending rates are
// never promoted.
localparam int L1cSwitchChannel = 2;
localparam int L1cSwitchPrn = 17;
localparam int L1cSwitchAheadBlocks = 60;

task automatic l1c_switch_to(ml_loop_track_t track, ml_kind_e kind, ml_l1c_code_t code,
                             bit [31:0] stale_rates[2], output bit [15:0] stale_block,
                             output bit [ML_GENERATION_BITS-1:0] generation,
                             output bit [31:0] new_code_rate);
  ml_loop_start_t state;
  bit [31:0] now, status, corr[4];
  bit [26:0] init_state[ML_LFSRS];
  int profile = kind == KIND_CA ? L1cProfileCa : l1c_profile_of(code, 0);
  int old_profile = kind == KIND_CA ? l1c_profile_of(code, 0) : L1cProfileCa;
  bit [15:0] start_block;

  // PENDING UPDATE OF THE OLD SIGNAL
  firmware.read(REG_BLOCK, now);
  stale_block = 16'(now + L1cSwitchAheadBlocks);
  firmware.nco(L1cBand, track.channel, stale_rates[0], stale_rates[1], stale_block);
  firmware.channel_status(L1cBand, track.channel, status);
  check(status[CHST_PENDING_BIT], "update of the old signal not pending");

  // A NEW PROFILE IS REFUSED UNTIL THE CHANNEL IS DISABLED
  firmware.park(L1cBand, track.channel);
  firmware.wait_state(L1cBand, track.channel, RUN_PARKED);
  firmware.lane_write(L1cBand, track.channel, CTX_LANE_CFG, cfg_lane(profile, 1, 4, 16, 1),
                      CMD_BAD_STATE);
  firmware.lane_write(L1cBand, track.channel, CTX_LANE_CFG, cfg_lane(old_profile, 1, 4, 16, 1));
  firmware.disable_channel(L1cBand, track.channel);
  firmware.wait_state(L1cBand, track.channel, RUN_DISABLED);
  firmware.channel_status(L1cBand, track.channel, status);
  check(!status[CHST_PENDING_BIT], "update of the old signal still pending after DISABLE");
  firmware.lane_write(L1cBand, track.channel, CTX_LANE_CFG, cfg_lane(profile, 1, 4, 16, 1));

  // NEW SIGNAL
  firmware.read(REG_BLOCK, now);
  start_block = 16'(now + 8);
  track.kind = kind;
  track.period_chips = kind == KIND_CA ? 1023.0 : real'(L1C_CHIPS);
  state = loop_start_state(track, 32'(start_block));
  corr[0] = {corr_field(0, 0, 0, 0), corr_field(0, kind != KIND_CA, 0, 0)};
  corr[1] = {corr_field(128, 0, 0, 0), corr_field(-128, 0, 0, 0)};
  corr[2] = {corr_field(256, kind != KIND_CA, 0, 0), corr_field(-256, kind != KIND_CA, 0, 0)};
  corr[3] = {corr_field(512, 0, 0, 0), corr_field(-512, 0, 0, 0)};
  if (kind == KIND_CA) begin
    satellite_init(KIND_CA, L1cSwitchPrn, init_state);
    firmware.setup_channel(L1cBand, track.channel, cfg_lane(profile, 1, 4, 16, 1), corr,
                           init_state, state.carrier_rate, state.code_rate, state.carrier_phase,
                           state.code_fraction, track.count_origin, state.slew_chips, start_block);
  end else begin
    firmware.setup_l1c_channel(L1cBand, track.channel, cfg_lane(profile, 1, 4, 16, 1), corr, code,
                               state.carrier_rate, state.code_rate, state.carrier_phase,
                               state.code_fraction, track.count_origin, state.slew_chips,
                               start_block);
  end
  firmware.channel_status(L1cBand, track.channel, status);
  generation = status[CHST_GENERATION_LSB+:ML_GENERATION_BITS];
  new_code_rate = state.code_rate;
  firmware.wait_state(L1cBand, track.channel, RUN_ACTIVE);
endtask

// After the stale update's block the active rates must still be the new signal's own
task automatic l1c_check_no_stale(int channel, bit [15:0] stale_block, bit [31:0] stale_rates[2],
                                  bit [31:0] new_code_rate, string what);
  bit [31:0] carrier_rate, code_rate;
  firmware.wait_block(32'(stale_block) + 2);
  firmware.lane_read(L1cBand, channel, 4 * CTX_W_RATE, carrier_rate);
  firmware.lane_read(L1cBand, channel, 4 * CTX_W_RATE + 1, code_rate);
  check(code_rate != stale_rates[1] && carrier_rate != stale_rates[0], $sformatf(
        "%s: the old signal's update reached the new track", what));
  check_equal({what, ": active code rate"}, code_rate, new_code_rate);
endtask

// Every dump of the channel after the switch carries the new generation, and the ring order
// never puts an old one after a new one.
function automatic void l1c_check_generations(bit [511:0] records[$], int channel,
                                              bit [ML_GENERATION_BITS-1:0] generations[3]);
  bit [511:0] dumps[$];
  int phase = 0;
  int unsigned counts[3] = '{0, 0, 0};
  l1c_channel_dumps(records, channel, dumps);
  foreach (dumps[k]) begin
    bit [ML_GENERATION_BITS-1:0] generation = dumps[k][REC_GENERATION_LSB+:ML_GENERATION_BITS];
    while (phase < 2 && generation != generations[phase]) phase++;
    check_equal($sformatf("generation of dump %0d of the switched channel", k), generation,
                generations[phase]);
    counts[phase]++;
  end
  check(counts[0] > 0 && counts[1] > 0 && counts[2] > 0, $sformatf(
        "dumps of the three signals %0d, %0d and %0d", counts[0], counts[1], counts[2]));
  $display("l1c switch: %0d C/A, %0d L1C and %0d C/A dumps, each set with its own generation",
           counts[0], counts[1], counts[2]);
endfunction

task automatic test_l1c_switch(int seed);
  ml_random random = new(64'(seed));
  ml_loop_track_t track;
  ml_l1c_code_t code = l1c_code(L1cSwitchPrn);
  ml_satellite satellite;
  bit [31:0] stale_rates[2], new_code_rate, now, status;
  bit [15:0] stale_block;
  bit [ML_GENERATION_BITS-1:0] generations[3];
  bit [26:0] init_state[ML_LFSRS];
  bit [31:0] corr[4];
  ml_loop_start_t state;
  longint unsigned last_block;
  int unsigned compared;
  bit [15:0] start_block;
  rf = new(64'(seed) + 29);
  track = l1c_track(L1cSwitchChannel, real'(random.range(0, 6000)) - 3000.0, random);
  rf.add(L1cBand, l1c_aligned_satellite(track, L1cSwitchPrn, code, random));
  satellite = new(KIND_CA, L1cSwitchPrn, L1cBand, random.next());
  satellite.doppler = track.doppler;
  satellite.carrier_cycles = track.carrier_cycles;
  satellite.amplitude = l1c_amplitude(track.arm_cn0, rf.noise_sigma[L1cBand]);
  rf.add(L1cBand, satellite);
  bring_up(seed);
  l1c_start_traffic(256);

  // C/A FIRST
  firmware.read(REG_BLOCK, now);
  start_block = 16'(now + 8);
  track.kind = KIND_CA;
  track.period_chips = 1023.0;
  state = loop_start_state(track, 32'(start_block));
  satellite_init(KIND_CA, L1cSwitchPrn, init_state);
  for (int k = 0; k < 4; k++) corr[k] = random_corr_lane(KIND_CA, random);
  firmware.setup_channel(L1cBand, L1cSwitchChannel, cfg_lane(L1cProfileCa, 1, 4, 16, 1), corr,
                         init_state, state.carrier_rate, state.code_rate, state.carrier_phase,
                         state.code_fraction, track.count_origin, state.slew_chips, start_block);
  firmware.wait_state(L1cBand, L1cSwitchChannel, RUN_ACTIVE);
  firmware.channel_status(L1cBand, L1cSwitchChannel, status);
  generations[0] = status[CHST_GENERATION_LSB+:ML_GENERATION_BITS];
  run_for_ms(2.0);

  // TO L1C AND BACK
  dump_reader.paused = 1;
  stale_rates = '{carrier_rate_word(2500.0), code_rate_word(KIND_CA, L1cBand, 2500.0) + 32'd977};
  l1c_switch_to(track, KIND_L1C, code, stale_rates, stale_block, generations[1], new_code_rate);
  dump_reader.paused = 0;
  l1c_check_no_stale(L1cSwitchChannel, stale_block, stale_rates, new_code_rate, "C/A to L1C");
  run_for_ms(1.0);
  dump_reader.paused = 1;
  stale_rates = '{carrier_rate_word(-2100.0), code_rate_word(KIND_L1C, L1cBand, -2100.0) + 32'd531};
  l1c_switch_to(track, KIND_CA, code, stale_rates, stale_block, generations[2], new_code_rate);
  dump_reader.paused = 0;
  l1c_check_no_stale(L1cSwitchChannel, stale_block, stale_rates, new_code_rate, "L1C to C/A");
  run_for_ms(1.0);

  l1c_stop_and_compare(last_block, compared);
  expect_no_loss();
  l1c_check_generations(dump_reader.records, L1cSwitchChannel, generations);
  foreach (dump_reader.records[k])
  check(!dump_reader.records[k][DUMP_LATE_BIT] && !dump_reader.records[k][DUMP_REPLACED_BIT], {
        "a switched signal reports a late or replaced update: ", dump_name(dump_reader.records[k])});
  $display("l1c switch: %0d dumps bit exact against the model", compared);
endtask

// GENERATOR SELF-CHECK
// Known properties of the Legendre sequence of a prime N = 3 mod 4, the Weil codes made
// from it, our overlay polynomials and the chips and subcarriers the RF generator sends.
task automatic test_l1c_generator(int seed);
  ml_random random = new(64'(seed));
  int unsigned ones = 0;
  ml_l1c_code_t code;
  ml_satellite satellite;
  legendre_build(L1C_WEIL_LENGTH);
  for (int k = 0; k < L1C_WEIL_LENGTH; k++) ones += legendre(k);
  check_equal("ones of the Legendre sequence", ones, (L1C_WEIL_LENGTH - 1) / 2);
  check_equal("L(0)", legendre(0), 0);
  for (int trial = 0; trial < 200; trial++) begin
    int unsigned k = random.range(1, L1C_WEIL_LENGTH - 1);
    longint unsigned square = longint'(k) * longint'(k) % L1C_WEIL_LENGTH;
    check_equal($sformatf("L(%0d) of a square", square), legendre(int'(square)), 1);
    check_equal($sformatf("L(%0d) + L(N - %0d)", k, k), legendre(k) + legendre(L1C_WEIL_LENGTH - k),
                1);
  end

  // Two-level autocorrelation, so every Weil code has 5,112 ones in its N chips
  for (int trial = 0; trial < 6; trial++) begin
    int unsigned w = random.range(1, L1C_WEIL_LENGTH - 1);
    int sum = 0;
    int unsigned weil_ones = 0;
    for (int k = 0; k < L1C_WEIL_LENGTH; k++) begin
      bit chip = legendre(k) ^ legendre((k + w) % L1C_WEIL_LENGTH);
      sum += chip ? -1 : 1;
      weil_ones += chip;
    end
    check_equal($sformatf("Legendre autocorrelation at shift %0d", w), sum, -1);
    check_equal($sformatf("ones of the Weil code with index %0d", w), weil_ones, 5112);
  end

  // Pad placement at both ends of the code
  code = l1c_code(7);
  for (int trial = 0; trial < 3; trial++) begin
    int unsigned p = trial == 0 ? 1 : trial == 1 ? L1C_WEIL_LENGTH : random.range(2, L1C_WEIL_LENGTH - 1);
    int unsigned w = code.weil[0];
    for (int j = 0; j < WEIL_PAD_CHIPS; j++)
      check_equal($sformatf("pad chip %0d at p = %0d", j, p), weil_chip(w, p, p - 1 + j), L1C_PAD[j]);
    if (p > 1)
      check_equal("chip before the pad", weil_chip(w, p, p - 2), legendre(p - 2) ^ legendre((p - 2 + w) % L1C_WEIL_LENGTH));
    if (p < L1C_WEIL_LENGTH)
      check_equal("chip after the pad", weil_chip(w, p, p + 6), legendre(p - 1) ^ legendre((p - 1 + w) % L1C_WEIL_LENGTH));
  end

  // Overlay polynomials and the cut at 1,800
  for (int index = 0; index < 4; index++) begin
    bit [10:0] taps = overlay_taps(index * 37);
    check_equal($sformatf("period of overlay mask 0x%03h", taps), overlay_period(taps), 2047);
  end
  code = l1c_code(9);
  for (int trial = 0; trial < 4; trial++) begin
    int unsigned k = random.range(0, L1C_OVERLAY_LENGTH - 1);
    check_equal("overlay bit after a full cut", l1c_overlay_bit(code, k + L1C_OVERLAY_LENGTH),
                l1c_overlay_bit(code, k));
  end

  // Table words carry the 64 repeated bits past N
  for (int k = 0; k < 64; k++)
    check_equal($sformatf("table bit %0d", L1C_WEIL_LENGTH + k),
                legendre_word((L1C_WEIL_LENGTH + k) / 32) >> ((L1C_WEIL_LENGTH + k) % 32) & 1,
                legendre(k));

  // RF generator: chips, overlay, TMBOC slots and the data symbols over two code periods
  code = l1c_code(12);
  code.select = 2'b11;
  satellite = new(KIND_L1C, 12, L1cBand, 5);
  satellite.navigation = 1;
  satellite.set_l1c_code(code);
  for (int period = 0; period < 2; period++)
    for (int t = 0; t < L1C_CHIPS; t++) begin
      bit overlay = l1c_overlay_bit(code, code.overlay_bit + period);
      int data = weil_chip(code.weil[0], code.insert[0], t) ? -1 : 1;
      int pilot = weil_chip(code.weil[1], code.insert[1], t) ^ overlay ? -1 : 1;
      if (t == 0 || t == 4 || t == 6 || t == 29 || t == 35 || t == 10199)
        check_equal($sformatf("TMBOC flag of chip %0d", t), satellite.code.tmboc,
                    L1C_TMBOC_MASK[t%TMBOC_SLOTS]);
      if (satellite.references[ML_ARM_DATA] != data || satellite.references[ML_ARM_PILOT] != pilot)
        fail($sformatf("RF chip %0d of period %0d: data %0d pilot %0d, expected %0d %0d", t, period,
                       satellite.references[ML_ARM_DATA], satellite.references[ML_ARM_PILOT], data,
                       pilot));
      check_count++;
      satellite.next_chip();
    end
  check_equal("symbols sent in two code periods", satellite.symbols.size(), 3);

  // Subcarrier signs: BOC(1,1) halves and the twelfths of BOC(6,1)
  satellite.chip_fraction = 0.49;
  check_equal("BOC(1,1) first half", satellite.boc11_sign(), 1);
  satellite.chip_fraction = 0.51;
  check_equal("BOC(1,1) second half", satellite.boc11_sign(), -1);
  for (int twelfth = 0; twelfth < 12; twelfth++) begin
    satellite.chip_fraction = (real'(twelfth) + 0.5) / 12.0;
    check_equal($sformatf("BOC(6,1) twelfth %0d", twelfth), satellite.boc61_sign(),
                twelfth % 2 == 1 ? -1 : 1);
  end
  l1c_generator_against_model(random);
  $display("l1c generator: Legendre sequence, Weil balance, pads, overlays, table words, RF chips and subcarriers checked");
endtask

// GENERATOR AGAINST THE MODEL
// The model's table, its Weil chips and its overlay must match ours, and the samples of
// one satellite must correlate with the model's replica as the signal's make-up says: the
// BOC(1,1)-only pilot at 29/33 of TMBOC, the data at the square root of 1/3 of the pilot,
// one code period with the overlay and the symbols, and no peak two chips off.
localparam int L1cModelMs = 11;

function automatic void l1c_generator_against_model(ml_random random);
  ml_model_pkg::ml_engine_model engine = new(L1cBand);
  ml_model_pkg::ml_ctx replica = new();
  ml_profile own = l1c_profile(L1cProfileTwoOverlays);
  bit [31:0] registers[PROF_USED_REGS];
  bit [31:0] arguments[3] = '{0, 0, 0};
  ml_l1c_code_t code = l1c_code(33);
  ml_satellite satellite;
  real prompt[L1cModelMs], boc[L1cModelMs], data[L1cModelMs], off[L1cModelMs];
  int mismatches = 0;

  // TABLE, CHIPS AND OVERLAY
  engine.code_table.load_legendre(L1C_WEIL_LENGTH);
  for (int k = 0; k < (L1C_TABLE_BITS + 31) / 32; k++) begin
    bit [31:0] used = 32 * k + 32 <= L1C_TABLE_BITS ? '1 : (32'(1) << (L1C_TABLE_BITS % 32)) - 1;
    check_equal($sformatf("table word %0d against the model", k),
                engine.code_table.words[k] & used, legendre_word(k) & used);
  end
  for (int index = 0; index < PROF_USED_REGS; index++) registers[index] = own.register_value(index);
  engine.profiles[L1cProfileTwoOverlays].from_regs(registers);
  for (int trial = 0; trial < 3000; trial++) begin
    int unsigned w = random.range(1, L1C_WEIL_LENGTH - 1);
    int unsigned p = trial % 3 == 0 ? (trial % 2 == 0 ? 1 : L1C_WEIL_LENGTH) :
        random.range(1, L1C_WEIL_LENGTH);
    int unsigned t = trial % 5 == 0 ? p - 1 + random.range(0, 6) : random.range(0, L1C_CHIPS - 1);
    if (t >= L1C_CHIPS) t = L1C_CHIPS - 1;
    if (engine.code_table.weil_chip(engine.profiles[L1cProfileTwoOverlays], w, p, t) !=
        weil_chip(w, p, t))
      mismatches++;
  end
  check_count++;
  if (mismatches != 0) fail($sformatf("%0d of 3000 Weil chips differ from the model", mismatches));
  code.select = 2'b11;
  code.overlay_bit = 0;
  for (int lane = CTX_LANE_INIT0; lane <= CTX_LANE_INIT1; lane++) replica.lane[lane] = l1c_lane(code, lane);
  for (int trial = 0; trial < 20; trial++) begin
    bit [10:0] state[2];
    int count;
    int k = trial == 0 ? L1C_OVERLAY_LENGTH - 1 : int'(random.range(0, L1C_OVERLAY_LENGTH + 200));
    ml_model_pkg::ml_cgen_model::overlay_phase_state(replica, engine.profiles[L1cProfileTwoOverlays],
                                                     k, state[0], state[1], count);
    check_equal($sformatf("overlay bit %0d against the model", k), state[0][0] ^ state[1][0],
                l1c_overlay_bit(code, k));
  end

  // SAMPLES AGAINST THE REPLICA
  // The satellite starts two chips in, where INIT puts the prompt, and every other RF sample
  // is taken without the front end, with noise to undo the quantizer's steps. Both start a
  // further half RF sample in, because at a whole number of samples every fifth one falls
  // exactly on a chip, half-chip or quarter-chip edge, where the replica's truncated rate
  // and the generator's rounding would take opposite sides.
  satellite = new(KIND_L1C, 33, L1cBand, 3);
  satellite.navigation = 1;
  satellite.set_l1c_code(code);
  satellite.amplitude = 4.0;
  satellite.advance(0.5 / SAMPLE_RATE);
  repeat (80) satellite.advance(1.0 / SAMPLE_RATE);
  arguments[1] = 32'(longint'(0.0125 * 4294967296.0));
  replica.lane[CTX_LANE_CFG] = cfg_lane(L1cProfileTwoOverlays, 1, 0, 0, 0);
  replica.set_weil(ML_ARM_DATA, int'(code.weil[0]), int'(code.insert[0]));
  replica.set_weil(ML_ARM_PILOT, int'(code.weil[1]), int'(code.insert[1]));
  replica.lane[4] = {corr_field(0, 1, 0, 1), corr_field(0, 1, 0, 0)};
  replica.lane[5] = {corr_field(512, 1, 0, 0), corr_field(0, 0, 0, 0)};
  replica.lane[6] = 0;
  replica.lane[7] = 0;
  replica.lane[CTX_LANE_PEND_CARRIER] = 0;
  replica.lane[CTX_LANE_PEND_CODE] = 32'(64'h1_0000_0000 / 20);
  ml_model_pkg::ml_cgen_model::init(replica, engine.profiles[L1cProfileTwoOverlays], L1cBand, 0,
                                    arguments);
  for (int ms = 0; ms < L1cModelMs; ms++) begin
    for (int n = 0; n < 20460; n++) begin
      real level_i = 3.0 * random.gaussian(), level_q = 3.0 * random.gaussian();
      satellite.contribute(level_i, level_q);
      void'(engine.run_sample(replica, {ml_rf_gen::quantize(level_i), ml_rf_gen::quantize(level_q)}));
      satellite.advance(1.0 / SAMPLE_RATE);
      satellite.advance(1.0 / SAMPLE_RATE);
    end
    prompt[ms] = real'($signed(replica.acc_i[0]));
    boc[ms] = real'($signed(replica.acc_i[1]));
    data[ms] = real'($signed(replica.acc_i[2]));
    off[ms] = real'($signed(replica.acc_i[3]));
    for (int j = 0; j < ML_CORRELATORS; j++) begin
      replica.acc_i[j] = 0;
      replica.acc_q[j] = 0;
    end
  end
  for (int ms = 0; ms < L1cModelMs; ms++) begin
    real ratio = boc[ms] / prompt[ms];
    real share = data[ms] / prompt[ms];
    int symbol = satellite.symbols[ms / 10] ? -1 : 1;
    check(prompt[ms] * prompt[0] > 0.0, $sformatf(
          "pilot prompt of ms %0d changes sign across the overlay clock", ms));
    check(ratio > 0.85 && ratio < 0.91, $sformatf(
          "ms %0d: BOC(1,1)-only over TMBOC replica %.3f, expected %.3f", ms, ratio, 29.0 / 33.0));
    check(share * real'(symbol) > 0.52 && share * real'(symbol) < 0.64, $sformatf(
          "ms %0d: data over pilot prompt %.3f with symbol %0d, expected %.3f", ms, share, symbol,
          $sqrt(1.0 / 3.0)));
    check(off[ms] / prompt[ms] < 0.1 && off[ms] / prompt[ms] > -0.1, $sformatf(
          "ms %0d: pilot two chips late at %.3f of the prompt", ms, off[ms] / prompt[ms]));
    if (ms == 0 || ms == L1cModelMs - 1)
      $display("l1c generator: ms %0d against the model's replica, BOC(1,1)-only over TMBOC %.3f (29/33 = %.3f), data over pilot %.3f, two chips late %.3f",
               ms, ratio, 29.0 / 33.0, share, off[ms] / prompt[ms]);
  end
endfunction

// TEST 4: HANDOVER FROM C/A, OVERLAY INSTALL AND THE PILOT PLL
// One satellite sends C/A and L1C at 45 dB-Hz each. Channel 0 tracks C/A on the loop program
// with the handover source bit, and channel 1 is started on L1C some 40 chips off and handed
// over (routine 10). Once routine 7 shows phase lock, firmware installs the overlay bit of a
// code period named by a later dump and tells the program, which moves to the PLL (routine
// 8, or 9 half a cycle off). The pilot prompt must then keep its sign and the data prompt
// must carry every symbol sent. The C/A bit edge comes from the truth, not from the symbol
// path's bit sync.
localparam int L1cSourceChannel = 0;
localparam int L1cTargetChannel = 1;
localparam int L1cHandoverPrn = 23;
localparam int L1cSetCa = 1;
localparam int L1cSetL1c = 3;
localparam int L1cRoutineCostas = 7;
localparam int L1cRoutinePll = 8;
localparam int L1cRoutineInverted = 9;
localparam int L1cRoutineHandover = 10;
localparam bit [31:0] L1cModeSource = 32'h8000;
localparam int L1cExtensionBase = 384;
localparam bit [10:0] L1cSideCountAddress = 11'h700;
localparam int L1cSideCount = 8;
localparam int L1cSymbolDumps = 8;

typedef struct {
  longint unsigned block;  // applied before the dumps of this pass reach the model's loop
  bit [10:0] address;
  bit [31:0] value;
} ml_l1c_ram_write_t;

ml_l1c_ram_write_t l1c_ram_writes[$];

function automatic bit [10:0] l1c_loop_word(int channel, int word);
  return 11'(512 * L1cBand + LOOP_CHANNEL_WORDS * channel + word);
endfunction

function automatic bit [10:0] l1c_extension(int channel, int word);
  return 11'(512 * L1cBand + L1cExtensionBase + 4 * channel + word);
endfunction

// A data RAM write made while channels run reaches the model's loop at the next pass, so
// tests make it well away from any dump of the channel that reads it.
task automatic l1c_live_ram_write(bit [10:0] address, bit [31:0] value);
  bit [31:0] block;
  firmware.write(REG_LOOP_DATA_ADDR, 32'(address));
  firmware.write(REG_LOOP_DATA_DATA, value);
  firmware.read(REG_BLOCK, block);
  l1c_ram_writes.push_back('{longint'(block), address, value});
endtask

// loop_model_run with the live data RAM writes
function automatic void l1c_loop_model_run(longint unsigned last_block);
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
    while (l1c_ram_writes.size() != 0 && l1c_ram_writes[0].block <= block) begin
      loop_iss.ram[l1c_ram_writes[0].address] = l1c_ram_writes[0].value;
      void'(l1c_ram_writes.pop_front());
    end
    loop_pass_block = block;
    foreach (pass_dumps[k]) loop_model_dispatch(pass_dumps[k]);
    if (block >= last_block) break;
  end
endfunction

// Latest loop status record of a channel in the ring
task automatic l1c_latest_status(int channel, output bit [511:0] record, output bit found);
  dump_reader.poll();
  found = 0;
  foreach (dump_reader.records[k])
  if (record_type(dump_reader.records[k]) == REC_LOOP_STATUS &&
        int'(dump_reader.records[k][REC_CHANNEL_LSB+:ML_CHANNEL_BITS]) == channel &&
        int'(dump_reader.records[k][REC_BAND_LSB+:ML_BAND_BITS]) == L1cBand) begin
    record = dump_reader.records[k];
    found = 1;
  end
endtask

task automatic l1c_wait_routine(int channel, int routines[$], bit [7:0] flags, int unsigned timeout_ms,
                                output int routine);
  bit [511:0] record;
  bit found;
  int unsigned waited = 0;
  routine = -1;
  forever begin
    l1c_latest_status(channel, record, found);
    if (found && (record[LREC_LOCK_LSB+:8] & flags) == flags)
      foreach (routines[k]) if (int'(record[LREC_STATUS_LSB+:4]) == routines[k]) routine = routines[k];
    if (routine >= 0) break;
    if (waited >= timeout_ms) begin
      fail($sformatf("channel %0d reached none of the routines %p with flags %02h in %0d ms, last record routine %0d flags %02h",
                     channel, routines, flags, timeout_ms, found ? int'(record[LREC_STATUS_LSB+:4]) : -1,
                     found ? record[LREC_LOCK_LSB+:8] : 8'h0));
      break;
    end
    run_for_ms(1.0);
    waited++;
  end
endtask

task automatic test_l1c_handover(int seed);
  ml_random random = new(64'(seed));
  ml_loop_track_t source, target;
  ml_loop_start_t state;
  ml_l1c_code_t code = l1c_code(L1cHandoverPrn);
  ml_satellite satellite, ca;
  bit [31:0] words[16], corr[4], now, status;
  bit [26:0] init_state[ML_LFSRS];
  bit [31:0] source_start, target_start;
  bit [15:0] install_epoch, epoch;
  bit [511:0] dumps[$], record, dump_records[$], loop_records[$], symbol_records[$];
  bit found;
  bit [2:0] entry;
  int routine, bit_edge_epoch;
  int routines[$];
  longint install_period, first_ms;
  longint unsigned last_block;
  int unsigned compared, after_switch = 0, symbols_checked = 0;
  real doppler = real'(random.range(300, 3000)) * (random.chance(50) ? 1.0 : -1.0);
  int run_ms = 400;
  void'($value$plusargs("run_ms=%d", run_ms));

  // SKY
  rf = new(64'(seed) + 31);
  source = l1c_track(L1cSourceChannel, doppler, random);
  source.kind = KIND_CA;
  source.pilot = 0;
  source.arm_cn0 = 45.0;
  source.doppler_rate = 4.0;
  source.period_chips = 1023.0;
  source.frequency_error = 1.5;
  source.code_error = 0.1;
  source.phase_error = 0.01;
  source.dll_bandwidth = 2.0;
  target = source;
  target.channel = L1cTargetChannel;
  target.kind = KIND_L1C;
  target.pilot = 1;
  target.period_chips = real'(L1C_CHIPS);
  target.code_error = 40.3;
  target.frequency_error = 0.0;
  target.count_origin = random.next();
  satellite = l1c_aligned_satellite(target, L1cHandoverPrn, code, random);
  satellite.doppler_rate = source.doppler_rate;
  satellite.amplitude = l1c_amplitude(45.0, rf.noise_sigma[L1cBand]);
  rf.add(L1cBand, satellite);
  ca = new(KIND_CA, L1cHandoverPrn, L1cBand, random.next());
  ca.doppler = doppler;
  ca.doppler_rate = source.doppler_rate;
  ca.carrier_cycles = source.carrier_cycles;
  ca.amplitude = loop_amplitude(source, rf.noise_sigma[L1cBand]);
  rf.add(L1cBand, ca);
  loop_tracks.delete();
  loop_tracks.push_back(source);
  loop_tracks.push_back(target);
  loop_expected_records.delete();
  loop_iss_dispatches = 0;
  loop_iss_commands = 0;
  loop_iss_max_cycles = 0;
  l1c_ram_writes.delete();

  bring_up(seed);
  l1c_start_traffic(512);
  loop_install_program("sw/loop/ml_loop.s");
  loop_write_settings(LOOP_RUN_SHORT);
  loop_param_words(9.63, 0.85, 1.95, 0.010, 4.0, 20, 4, 15, 20.0, words);
  words[14] = 3;
  words[15] = 50;
  for (int k = 0; k < 16; k++) loop_data_write(LOOP_PARAM_BASE + 11'(16 * L1cSetL1c + k), words[k]);
  loop_data_write(L1cSideCountAddress, L1cSideCount);
  for (int k = 0; k < 4; k++) loop_data_write(l1c_extension(L1cTargetChannel, k), 0);
  firmware.write(REG_LOOP_CTRL, 32'(1) << LOOP_CTRL_RUN_BIT);

  // SOURCE ON C/A
  firmware.read(REG_BLOCK, now);
  source_start = now + 16;
  state = loop_start_state(source, source_start);
  loop_write_channel(source, state.start_hz, state.carrier_rate);
  loop_data_write(l1c_loop_word(L1cSourceChannel, LOOP_W_MODE),
                  32'(LOOP_ROUTINE_COSTAS) | 32'(L1cSetCa) << 8 | L1cModeSource);
  satellite_init(KIND_CA, L1cHandoverPrn, init_state);
  corr[0] = {corr_field(128, 0, 0), corr_field(0, 0, 0)};
  corr[1] = {corr_field(0, 0, 1), corr_field(-128, 0, 0)};
  corr[2] = {corr_field(128, 0, 0), corr_field(0, 0, 0)};
  corr[3] = {corr_field(512, 0, 0), corr_field(-128, 0, 0)};
  firmware.setup_channel(L1cBand, L1cSourceChannel, cfg_lane(L1cProfileCa, 1, 4, 32, 1), corr,
                         init_state, state.carrier_rate, state.code_rate, state.carrier_phase,
                         state.code_fraction, source.count_origin, state.slew_chips,
                         16'(source_start));

  // The source dump that ends on a C/A bit edge, from the truth: its first dump after
  // activation ends on millisecond first_ms of the signal.
  do begin
    run_for_ms(1.0);
    l1c_last_epoch(L1cSourceChannel, epoch, found);
  end while (!found);
  l1c_channel_dumps(dump_reader.records, L1cSourceChannel, dumps);
  foreach (dumps[k])
  if (!dumps[k][DUMP_STARTED_BIT] && dumps[k][DUMP_EPOCH_LSB+:16] == 1) begin
    longint unsigned sample = l1c_full_block(dumps[k], source_start) * ML_BLOCK_SAMPLES +
        longint'(dumps[k][DUMP_SAMPLE_LSB+:ML_BLOCK_SAMPLE_BITS]);
    first_ms = longint'($floor(loop_true_code(source, loop_rf_sample(sample)) / 1023.0 + 0.5));
  end
  bit_edge_epoch = 1 + int'((20 - first_ms % 20) % 20);

  // TARGET ON L1C, HANDED OVER
  firmware.read(REG_BLOCK, now);
  target_start = now + 12;
  state = loop_start_state(target, target_start);
  loop_write_channel(target, state.start_hz, state.carrier_rate);
  loop_data_write(l1c_loop_word(L1cTargetChannel, 5), 32'(l1c_loop_word(L1cSourceChannel, 0)));
  loop_data_write(l1c_loop_word(L1cTargetChannel, 10), 0);
  loop_data_write(l1c_loop_word(L1cTargetChannel, LOOP_W_DLL_GAIN),
                  32'(loop_round(target.dll_bandwidth * LOOP_RATE_UNIT * 256.0 / 4.0)));
  loop_data_write(l1c_extension(L1cTargetChannel, 3), 32'(bit_edge_epoch));
  corr = '{32'h0810_0800, 32'h2800_0FF0, 32'h0880_0000, 32'h0A00_0F80};
  firmware.setup_l1c_channel(L1cBand, L1cTargetChannel, cfg_lane(l1c_profile_of(code, 0), 10, 3,
                                                                 32, 1), corr, code,
                             state.carrier_rate, state.code_rate, state.carrier_phase,
                             state.code_fraction, target.count_origin, state.slew_chips,
                             16'(target_start));
  loop_data_write(l1c_loop_word(L1cTargetChannel, LOOP_W_MODE),
                  32'(L1cRoutineHandover) | 32'(L1cSetL1c) << 8);
  $display("l1c handover: source active from block %0d, target from block %0d, bit edge at source epoch %0d",
           source_start, target_start, bit_edge_epoch);

  // ROUTINE 7 LOCKS, THE OVERLAY IS INSTALLED
  routines = '{L1cRoutineCostas};
  l1c_wait_routine(L1cTargetChannel, routines, LOOP_F_PHASE, run_ms, routine);
  l1c_last_epoch(L1cTargetChannel, epoch, found);
  l1c_channel_dumps(dump_reader.records, L1cTargetChannel, dumps);
  install_epoch = epoch + 16'd3;
  install_period = l1c_dump_period(target, dumps[dumps.size()-1], 10) + 1 +
      longint'(install_epoch - epoch);
  firmware.overlay_request(L1cBand, L1cTargetChannel, (code.overlay_bit + int'(install_period)) %
                           L1C_OVERLAY_LENGTH, install_epoch);
  l1c_entry_settled(L1cTargetChannel, entry);
  l1c_wait_entry(L1cTargetChannel, CL_INSTALLED, 2000);
  do begin
    run_for_ms(1.0);
    l1c_last_epoch(L1cTargetChannel, epoch, found);
  end while ($signed(16'(epoch - install_epoch)) < 0);
  firmware.wait_cycles(3 * ML_BLOCK_CYCLES);
  l1c_live_ram_write(l1c_extension(L1cTargetChannel, 3), 32'h8000_0000 | 32'(install_epoch));
  $display("l1c handover: overlay bit of period %0d installed at epoch %0d", install_period,
           install_epoch);

  // PLL ON THE WIPED PILOT
  routines = '{L1cRoutinePll, L1cRoutineInverted};
  l1c_wait_routine(L1cTargetChannel, routines, 0, 60, routine);
  do begin
    run_for_ms(2.0);
    l1c_last_epoch(L1cTargetChannel, epoch, found);
  end while ($signed(16'(epoch - install_epoch)) < L1cSymbolDumps + 3);
  l1c_stop(last_block);
  l1c_loop_model_run(last_block);
  sky_split(dump_reader.records, dump_records, loop_records, symbol_records);
  void'(compare_dumps(dump_records, last_block));
  expect_no_loss();
  sky_compare_channel_records("loop status", loop_records, loop_expected_records, 1, compared);
  check(compared != 0, "no loop status record compared with the model");

  // SIGNS AFTER THE SWITCH
  l1c_channel_dumps(dump_reader.records, L1cTargetChannel, dumps);
  foreach (dumps[k]) begin
    longint period;
    int sign = routine == L1cRoutineInverted ? -1 : 1;
    if ($signed(16'(dumps[k][DUMP_EPOCH_LSB+:16] - install_epoch)) <= 2 ||
        l1c_full_block(dumps[k], last_block) > last_block)
      continue;
    period = l1c_dump_period(target, dumps[k], 10);
    check(l1c_corr(dumps[k], 0, 0) * real'(sign) > 0.0, $sformatf(
          "pilot prompt of epoch %0d against the PLL's sign", dumps[k][DUMP_EPOCH_LSB+:16]));
    after_switch++;
    if (period >= 0 && period < satellite.symbols.size()) begin
      check_equal($sformatf("data symbol of period %0d", period),
                  l1c_corr(dumps[k], 4, 0) * real'(sign) < 0.0, satellite.symbols[period]);
      symbols_checked++;
    end
  end
  check(symbols_checked >= L1cSymbolDumps, $sformatf("only %0d symbols checked", symbols_checked));
  l1c_latest_status(L1cTargetChannel, record, found);
  check(found && (record[LREC_LOCK_LSB+:8] & (LOOP_F_PHASE | LOOP_F_SIGNAL)) == (LOOP_F_PHASE |
        LOOP_F_SIGNAL), "L1C channel without phase lock and signal at the end");
  $display("l1c handover: routine %0d, %0d dumps after the switch with the pilot sign of the PLL, %0d data symbols as sent, %0d dumps and %0d status records bit exact",
           routine, after_switch, symbols_checked, compared, loop_records.size());
endtask

// TEST 4: SIDE PEAKS
// Two channels on one 45 dB-Hz satellite start on routine 7 half a chip early and half a
// chip late, where the BOC correlation has its side peaks. Each must be moved to the main
// peak by half a chip, the move must show in the measurement latches as exactly the
// integral of the code rates used, and the code error must then stay under 0.05 chip.
localparam int L1cSideChannels[2] = '{2, 3};
localparam real L1cSideOffset[2] = '{0.5, -0.5};
localparam real L1cSideCodeLimit = 0.05;
localparam int L1cSideSettleDumps = 12;

typedef struct {
  longint unsigned effective;
  bit [1:0] move;
} ml_l1c_move_t;

ml_l1c_move_t l1c_moves[int][$];  // loop updates with a move, by channel
bit [31:0] l1c_block_rates[int][longint unsigned];  // active code rate after each pass
real l1c_code_errors[int][$];  // replica less truth after each dump's pass, by channel

// loop_model_dispatch that also keeps the moves of the updates
function automatic void l1c_loop_dispatch(bit [511:0] record);
  int band = int'(record[REC_BAND_LSB+:ML_BAND_BITS]);
  int channel = int'(record[REC_CHANNEL_LSB+:ML_CHANNEL_BITS]);
  ml_loop_outputs outputs;
  if (record[REC_GENERATION_LSB+:ML_GENERATION_BITS] != model_band[band].generation[channel]) begin
    fail({"model dump of an old generation: ", dump_name(record)});
    return;
  end
  outputs = loop_iss.run(record, loop_ready);
  loop_iss_dispatches++;
  check(!outputs.aborted && !outputs.halted, {"model routine aborted or halted: ", dump_name(record)
        });
  check_equal("model jobs", outputs.jobs.size(), 0);
  foreach (outputs.cmds[k]) begin
    ml_model_pkg::ml_command command = new();
    bit [RESULT_BITS-1:0] result;
    command.from_word(outputs.cmds[k]);
    check_equal("loop command opcode", command.op, CMD_NCO);
    result = model_band[band].command(command);
    check_equal("model status of a loop NCO", result[RESULT_STATUS_LSB+:CMD_STATUS_BITS], CMD_OK);
    if (command.data[NCO_MOVE_LSB+:2] != MOVE_NONE)
      l1c_moves[channel].push_back('{l1c_near_block(command.data[15:0], loop_pass_block),
                                      command.data[NCO_MOVE_LSB+:2]});
    loop_iss_commands++;
  end
  foreach (outputs.records[k]) loop_expected_records[32*band+channel].push_back(outputs.records[k]);
endfunction
// Model replay with the loop, keeping each pass's code rates and code errors
function automatic void l1c_side_model_run(longint unsigned last_block, ml_loop_track_t tracks[2]);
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
    foreach (tracks[i]) begin
      ml_model_pkg::ml_ctx context_model = model_band[L1cBand].ctx[tracks[i].channel];
      real replica, truth;
      if (model_band[L1cBand].state[tracks[i].channel] != RUN_ACTIVE) continue;
      l1c_block_rates[tracks[i].channel][block] = context_model.code_rate;
      replica = 2.0 + real'(context_model.chip_count - tracks[i].count_origin) +
          real'(context_model.code_fraction) / LOOP_TWO_32;
      truth = loop_true_code(tracks[i], loop_rf_sample((block + 1) * ML_BLOCK_SAMPLES));
      l1c_code_errors[tracks[i].channel].push_back(loop_wrap(replica - truth, real'(L1C_CHIPS)));
    end
    loop_pass_block = block;
    foreach (pass_dumps[k]) l1c_loop_dispatch(pass_dumps[k]);
    if (block >= last_block) break;
  end
endfunction

// Integrated code phase of a channel in a measurement latch, chips x 2^32
function automatic bit found_capture(bit [511:0] records[$], ml_latch_t latch, int channel,
                                     output longint unsigned phase);
  foreach (records[k])
  if (record_type(records[k]) == REC_MEASUREMENT && records[k][MEAS_BLOCK_LSB+:32] == latch.block)
    for (int entry = 0; entry < MEAS_ENTRIES; entry++) begin
      bit [MEAS_ENTRY_BITS-1:0] value = records[k][MEAS_ENTRY_LSB+MEAS_ENTRY_BITS*entry+:MEAS_ENTRY_BITS];
      bit [CAPTURE_BITS-1:0] capture = value[ENTRY_DATA_LSB+:CAPTURE_BITS];
      if (int'(value[ENTRY_BAND_LSB+:2]) != L1cBand || int'(value[ENTRY_CHANNEL_LSB+:5]) != channel ||
          !value[ENTRY_VALID_BIT])
        continue;
      phase = {capture[CAPTURE_CHIPS_LSB+:32], capture[CAPTURE_FRACTION_LSB+:32]};
      return 1;
    end
  return 0;
endfunction

// Code rate used for every sample of a block, with the move of an update promoted there
function automatic bit [31:0] l1c_rate_used(int channel, longint unsigned block);
  bit [31:0] rate = l1c_block_rates[channel].exists(block) ? l1c_block_rates[channel][block] : 0;
  foreach (l1c_moves[channel][k])
  if (l1c_moves[channel][k].effective == block)
    rate = l1c_moves[channel][k].move == MOVE_AHEAD ? rate + (32'(1) << MOVE_RATE_SHIFT) :
        rate - (32'(1) << MOVE_RATE_SHIFT);
  return rate;
endfunction

task automatic test_l1c_side_peak(int seed);
  ml_random random = new(64'(seed));
  ml_loop_track_t tracks[2];
  ml_l1c_code_t code = l1c_code(29);
  ml_satellite satellite;
  ml_latch_t latches[$];
  bit [31:0] words[16], corr[4], now, start;
  bit [511:0] record, dump_records[$], loop_records[$], symbol_records[$];
  bit found;
  longint unsigned last_block;
  int unsigned compared;
  int moved_dumps[2] = '{-1, -1};
  int run_ms = 500;
  real doppler = real'(random.range(300, 3000)) * (random.chance(50) ? 1.0 : -1.0);
  void'($value$plusargs("run_ms=%d", run_ms));
  rf = new(64'(seed) + 37);
  code.select = 2'b01;
  loop_tracks.delete();
  loop_expected_records.delete();
  l1c_moves.delete();
  l1c_block_rates.delete();
  l1c_code_errors.delete();
  loop_iss_dispatches = 0;
  loop_iss_commands = 0;
  foreach (tracks[i]) begin
    tracks[i] = l1c_track(L1cSideChannels[i], doppler, random);
    if (i == 1) tracks[1].carrier_cycles = tracks[0].carrier_cycles;
    tracks[i].arm_cn0 = 45.0;
    tracks[i].doppler_rate = 2.0;
    tracks[i].code_error = L1cSideOffset[i];
    tracks[i].phase_error = 0.02;
    tracks[i].frequency_error = 1.0;
    tracks[i].dll_bandwidth = 2.0;
    loop_tracks.push_back(tracks[i]);
  end
  satellite = l1c_aligned_satellite(tracks[0], 29, code, random);
  satellite.doppler_rate = tracks[0].doppler_rate;
  satellite.amplitude = l1c_amplitude(45.0, rf.noise_sigma[L1cBand]);
  rf.add(L1cBand, satellite);

  bring_up(seed);
  l1c_start_traffic(512);
  meas_reader = new(firmware, memory, ML_RING_MEASUREMENT);
  meas_reader.configure(32'h2000_0000, 256, 128);
  fork
    meas_reader.run();
  join_none
  loop_install_program("sw/loop/ml_loop.s");
  loop_write_settings(LOOP_RUN_SHORT);
  loop_param_words(9.63, 0.85, 1.95, 0.010, 4.0, 20, 4, 15, 20.0, words);
  words[14] = 3;
  words[15] = 50;
  for (int k = 0; k < 16; k++) loop_data_write(LOOP_PARAM_BASE + 11'(16 * L1cSetL1c + k), words[k]);
  loop_data_write(L1cSideCountAddress, L1cSideCount);
  firmware.write(REG_LOOP_CTRL, 32'(1) << LOOP_CTRL_RUN_BIT);

  // CHANNELS ON THE SIDE PEAKS
  firmware.read(REG_BLOCK, now);
  start = now + 24;
  corr = '{32'h0810_0800, 32'h2800_0FF0, 32'h0880_0000, 32'h0A00_0F80};
  foreach (tracks[i]) begin
    ml_loop_start_t state = loop_start_state(tracks[i], start);
    loop_write_channel(tracks[i], state.start_hz, state.carrier_rate);
    loop_data_write(l1c_loop_word(tracks[i].channel, LOOP_W_DLL_GAIN),
                    32'(loop_round(tracks[i].dll_bandwidth * LOOP_RATE_UNIT * 256.0 / 4.0)));
    for (int k = 0; k < 4; k++) loop_data_write(l1c_extension(tracks[i].channel, k), 0);
    loop_data_write(l1c_loop_word(tracks[i].channel, LOOP_W_MODE),
                    32'(L1cRoutineCostas) | 32'(L1cSetL1c) << 8);
    firmware.setup_l1c_channel(L1cBand, tracks[i].channel, cfg_lane(l1c_profile_of(code, 0), 10, 3,
                                                                    32, 1), corr, code,
                               state.carrier_rate, state.code_rate, state.carrier_phase,
                               state.code_fraction, tracks[i].count_origin, state.slew_chips,
                               16'(start));
  end
  firmware.read(REG_BLOCK, now);
  check($signed(start - now) > 0, "side-peak channels set up after their start block");

  // LATCHES EVERY 10 MS UNTIL BOTH MOVED AND SETTLED
  for (int step = 0; step < run_ms / 10; step++) begin
    bit done = 1;
    firmware.read(REG_BLOCK, now);
    latches.push_back('{now + 3, int'(random.range(0, ML_BLOCK_SAMPLES - 1))});
    run_latch(latches[$]);
    foreach (tracks[i]) begin
      l1c_latest_status(tracks[i].channel, record, found);
      if (moved_dumps[i] < 0 && found && record[LREC_STATUS_LSB+4+:2] != MOVE_NONE) moved_dumps[i] = 0;
      if (moved_dumps[i] >= 0) moved_dumps[i]++;
      if (moved_dumps[i] < L1cSideSettleDumps) done = 0;
    end
    if (done) break;
    run_for_ms(8.5);
  end
  foreach (tracks[i]) check(moved_dumps[i] >= 0, $sformatf(
        "channel %0d, started %.1f chip off, never moved", tracks[i].channel, L1cSideOffset[i]));
  l1c_stop(last_block);
  meas_reader.poll();
  meas_reader.running = 0;
  l1c_side_model_run(last_block, tracks);
  sky_split(dump_reader.records, dump_records, loop_records, symbol_records);
  void'(compare_dumps(dump_records, last_block));
  expect_no_loss();
  sky_compare_channel_records("loop status", loop_records, loop_expected_records, 1, compared);
  check(compared != 0, "no loop status record compared with the model");

  // MOVES, RATE INTEGRALS AND CODE ERRORS
  foreach (tracks[i]) begin
    int c = tracks[i].channel;
    bit [1:0] wanted = L1cSideOffset[i] > 0.0 ? MOVE_BACK : MOVE_AHEAD;
    int unsigned pairs = 0, across = 0;
    real worst = 0.0;
    int count = l1c_code_errors[c].size();
    check_equal($sformatf("moves of channel %0d", c), l1c_moves[c].size(), 1);
    if (l1c_moves[c].size() != 0)
      check_equal($sformatf("direction of the move of channel %0d", c), l1c_moves[c][0].move, wanted);
    for (int k = 1; k < latches.size(); k++) begin
      longint unsigned first, second, integral = 0;
      if (longint'(latches[k].block) > last_block) break;
      if (!found_capture(meas_reader.records, latches[k-1], c, first) ||
          !found_capture(meas_reader.records, latches[k], c, second))
        continue;
      for (longint unsigned b = latches[k-1].block; b <= latches[k].block; b++) begin
        longint unsigned samples = b == latches[k].block ? longint'(latches[k].position) :
            ML_BLOCK_SAMPLES;
        if (b == latches[k-1].block) samples -= longint'(latches[k-1].position);
        integral += samples * longint'(l1c_rate_used(c, b));
      end
      check_equal($sformatf("channel %0d code phase from latch %0d to %0d against the rate integral",
                            c, k - 1, k), second - first, integral);
      pairs++;
      if (l1c_moves[c].size() != 0 && l1c_moves[c][0].effective >= latches[k-1].block &&
          l1c_moves[c][0].effective <= latches[k].block) begin
        across++;
        $display("l1c side peak: channel %0d, latches around the move %.6f chips apart, rate integral %.6f chips",
                 c, real'(second - first) / LOOP_TWO_32, real'(integral) / LOOP_TWO_32);
      end
    end
    check(pairs >= 5 && across == 1, $sformatf(
          "channel %0d: %0d latch pairs, %0d across the move", c, pairs, across));
    for (int k = count - 5 * 400; k < count; k++)
    if (k >= 0 && loop_abs(l1c_code_errors[c][k]) > worst) worst = loop_abs(l1c_code_errors[c][k]);
    check(worst < L1cSideCodeLimit, $sformatf(
          "channel %0d: code error %.4f chip over the last 50 ms, limit %.2f", c, worst,
          L1cSideCodeLimit));
    $display("l1c side peak: channel %0d started %.1f chip off, moved %s at block %0d, worst code error %.4f chip over the last 50 ms (limit %.2f), %0d latch pairs equal to the rate integral",
             c, L1cSideOffset[i], wanted == MOVE_BACK ? "back" : "ahead",
             l1c_moves[c].size() != 0 ? l1c_moves[c][0].effective : 0, worst, L1cSideCodeLimit, pairs);
  end
endtask

task automatic run_l1c_tests(string name, int seed, output bit found);
  found = 1;
  case (name)
    "l1c_generator": test_l1c_generator(seed);
    "l1c_sky": test_l1c_sky(seed);
    "l1c_tmboc": test_l1c_tmboc(seed);
    "l1c_corners": test_l1c_corners(seed);
    "l1c_switch": test_l1c_switch(seed);
    "l1c_handover": test_l1c_handover(seed);
    "l1c_side_peak": test_l1c_side_peak(seed);
    default: found = 0;
  endcase
endtask
