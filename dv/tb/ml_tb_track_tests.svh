// TRAFFIC HELPERS
ml_ring_reader dump_reader;

task automatic commit_profiles(bit dc_enable = 1);
  ml_profile_commit_t entry;
  bit [31:0] block;
  for (int kind = 0; kind < ML_PROFILES; kind++) begin
    ml_profile profile = new(ml_kind_e'(kind));
    firmware.program_profile(kind, profile);
    for (int index = 0; index < PROF_USED_REGS; index++)
    entry.registers[kind][index] = profile.register_value(index);
  end
  for (int band = 0; band < ML_BANDS; band++) begin
    firmware.write(REG_FE_BASE + 16'(FE_BAND_STRIDE * band) + REG_FE_CTRL_OFFSET,
                   32'(dc_enable) << FE_DC_ENABLE_BIT | 32'(FE_DC_SHIFT_RESET) << FE_DC_SHIFT_LSB);
    firmware.write(REG_FE_BASE + 16'(FE_BAND_STRIDE * band) + REG_FE_GAIN_OFFSET, FE_GAIN_RESET);
  end
  firmware.commit(block);
  entry.boundary = block;
  profile_commits.push_back(entry);
  for (int band = 0; band < ML_BANDS; band++)
    fe_commits.push_back('{block, band, dc_enable, 4'(FE_DC_SHIFT_RESET), 8'(FE_GAIN_RESET)});
endtask

// Starts model, ring and reader once the stream runs
task automatic start_traffic(int unsigned ring_size, bit dc_enable = 1);
  bit [31:0] start;
  firmware.read(REG_FE_START, start);
  model_reset(combined_rises.size() - 1, start);
  commit_profiles(dc_enable);
  dump_reader = new(firmware, memory, ML_RING_DUMP);
  dump_reader.configure(32'h1000_0000, ring_size, ring_size / 2);
  fork
    dump_reader.run();
  join_none
endtask

function automatic ml_kind_e random_kind(int band, ml_random random);
  case (band)
    ML_BAND_L1: return KIND_CA;
    ML_BAND_L2: return ml_kind_e'(random.range(0, 2));
    default: return KIND_L5;
  endcase
endfunction

function automatic int random_dump_period(ml_kind_e kind, ml_random random, bit short_only);
  int legal_l2c[6] = '{1, 2, 4, 5, 10, 20};
  if (kind == KIND_L2C || kind == KIND_DETECT) return legal_l2c[random.range(0, short_only?3 : 5)];
  return int'(random.range(1, short_only ? 4 : 20));
endfunction

// Adds the satellite a channel tracks to the RF and starts the channel on it
task automatic start_sky_channel(int band, int channel, ml_kind_e kind, int prn, int dump_ms,
                                 ml_random random, bit [15:0] start_block, int carrier_band = -1,
                                 bit dither = 1);
  ml_satellite satellite;
  ml_kind_e signal = kind == KIND_DETECT ? (random.chance(50) ? KIND_L2C : KIND_CA) : kind;
  real doppler = (real'(random.range(0, 8000)) - 4000.0);
  bit [26:0] init_state[ML_LFSRS];
  bit [31:0] corr[4];
  bit [31:0] cfg;
  bit pilot_allowed = kind != KIND_CA;
  if (carrier_band < 0) carrier_band = band;

  satellite = new(signal, prn, carrier_band, random.next());
  satellite.doppler = doppler;
  satellite.doppler_rate = real'(random.range(0, 2000)) - 1000.0;
  satellite.doppler_jerk = real'(random.range(0, 200)) - 100.0;
  if (random.chance(20)) begin
    satellite.doppler = 20.0;  // crosses zero early in the run
    satellite.doppler_rate = -4000.0;
  end
  satellite.amplitude = 0.5 + real'(random.range(0, 100)) / 100.0;
  satellite.carrier_cycles = random.uniform();
  satellite.delay_chips(random.range(0, 3000));
  rf.add(band, satellite);

  satellite_init(kind, prn, init_state);
  cfg = cfg_lane(kind, dump_ms, dither ? random.range(0, 8) : 0, random.range(0, 255), 1);
  for (int k = 0; k < 4; k++)
    corr[k] = {
      corr_field(
          int'(random.range(0, 1024)) - 512, pilot_allowed && random.chance(50), random.chance(30)
      ),
      corr_field(
          int'(random.range(0, 1024)) - 512, pilot_allowed && random.chance(50), random.chance(30)
      )
    };
  firmware.setup_channel(band, channel, cfg, corr, init_state, carrier_rate_word(doppler),
                         code_rate_word(kind, carrier_band, doppler), random.next(), random.next(),
                         random.next(), random.range(0, 20000), start_block);
endtask

task automatic stop_traffic_and_compare(output longint unsigned last_block);
  bit [31:0] block;
  firmware.read(REG_BLOCK, block);
  last_block = longint'(block) - 2;
  firmware.wait_cycles(3 * ML_BLOCK_CYCLES);
  dump_reader.poll();
  dump_reader.running = 0;
  model_run(last_block);
  void'(compare_dumps(dump_reader.records, last_block));
endtask

task automatic expect_no_loss();
  for (int band = 0; band < ML_BANDS; band++)
    firmware.expect_read(REG_OVERRUNS + 16'(4 * band), 0, "OVERRUNS");
  firmware.expect_read(REG_DUMP_DROPS, 0, "DUMP_DROPS");
  firmware.expect_read(ring_address(ML_RING_DUMP, RING_DROPS_OFFSET), 0, "R_DROPS");
  firmware.expect_read(REG_FE_GAPS, 0, "FE_GAPS");
  firmware.expect_read(REG_FE_SLIPS, 0, "FE_SLIPS");
endtask

task automatic run_for_ms(real milliseconds);
  firmware.wait_cycles(int'(milliseconds * 531960.0));
endtask

// FULL SKY, HOST UPDATES
ml_kind_e channel_kind[ML_BANDS][ML_CHANNELS];

int bands_started;

task automatic start_band(int band, ml_random random, bit short_periods);
  for (int channel = 0; channel < ML_CHANNELS; channel++) begin
    bit [31:0] now;
    channel_kind[band][channel] = random_kind(band, random);
    firmware.read(REG_BLOCK, now);
    start_sky_channel(band, channel, channel_kind[band][channel], channel + 1, random_dump_period(
                      channel_kind[band][channel], random, short_periods), random, 16'(now + 3));
  end
  bands_started++;
endtask

task automatic test_full_sky_host(int seed);
  ml_random random = new(64'(seed));
  ml_random band_random[ML_BANDS];
  int run_ms = 4;
  bit [31:0] block;
  longint unsigned last_block;
  void'($value$plusargs("run_ms=%d", run_ms));
  rf = new(64'(seed) + 11);
  bring_up(seed);
  start_traffic(512);

  bands_started = 0;
  for (int band = 0; band < ML_BANDS; band++) begin
    automatic int b = band;
    band_random[b] = new(64'(seed) * 7 + 64'(b));
    fork
      start_band(b, band_random[b], run_ms < 10);
    join_none
  end
  wait (bands_started == ML_BANDS);
  firmware.read(REG_BLOCK, block);
  $display("full sky host: 72 channels started by block %0d", block);

  // NCO UPDATES AHEAD OF THEIR BLOCK, ONE FRONT-END COMMIT
  for (int step = 0; step < run_ms; step++) begin
    if (step == run_ms / 2) begin
      bit [31:0] boundary;
      bit [7:0] gain[ML_BANDS];
      bit [3:0] shift[ML_BANDS];
      for (int band = 0; band < ML_BANDS; band++) begin
        gain[band]  = 8'(random.range(32, 160));
        shift[band] = 4'(random.range(6, 14));
        firmware.write(REG_FE_BASE + 16'(FE_BAND_STRIDE * band) + REG_FE_CTRL_OFFSET,
                       32'(1) << FE_DC_ENABLE_BIT | 32'(shift[band]) << FE_DC_SHIFT_LSB);
        firmware.write(REG_FE_BASE + 16'(FE_BAND_STRIDE * band) + REG_FE_GAIN_OFFSET, gain[band]);
      end
      firmware.commit(boundary);
      for (int band = 0; band < ML_BANDS; band++)
      fe_commits.push_back('{boundary, band, 1'b1, shift[band], gain[band]});
      $display("full sky host: front-end settings committed at block %0d", boundary);
    end
    for (int k = 0; k < 6; k++) begin
      int band = random.range(0, ML_BANDS - 1);
      int channel = random.range(0, ML_CHANNELS - 1);
      ml_kind_e kind = channel_kind[band][channel];
      bit [31:0] now;
      real doppler = real'(random.range(0, 8000)) - 4000.0;
      firmware.read(REG_BLOCK, now);
      firmware.nco(band, channel, carrier_rate_word(doppler), code_rate_word(kind, band, doppler),
                   16'(now + 3));
    end
    run_for_ms(1.0);
  end

  stop_traffic_and_compare(last_block);
  expect_no_loss();
  $display("full sky host: %0d ms of traffic, blocks up to %0d compared", run_ms, last_block);
endtask

// BAND ALIGNMENT
task automatic compare_bands(bit [511:0] records[$], longint unsigned last_block);
  bit [511:0] by_key[bit [63:0]];
  int unsigned matched = 0;
  foreach (records[k]) begin
    bit [511:0] record = records[k];
    bit [ 63:0] key;
    record[REC_BAND_LSB+:ML_BAND_BITS] = 0;
    key = dump_key(record);
    key[63:62] = records[k][REC_BAND_LSB+:ML_BAND_BITS];
    by_key[key] = record;
  end
  foreach (by_key[key]) begin
    if (key[63:62] != 0 || by_key[key][DUMP_BLOCK_LSB+:16] > 16'(last_block)) continue;
    for (int band = 1; band < ML_BANDS; band++) begin
      bit [63:0] other = {2'(band), key[61:0]};
      if (!by_key.exists(other)) begin
        fail($sformatf("band %0d lacks the dump of band 0 with key %0h", band, key));
        continue;
      end
      matched++;
      if (by_key[other] != by_key[key]) begin
        fail($sformatf("band %0d dump differs from band 0, key %0h", band, key));
        $display("  band 0 %0128h", by_key[key]);
        $display("  band %0d %0128h", band, by_key[other]);
      end
    end
  end
  check(matched != 0, "no dump compared across bands");
  $display("band alignment: %0d dump pairs compared", matched);
endtask

task automatic test_band_alignment(int seed);
  ml_random random = new(64'(seed));
  bit [31:0] now, restarts;
  longint unsigned last_block;
  rf = new(64'(seed) + 17);
  rf.identical_bands = 1;
  bring_up(seed);
  start_traffic(256, 0);

  // Each band's channel c tracks the same C/A satellite with the same settings.
  for (int channel = 0; channel < 6; channel++) begin
    longint unsigned satellite_seed = random.next();
    int dump_ms = random.range(1, 3);
    firmware.read(REG_BLOCK, now);
    for (int band = 0; band < ML_BANDS; band++) begin
      ml_random copy = new(satellite_seed);
      start_sky_channel(band, channel, KIND_CA, channel + 1, dump_ms, copy, 16'(now + 10), 0, 0);
      if (band > 0) void'(rf.satellites[band].pop_back());
    end
  end
  run_for_ms(1.5);

  // SAMPLE-DOMAIN RESET
  assert_sample_reset();
  repeat (40 * ML_SLOT_CYCLES) @(negedge clk_core);
  release_sample_reset();
  wait_stream_running();
  firmware.expect_read(REG_FE_RESTARTS, 2, "FE_RESTARTS after a sample reset");
  run_for_ms(1.5);

  stop_traffic_and_compare_after_sample_reset(last_block);
  compare_bands(dump_reader.records, last_block);
endtask

// The gap count of the dumps that span a sample-domain reset gives the last slot read
// before the flush; with DC removal off nothing else depends on it.
task automatic add_restart_segment(bit [511:0] records[$], longint unsigned new_start,
                                   int unsigned rise_index);
  int unsigned gaps[bit [15:0]];
  int unsigned most = 0;
  longint unsigned first_gap;
  foreach (records[k]) begin
    bit [15:0] who = {
      records[k][REC_BAND_LSB+:ML_BAND_BITS], records[k][REC_CHANNEL_LSB+:ML_CHANNEL_BITS]
    };
    int unsigned count = records[k][DUMP_GAP_LSB+:ML_COUNT_SAT_BITS];
    if (count == 0) continue;
    if (!gaps.exists(who)) gaps[who] = 0;
    gaps[who] += count;
  end
  foreach (gaps[who]) if (gaps[who] > most) most = gaps[who];
  check(most != 0, "no dump reports the gap of the sample-domain reset");
  first_gap = 2 * ((new_start - 1) / 2 + 1 - most);
  $display("sample reset: %0d gap tracking samples, input slots %0d to %0d", most, first_gap,
           new_start - 1);
  segments.push_back('{first_gap, new_start, rise_index});
endtask

task automatic stop_traffic_and_compare_after_sample_reset(output longint unsigned last_block);
  bit [31:0] block, start;
  firmware.read(REG_BLOCK, block);
  firmware.read(REG_FE_START, start);
  last_block = longint'(block) - 2;
  firmware.wait_cycles(3 * ML_BLOCK_CYCLES);
  dump_reader.poll();
  dump_reader.running = 0;
  add_restart_segment(dump_reader.records, start, combined_rises.size() - 1);
  model_run(last_block);
  void'(compare_dumps(dump_reader.records, last_block));
endtask

// RESET OF THE SAMPLE DOMAIN ALONE
task automatic test_reset_sample(int seed);
  ml_random random = new(64'(seed));
  bit [31:0] now, before_block, after_block, first_start, start, value;
  bit [1:0] response;
  longint unsigned last_block, core_cycles;
  rf = new(64'(seed) + 23);
  bring_up(seed);
  firmware.read(REG_FE_START, first_start);
  start_traffic(256, 0);
  for (int channel = 0; channel < 4; channel++)
    for (int band = 0; band < ML_BANDS; band++) begin
      ml_kind_e kind = random_kind(band, random);
      firmware.read(REG_BLOCK, now);
      start_sky_channel(band, channel, kind, channel + 5, random_dump_period(kind, random, 1),
                        random, 16'(now + 3));
    end
  run_for_ms(1.2);

  // RESET IN MID-TRAFFIC
  firmware.read(REG_BLOCK, before_block);
  core_cycles = memory.cycle;
  assert_sample_reset();
  axil.read(REG_ID, value, response);
  check(response == ML_AXI_RESP_OKAY && value == ML_ID_VALUE, "ID read during a sample reset");
  repeat (random.range(1100, 1600) * ML_SLOT_CYCLES) @(negedge clk_core);
  firmware.expect_read(REG_FE_RESTARTS, 1, "FE_RESTARTS during a sample reset");
  firmware.read(REG_STATUS, value);
  check(!value[STATUS_RUNNING_BIT], "stream still running during a sample reset");
  release_sample_reset();
  axil.read(REG_VERSION, value, response);
  check(response == ML_AXI_RESP_OKAY && value == ML_VERSION_VALUE,
        "VERSION read in the first cycle after a sample reset");
  wait_stream_running();
  firmware.read(REG_BLOCK, after_block);
  begin
    longint elapsed_blocks = longint'(memory.cycle - core_cycles) / ML_BLOCK_CYCLES;
    longint counted = longint'(after_block) - longint'(before_block);
    check(counted >= elapsed_blocks - 1 && counted <= elapsed_blocks + 1, $sformatf(
          "BLOCK went from %0d to %0d in %0d core cycles",
          before_block,
          after_block,
          memory.cycle - core_cycles
          ));
    check(elapsed_blocks >= 1, "sample reset did not span a block boundary");
  end
  firmware.expect_read(REG_FE_RESTARTS, 2, "FE_RESTARTS after a sample reset");
  firmware.read(REG_FE_START, start);
  check(start > first_start, $sformatf(
        "FE_START %0d not after the first start %0d", start, first_start));
  for (int band = 0; band < ML_BANDS; band++)
    for (int channel = 0; channel < 4; channel++) begin
      firmware.channel_status(band, channel, value);
      check_equal("channel state after a sample reset", value[CHST_STATE_LSB+:RUN_STATE_BITS],
                  RUN_ACTIVE);
    end
  firmware.read(REG_FE_GAPS, value);
  $display("sample reset: FE_GAPS %0d, FE_START %0d", value, start);
  firmware.expect_read(REG_FE_SLIPS, 0, "FE_SLIPS");
  run_for_ms(2.0);
  stop_traffic_and_compare_after_sample_reset(last_block);
  for (int band = 0; band < ML_BANDS; band++)
    firmware.expect_read(REG_OVERRUNS + 16'(4 * band), 0, "OVERRUNS");
endtask

// RESET OF THE CORE ALONE
task automatic test_reset_core(int seed);
  ml_random random = new(64'(seed));
  bit [31:0] now, value, start;
  bit [1:0] response;
  longint unsigned last_block;
  rf = new(64'(seed) + 29);
  bring_up(seed);
  start_traffic(64);
  for (int band = 0; band < ML_BANDS; band++)
    for (int channel = 0; channel < 3; channel++) begin
      ml_kind_e kind = random_kind(band, random);
      firmware.read(REG_BLOCK, now);
      start_sky_channel(band, channel, kind, channel + 9, random_dump_period(kind, random, 1),
                        random, 16'(now + 3));
    end
  run_for_ms(1.5);
  dump_reader.running = 0;
  firmware.wait_cycles(2 * dump_reader.poll_cycles);
  check(dump_reader.records_read != 0, "no dump before the core reset");

  // RESET WHILE DUMPS ARE IN FLIGHT
  firmware.write(REG_IRQ_ENABLE, 32'h3FFFF);
  memory.aw_ready_percent = 20;
  for (int cycle = 0; cycle < 2000000 && axi_if.awvalid !== 1'b1 && axi_if.wvalid !== 1'b1; cycle++)
    @(negedge clk_core);
  check(axi_if.awvalid === 1'b1 || axi_if.wvalid === 1'b1, "no dump in flight to reset");
  assert_core_reset();
  repeat (random.range(5, 300)) @(negedge clk_core);
  release_core_reset();
  axil.read(REG_ID, value, response);
  check(response == ML_AXI_RESP_OKAY && value == ML_ID_VALUE,
        "ID read presented in the first cycle after a core reset");
  memory.aw_ready_percent = 60;

  // EVERYTHING TAKES ITS RESET VALUE
  firmware.expect_read(REG_IRQ_ENABLE, 0, "IRQ_ENABLE after a core reset");
  firmware.expect_read(REG_IRQ_STATUS, 0, "IRQ_STATUS after a core reset");
  firmware.expect_read(ring_address(ML_RING_DUMP, RING_CTRL_OFFSET), 0,
                       "R_CTRL after a core reset");
  firmware.expect_read(ring_address(ML_RING_DUMP, RING_WRITE_OFFSET), 0,
                       "R_WRITE after a core reset");
  firmware.expect_read(ring_address(ML_RING_DUMP, RING_READ_OFFSET), 0,
                       "R_READ after a core reset");
  firmware.expect_read(ring_address(ML_RING_DUMP, RING_ADDR_OFFSET), 0,
                       "R_ADDR after a core reset");
  firmware.expect_read(REG_PROFILE_BASE, 0, "profile after a core reset");
  firmware.expect_read(REG_CMD_STATUS, 0, "CMD_STATUS after a core reset");
  for (int band = 0; band < ML_BANDS; band++)
    for (int channel = 0; channel < 3; channel++)
      firmware.expect_read(channel_address(band, channel, CH_STATUS_OFFSET), 0,
                           "CH_STATUS after a core reset");
  wait_stream_running();
  firmware.expect_read(REG_FE_RESTARTS, 1, "FE_RESTARTS after a core reset");
  firmware.read(REG_BLOCK, value);
  check(value < 4, $sformatf("BLOCK %0d soon after a core reset", value));
  firmware.read(REG_FE_START, start);
  check(start < 64, $sformatf("FE_START %0d after a core reset", start));

  // START FROM UNKNOWN SRAM
  memory.reset_state();
  start_traffic(64);
  for (int band = 0; band < ML_BANDS; band++)
    for (int channel = 0; channel < 3; channel++) begin
      ml_kind_e kind = random_kind(band, random);
      firmware.read(REG_BLOCK, now);
      start_sky_channel(band, 2 * channel + 1, kind, channel + 12, random_dump_period(
                        kind, random, 1), random, 16'(now + 3));
    end
  run_for_ms(2.5);
  stop_traffic_and_compare(last_block);
  expect_no_loss();
endtask

// RINGS
// Dumps of a channel carry epochs 1, 2, 3 after the started one, so gaps in the sequence are
// the records the ring or the intake dropped.
function automatic int unsigned missing_dumps(bit [511:0] records[$]);
  int unsigned highest[bit [15:0]];
  int unsigned received[bit [15:0]];
  int unsigned missing = 0;
  foreach (records[k]) begin
    bit [15:0] who = {
      records[k][REC_GENERATION_LSB+:ML_GENERATION_BITS],
      records[k][REC_BAND_LSB+:ML_BAND_BITS],
      records[k][REC_CHANNEL_LSB+:ML_CHANNEL_BITS]
    };
    int unsigned epoch = records[k][DUMP_STARTED_BIT] ? 0 : records[k][DUMP_EPOCH_LSB+:16];
    if (!received.exists(who)) begin
      received[who] = 0;
      highest[who]  = 0;
    end
    received[who]++;
    if (epoch > highest[who]) highest[who] = epoch;
  end
  foreach (received[who]) missing += highest[who] + 1 - received[who];
  return missing;
endfunction

task automatic ring_register(int ring, bit [15:0] offset, output bit [31:0] value);
  firmware.read(ring_address(ring, offset), value);
endtask

task automatic wait_ring_level(int level, int unsigned timeout_ms);
  bit [31:0] write_index;
  int unsigned waited = 0;
  do begin
    firmware.wait_cycles(2000);
    waited += 2000;
    ring_register(ML_RING_DUMP, RING_WRITE_OFFSET, write_index);
  end while ((write_index + dump_reader.size - dump_reader.read_index) % dump_reader.size < level &&
             waited < timeout_ms * 531960);
endtask

task automatic test_host_rings(int seed);
  ml_random random = new(64'(seed));
  bit [31:0] now, value, drops_full, drops, write_index, status, dump_drops;
  bit [1:0] response;
  longint unsigned last_block;
  int unsigned errors_injected = 0;
  rf = new(64'(seed) + 31);
  bring_up(seed);
  start_traffic(8);
  dump_reader.paused = 1;
  firmware.write(REG_IRQ_ENABLE, 32'h3FFFF);
  clear_irq(32'hFFFF_FFFF);
  for (int channel = 0; channel < 3; channel++)
    for (int band = 0; band < ML_BANDS; band++) begin
      ml_kind_e kind = band == ML_BAND_L2 ? KIND_DETECT : random_kind(band, random);
      firmware.read(REG_BLOCK, now);
      start_sky_channel(band, channel, kind, channel + 2, 1, random, 16'(now + 3));
    end

  // RING FULL
  wait_ring_level(7, 3);
  for (int wait_step = 0; wait_step < 50; wait_step++) begin
    firmware.wait_cycles(20000);
    ring_register(ML_RING_DUMP, RING_DROPS_OFFSET, drops_full);
    if (drops_full != 0) break;
  end
  firmware.wait_cycles(20000);
  dump_reader.poll();
  ring_register(ML_RING_DUMP, RING_WRITE_OFFSET, write_index);
  check_equal("R_WRITE of a full ring", write_index, 7);
  ring_register(ML_RING_DUMP, RING_DROPS_OFFSET, drops_full);
  check(drops_full != 0, "full ring dropped nothing");
  expect_irq_bit(IRQ_RING_DROP_LSB + ML_RING_DUMP, 1, "ring drop");
  expect_irq_bit(IRQ_RING_MARK_LSB + ML_RING_DUMP, 1, "watermark");
  check(irq === 1'b1, "irq low with enabled ring events");
  clear_irq(32'(1) << (IRQ_RING_DROP_LSB + ML_RING_DUMP) | 32'(1) << IRQ_RING_MARK_LSB);

  // REGISTERS LOCKED WHILE ENABLED
  expect_response(1, ring_address(ML_RING_DUMP, RING_ADDR_OFFSET), ML_AXI_RESP_SLVERR,
                  32'h2000_0000);
  expect_response(1, ring_address(ML_RING_DUMP, RING_SIZE_OFFSET), ML_AXI_RESP_SLVERR, 32'd64);
  firmware.expect_read(ring_address(ML_RING_DUMP, RING_ADDR_OFFSET), 32'h1000_0000, "R_ADDR kept");
  firmware.expect_read(ring_address(ML_RING_DUMP, RING_SIZE_OFFSET), 8, "R_SIZE kept");
  expect_response(1, ring_address(ML_RING_DUMP, RING_READ_OFFSET), ML_AXI_RESP_SLVERR, 32'd8);
  firmware.expect_read(ring_address(ML_RING_DUMP, RING_READ_OFFSET), 0, "R_READ kept");
  firmware.write(ring_address(1, RING_SIZE_OFFSET), 1);
  expect_response(1, ring_address(1, RING_CTRL_OFFSET), ML_AXI_RESP_SLVERR, 32'd1);
  firmware.expect_read(ring_address(1, RING_CTRL_OFFSET), 0, "R_CTRL after a refused enable");

  // DRAIN AND WRAP
  dump_reader.paused = 0;
  firmware.wait_cycles(531960 * 3 / 2);
  check(dump_reader.records_read > dump_reader.size + 2, "ring did not wrap");
  ring_register(ML_RING_DUMP, RING_DROPS_OFFSET, drops);
  check(drops - drops_full < 3, $sformatf(
        "ring dropped %0d records while drained", drops - drops_full));

  // ERROR RESPONSE
  clear_irq(32'hFFFF_FFFF);
  memory.error_response = random.chance(50) ? ML_AXI_RESP_SLVERR : 2'b11;
  memory.error_burst = int'(memory.bursts_accepted) + 2;
  errors_injected++;
  do begin
    firmware.wait_cycles(5000);
    ring_register(ML_RING_DUMP, RING_STATUS_OFFSET, status);
  end while (!status[RING_HALTED_BIT] && memory.bursts_accepted < memory.error_burst + 20);
  check(status[RING_HALTED_BIT] && status[RING_ERROR_BIT], "ring not halted by an error response");
  check_equal("R_STATUS response", status[RING_RESP_LSB+:2], memory.error_response);
  expect_irq_bit(IRQ_RING_ERROR_LSB + ML_RING_DUMP, 1, "ring error");
  ring_register(ML_RING_DUMP, RING_WRITE_OFFSET, write_index);
  ring_register(ML_RING_DUMP, RING_DROPS_OFFSET, drops);
  firmware.wait_cycles(531960 / 2);
  firmware.expect_read(ring_address(ML_RING_DUMP, RING_WRITE_OFFSET), write_index,
                       "R_WRITE of a halted ring");
  ring_register(ML_RING_DUMP, RING_DROPS_OFFSET, value);
  check(value > drops, "halted ring counted no drops");
  firmware.write(ring_address(ML_RING_DUMP, RING_STATUS_OFFSET), 32'(1) << RING_ERROR_BIT);
  ring_register(ML_RING_DUMP, RING_STATUS_OFFSET, status);
  check(!status[RING_ERROR_BIT], "error bit not cleared by W1C");
  dump_reader.poll();

  // RESTART
  firmware.write(ring_address(ML_RING_DUMP, RING_CTRL_OFFSET), 0);
  firmware.write(ring_address(ML_RING_DUMP, RING_CTRL_OFFSET), 1);
  ring_register(ML_RING_DUMP, RING_STATUS_OFFSET, status);
  check(!status[RING_HALTED_BIT], "ring still halted after a restart");
  firmware.expect_read(ring_address(ML_RING_DUMP, RING_WRITE_OFFSET), dump_reader.read_index,
                       "R_WRITE after a restart");
  dump_reader.write_index = dump_reader.read_index;
  firmware.wait_cycles(531960);
  dump_reader.poll();

  // MEMORY BACK-PRESSURE
  memory.stall = 1;
  firmware.wait_cycles(531960);
  memory.stall = 0;
  firmware.read(REG_DUMP_DROPS, dump_drops);
  $display("rings: %0d dumps dropped at the intake while memory stalled", dump_drops);
  if (dump_drops != 0) expect_irq_bit(IRQ_DUMP_DROP_BIT, 1, "dump dropped at the intake");
  memory.aw_ready_percent = 15;
  memory.w_ready_percent  = 15;
  memory.b_valid_percent  = 15;
  firmware.wait_cycles(531960 / 2);
  memory.aw_ready_percent = 60;
  memory.w_ready_percent  = 60;
  memory.b_valid_percent  = 60;
  firmware.wait_cycles(531960 / 2);

  // ACCOUNTING AND CONTENTS
  dump_reader.poll();
  firmware.read(REG_BLOCK, now);
  last_block = longint'(now) - 2;
  firmware.wait_cycles(3 * ML_BLOCK_CYCLES);
  dump_reader.poll();
  dump_reader.running = 0;
  ring_register(ML_RING_DUMP, RING_DROPS_OFFSET, drops);
  firmware.read(REG_DUMP_DROPS, dump_drops);
  begin
    int unsigned missing = missing_dumps(dump_reader.records);
    $display("rings: %0d records read, %0d missing, R_DROPS %0d, DUMP_DROPS %0d, %0d bursts",
             dump_reader.records_read, missing, drops, dump_drops, memory.bursts_accepted);
    check(missing == drops + dump_drops + errors_injected, $sformatf(
          "%0d dumps missing, %0d counted as dropped, %0d failed",
          missing,
          drops + dump_drops,
          errors_injected
          ));
  end
  model_run(last_block);
  loose_windows.push_back('{0, 0, 0, 1 << 20});
  for (int band = 0; band < ML_BANDS; band++)
    for (int channel = 0; channel < 3; channel++)
      loose_windows.push_back('{band, channel, 0, 1 << 20});
  void'(compare_dumps(dump_reader.records, last_block));
  check_irq_line("end of ring test");
endtask

// COMMANDS
task automatic test_commands(int seed);
  ml_random random = new(64'(seed));
  bit [31:0] now, value, status, rejects_before, rejects;
  bit [31:0] lanes_parked[CTX_LANES], lanes_slewed[CTX_LANES];
  bit [26:0] init_state[ML_LFSRS];
  bit [31:0] corr[4] = '{0, 0, 0, 0};
  longint unsigned last_block;
  int band, channel;
  rf = new(64'(seed) + 37);
  bring_up(seed);
  start_traffic(128);
  firmware.write(REG_IRQ_ENABLE, 0);
  clear_irq(32'hFFFF_FFFF);

  // ILLEGAL COMMANDS
  band = ML_BAND_L2;
  channel = 3;
  firmware.read(REG_CMD_REJECTS + 16'(4 * band), rejects_before);
  firmware.park(band, channel, CMD_BAD_STATE);
  firmware.disable_channel(band, channel, CMD_BAD_STATE);
  firmware.init(band, channel, 0, 0, 0, CMD_BAD_STATE);
  firmware.slew(band, channel, 10, CMD_BAD_STATE);
  firmware.start(band, channel, 0, CMD_BAD_STATE);
  firmware.nco(band, channel, 0, 0, 0, CMD_BAD_STATE);
  firmware.enable(band, channel);
  firmware.enable(band, channel, CMD_BAD_STATE);
  firmware.lane_write(band, channel, CTX_LANE_CFG, cfg_lane(KIND_L2C, 20, 0, 0, 0) | 32'h0010_0000,
                      CMD_BAD_VALUE);
  firmware.lane_write(band, channel, CTX_LANE_CFG, cfg_lane(KIND_L2C, 3, 0, 0, 0), CMD_BAD_VALUE);
  firmware.lane_write(band, channel, CTX_LANE_CFG, cfg_lane(KIND_L2C, 0, 0, 0, 0), CMD_BAD_VALUE);
  firmware.lane_write(band, channel, CTX_LANE_CFG, cfg_lane(KIND_CA, 21, 0, 0, 0), CMD_BAD_VALUE);
  firmware.lane_write(band, channel, CTX_LANE_CFG, cfg_lane(KIND_CA, 7, 9, 0, 0), CMD_BAD_VALUE);
  firmware.lane_write(band, channel, 5, {corr_field(0, 0, 0), corr_field(513, 0, 0)},
                      CMD_BAD_VALUE);
  firmware.lane_write(band, channel, 6, {corr_field(-513, 0, 0), corr_field(0, 0, 0)},
                      CMD_BAD_VALUE);
  firmware.lane_write(band, channel, 7, 32'h0000_2000, CMD_BAD_VALUE);
  firmware.lane_write(band, channel, 4, 32'h8000_0000, CMD_BAD_VALUE);
  firmware.lane_write(band, channel, CTX_LANE_INIT1, 32'h0800_0000, CMD_BAD_VALUE);
  firmware.lane_write(band, channel, CTX_LANE_START, 5, CMD_BAD_VALUE);
  firmware.lane_write(band, channel, CTX_LANE_PEND_CARRIER, 5, CMD_BAD_VALUE);
  firmware.lane_write(band, channel, CTX_LANE_PEND_CODE, 5, CMD_BAD_VALUE);
  firmware.lane_write(band, channel, CTX_LANE_PEND_BLOCK, 5, CMD_BAD_VALUE);
  firmware.lane_write(band, channel, CTX_LANE_CFG, cfg_lane(KIND_L2C, 10, 2, 30, 1));
  firmware.slew(band, channel, 32'h0100_0000, CMD_BAD_VALUE);
  firmware.run(band, channel, CH_CL_PHASE_OFFSET, 32'h0003_004B, CMD_CL_PHASE, CMD_BAD_VALUE);
  firmware.read(REG_CMD_REJECTS + 16'(4 * band), rejects);
  check_equal("CMD_REJECTS after illegal commands", rejects - rejects_before, 23);
  expect_irq_bit(IRQ_REJECT_LSB + band, 1, "rejected command");

  // SLEW ENGINE BUSY, DISABLE WHILE SLEWING
  satellite_init(KIND_L2C, 7, init_state);
  firmware.lane_write(band, channel, CTX_LANE_INIT0, 32'(init_state[0]));
  firmware.lane_write(band, channel, CTX_LANE_INIT1, 32'(init_state[1]));
  firmware.init(band, channel, 0, 0, 0);
  firmware.wait_state(band, channel, RUN_PARKED);
  firmware.enable(band, 4);
  firmware.lane_write(band, 4, CTX_LANE_CFG, cfg_lane(KIND_L2C, 20, 0, 0, 0));
  firmware.slew(band, channel, 1000000);
  firmware.channel_status(band, channel, status);
  check_equal("state during a long slew", status[CHST_STATE_LSB+:RUN_STATE_BITS], RUN_SLEWING);
  firmware.init(band, 4, 0, 0, 0, CMD_BUSY);
  firmware.slew(band, 4, 8, CMD_BUSY);
  firmware.start(band, channel, 0, CMD_BAD_STATE);
  firmware.disable_channel(band, channel);
  firmware.channel_status(band, channel, status);
  check(status[CHST_DISABLE_PENDING_BIT], "disable pending bit not set while slewing");
  firmware.wait_state(band, channel, RUN_DISABLED, 400000);
  firmware.channel_status(band, channel, status);
  check_equal("generation after enable and pending disable", status[CHST_GENERATION_LSB+:4], 2);
  check(!status[CHST_DISABLE_PENDING_BIT], "disable pending bit still set");

  // LATE AND REPLACED NCO UPDATES
  firmware.read(REG_BLOCK, now);
  start_sky_channel(ML_BAND_L1, 0, KIND_CA, 3, 1, random, 16'(now + 8));
  firmware.read(REG_BLOCK, now);
  firmware.nco(ML_BAND_L1, 0, carrier_rate_word(1000.0), code_rate_word(KIND_CA, 0, 1000.0),
               16'(now - 20));
  firmware.channel_status(ML_BAND_L1, 0, status);
  check(status[CHST_PENDING_BIT], "NCO pending bit not set");
  firmware.nco(ML_BAND_L1, 0, carrier_rate_word(1200.0), code_rate_word(KIND_CA, 0, 1200.0),
               16'(now - 19));
  start_sky_channel(ML_BAND_L5, 1, KIND_L5, 4, 2, random, 16'(now + 9));
  firmware.nco(ML_BAND_L5, 1, carrier_rate_word(-700.0), code_rate_word(KIND_L5, 2, -700.0),
               16'(now + 9));
  start_sky_channel(ML_BAND_L5, 5, KIND_L5, 6, 1, random, 16'(now + 10));
  start_sky_channel(ML_BAND_L2, 6, KIND_L2C, 8, 1, random, 16'(now + 10));
  run_for_ms(1.5);

  // PARK IN MID-SLOT, SLEW PAST THE START BLOCK, START
  band = ML_BAND_L5;
  channel = 5;
  begin
    bit parking_seen = 0;
    for (int attempt = 0; attempt < 6 && !parking_seen; attempt++) begin
      bit [31:0] block_seen;
      firmware.read(REG_BLOCK, block_seen);
      do firmware.read(REG_BLOCK, now); while (now == block_seen);
      firmware.wait_cycles(560 + 60 * attempt);
      firmware.park(band, channel);
      firmware.channel_status(band, channel, status);
      parking_seen = status[CHST_STATE_LSB+:RUN_STATE_BITS] == RUN_PARKING;
      firmware.wait_state(band, channel, RUN_PARKED);
      loose_windows.push_back('{band, channel, now - 2, now + 2});
      if (!parking_seen && attempt < 5) begin
        firmware.read(REG_BLOCK, now);
        firmware.start(band, channel, 16'(now + 2));
        firmware.wait_state(band, channel, RUN_ACTIVE);
      end
    end
    check(parking_seen, "park never met the channel inside its slot");
  end
  override_index.push_back(firmware.command_log.size());
  for (int lane = 0; lane < CTX_LANES; lane++)
    firmware.lane_read(band, channel, lane, lanes_parked[lane]);
  override_lanes.push_back(lanes_parked);
  override_band.push_back(band);
  override_channel.push_back(channel);
  firmware.read(REG_BLOCK, now);
  firmware.slew(band, channel, 300000);
  firmware.wait_state(band, channel, RUN_PARKED, 400000);
  for (int lane = 0; lane < CTX_LANES; lane++)
    firmware.lane_read(band, channel, lane, lanes_slewed[lane]);
  check_equal("chip count after park and slew", lanes_slewed[15], lanes_parked[15] + 300000);
  begin
    ml_model_pkg::ml_ctx context_model = new();
    ml_model_pkg::ml_profile profile = new();
    bit [31:0] registers[PROF_USED_REGS];
    ml_profile own = new(KIND_L5);
    for (int index = 0; index < PROF_USED_REGS; index++)
    registers[index] = own.register_value(index);
    profile.from_regs(registers);
    for (int lane = 0; lane < CTX_LANES; lane++) context_model.write_lane(lane, lanes_parked[lane]);
    ml_model_pkg::ml_cgen_model::slew(context_model, profile, 300000);
    for (int lane = ML_CTX_CONFIG_WORDS * ML_CTX_LANES; lane < CTX_LANES; lane++)
    check_equal($sformatf("lane %0d after slew", lane), lanes_slewed[lane], context_model.read_lane(
                lane));
  end
  firmware.read(REG_BLOCK, value);
  check(value > now + 1, "start block did not pass during the slew");
  firmware.start(band, channel, 16'(now + 1));
  firmware.wait_state(band, channel, RUN_ACTIVE);

  // DISABLE AND RE-ENABLE DURING TRAFFIC
  band = ML_BAND_L2;
  channel = 6;
  firmware.read(REG_BLOCK, now);
  firmware.disable_channel(band, channel);
  loose_windows.push_back('{band, channel, now - 2, now + 2});
  firmware.wait_state(band, channel, RUN_DISABLED);
  firmware.read(REG_BLOCK, now);
  start_sky_channel(band, channel, KIND_DETECT, 9, 2, random, 16'(now + 3));
  firmware.channel_status(band, channel, status);
  check_equal("generation after re-enable", status[CHST_GENERATION_LSB+:4], 3);
  run_for_ms(2.5);

  stop_traffic_and_compare(last_block);
  begin
    bit first_seen[int];
    foreach (dump_reader.records[k]) begin
      bit [511:0] record = dump_reader.records[k];
      int who = int'(record[REC_BAND_LSB+:ML_BAND_BITS]) * 32 + int'(record[REC_CHANNEL_LSB+:5]);
      if (who == ML_BAND_L1 * 32 && !first_seen.exists(who)) begin
        first_seen[who] = 1;
        check(record[DUMP_STARTED_BIT] && record[DUMP_LATE_BIT] && record[DUMP_REPLACED_BIT],
              $sformatf(
              "first dump of L1 channel 0 flags %04b, expected started, late, replaced",
              record[DUMP_OVERRUN_BIT:DUMP_STARTED_BIT]
              ));
      end
      if (who == ML_BAND_L2 * 32 + 6 && record[DUMP_BLOCK_LSB+:16] > now + 3)
        check_equal("generation in dumps after re-enable", record[REC_GENERATION_LSB+:4], 3);
    end
    check(first_seen.exists(0), "no dump of L1 channel 0");
  end
endtask
