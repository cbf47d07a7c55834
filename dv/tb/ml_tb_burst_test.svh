// DUMP BURST
// Every channel gets the same code fraction, chip count and nominal code rate of its kind and
// starts at the same block, so all 72 epochs of a millisecond fall in one block.
task automatic configure_burst_band(int band, ml_random random, bit [31:0] code_fraction,
                                    bit [31:0] chip_count);
  for (int channel = 0; channel < ML_CHANNELS; channel++) begin
    ml_kind_e kind = random_kind(band, random);
    ml_kind_e signal = kind == KIND_DETECT ? (random.chance(50) ? KIND_L2C : KIND_CA) : kind;
    ml_satellite satellite;
    real doppler = real'(random.range(0, 8000)) - 4000.0;
    bit [26:0] init_state[ML_LFSRS];
    bit [31:0] corr[4];
    bit pilot_allowed = kind != KIND_CA;
    channel_kind[band][channel] = kind;

    satellite = new(signal, channel + 1, band, random.next());
    satellite.doppler = doppler;
    satellite.amplitude = 0.5 + real'(random.range(0, 100)) / 100.0;
    satellite.carrier_cycles = random.uniform();
    satellite.delay_chips(random.range(0, 3000));
    rf.add(band, satellite);

    satellite_init(kind, channel + 1, init_state);
    for (int k = 0; k < 4; k++)
      corr[k] = {
        corr_field(int'(random.range(0, 1024)) - 512, pilot_allowed && random.chance(50),
                   random.chance(30)),
        corr_field(int'(random.range(0, 1024)) - 512, pilot_allowed && random.chance(50),
                   random.chance(30))
      };
    firmware.enable(band, channel);
    firmware.lane_write(band, channel, CTX_LANE_CFG,
                        cfg_lane(kind, 1, random.range(0, 8), random.range(0, 255), 1));
    firmware.lane_write(band, channel, CTX_LANE_INIT0, 32'(init_state[0]));
    firmware.lane_write(band, channel, CTX_LANE_INIT1, 32'(init_state[1]));
    firmware.lane_write(band, channel, CTX_LANE_INIT2, 32'(init_state[2]));
    for (int k = 0; k < 4; k++) firmware.lane_write(band, channel, 4 + k, corr[k]);
    firmware.nco(band, channel, carrier_rate_word(doppler), code_rate_word(kind, band, 0.0), 0);
    firmware.init(band, channel, random.next(), code_fraction, chip_count);
    firmware.wait_state(band, channel, RUN_PARKED);
  end
  bands_started++;
endtask

// Groups the dumps up to last_block by block and by dump index of each channel
task automatic check_bursts(bit [511:0] records[$], longint unsigned last_block,
                            bit [15:0] start_block, int unsigned bursts_expected);
  int unsigned per_block[bit [15:0]];
  bit [15:0] burst_block[$];
  int unsigned dump_index[ML_BANDS][ML_CHANNELS] = '{default: 0};
  int unsigned complete = 0;

  foreach (records[k]) begin
    bit [15:0] block = records[k][DUMP_BLOCK_LSB+:16];
    int band = int'(records[k][REC_BAND_LSB+:ML_BAND_BITS]);
    int channel = int'(records[k][REC_CHANNEL_LSB+:ML_CHANNEL_BITS]);
    int unsigned index;
    if (block > 16'(last_block)) continue;
    if (!per_block.exists(block)) per_block[block] = 0;
    per_block[block]++;

    index = dump_index[band][channel];
    dump_index[band][channel] = index + 1;
    if (index == 0) begin
      check(records[k][DUMP_STARTED_BIT], {"first dump without the started flag: ",
                                           dump_name(records[k])});
      check_equal({"epoch field of the first dump: ", dump_name(records[k])},
                  records[k][DUMP_EPOCH_LSB+:16], start_block);
    end else
      check_equal({"epoch field: ", dump_name(records[k])}, records[k][DUMP_EPOCH_LSB+:16],
                  index);
    if (index == burst_block.size()) burst_block.push_back(block);
    else
      check_equal($sformatf("block of dump %0d, band %0d channel %0d", index, band, channel),
                  block, burst_block[index]);
  end

  foreach (per_block[block]) begin
    $display("dump burst: block %0d holds %0d dumps", block, per_block[block]);
    check_equal($sformatf("dumps labelled with block %0d", block), per_block[block], 72);
    if (per_block[block] == 72) complete++;
  end
  for (int band = 0; band < ML_BANDS; band++)
    for (int channel = 0; channel < ML_CHANNELS; channel++)
      check_equal($sformatf("dumps of band %0d channel %0d", band, channel),
                  dump_index[band][channel], bursts_expected);
  check_equal("complete bursts", complete, bursts_expected);
  check(bursts_expected >= 3, "fewer than three bursts requested");
endtask

task automatic test_dump_burst(int seed);
  ml_random random = new(64'(seed));
  ml_random band_random[ML_BANDS];
  bit [31:0] code_fraction, chip_count, now, after_starts;
  bit [15:0] start_block, margin;
  int bursts = 3;
  longint unsigned last_block;
  void'($value$plusargs("bursts=%d", bursts));
  rf = new(64'(seed) + 41);
  bring_up(seed);

  // The ring holds fewer than two bursts, so the reader must drain each burst before the next.
  start_traffic(128);
  code_fraction = random.next();
  chip_count = random.next();

  // CONFIGURE AND INIT, BANDS IN PARALLEL
  bands_started = 0;
  for (int band = 0; band < ML_BANDS; band++) begin
    automatic int b = band;
    band_random[b] = new(64'(seed) * 13 + 64'(b));
    fork
      configure_burst_band(b, band_random[b], code_fraction, chip_count);
    join_none
  end
  wait (bands_started == ML_BANDS);

  // START AT ONE BLOCK
  firmware.read(REG_BLOCK, now);
  start_block = 16'(now + 12);
  for (int channel = 0; channel < ML_CHANNELS; channel++)
    for (int band = 0; band < ML_BANDS; band++) firmware.start(band, channel, start_block);
  firmware.read(REG_BLOCK, after_starts);
  margin = start_block - after_starts[15:0];
  check(margin >= 2 && margin < 16'h8000,
        $sformatf("starts for block %0d ended in block %0d", start_block, after_starts));
  $display("dump burst: 72 channels start at block %0d, code fraction %08h, chip count %0d",
           start_block, code_fraction, chip_count);

  // Burst k (from 0) falls in block start + 40 k + 39, because an epoch comes every 39.96
  // blocks and the first one 0.998 ms after the start.
  firmware.wait_block(32'(start_block) + 32'(40 * bursts) + 2);
  stop_traffic_and_compare(last_block);
  expect_no_loss();
  check_bursts(dump_reader.records, last_block, start_block, bursts);
  $display("dump burst: %0d bursts of 72 dumps up to block %0d", bursts, last_block);
endtask
