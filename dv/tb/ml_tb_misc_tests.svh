// COMMON TIMING
// After after_edge returns, core_edges is the number of the cycle that has just begun, and a
// change made now is seen by every process at the falling edge of that cycle.
task automatic after_edge(output longint unsigned cycle);
  @(posedge clk_core);
  #1;
  cycle = core_edges;
endtask

task automatic wait_for_cycle(longint unsigned cycle);
  longint unsigned now;
  do after_edge(now); while (now < cycle);
endtask

task automatic wait_block_change(output bit [31:0] block);
  bit [31:0] first;
  firmware.read(REG_BLOCK, first);
  do firmware.read(REG_BLOCK, block); while (block == first);
endtask

// A pass starts a few cycles after BLOCK moves on. A command issued late in the block then
// follows the store of every channel below LateChannels, so tests that time commands this way
// keep no more channels active on the band.
localparam int LateChannels = 6;
localparam int LateOffsetCycles = 4500;  // 6 slots of at most 552 cycles, plus margin

task automatic wait_late_in_block(output bit [31:0] block);
  wait_block_change(block);
  firmware.wait_cycles(LateOffsetCycles);
endtask

// Pass that produced a dump. An epoch on sample 0 is made by the advance of the previous
// block's last sample and is emitted in that block's pass.
function automatic longint unsigned dump_pass(bit [511:0] record);
  longint unsigned block = record[DUMP_BLOCK_LSB+:16];
  return record[DUMP_SAMPLE_LSB+:ML_BLOCK_SAMPLE_BITS] == 0 ? block - 1 : block;
endfunction

function automatic longint unsigned arrival_rank_key(bit [511:0] record);
  return dump_pass(record) * 128 + longint'(record[REC_BAND_LSB+:ML_BAND_BITS]) * 32 +
      longint'(record[REC_CHANNEL_LSB+:ML_CHANNEL_BITS]);
endfunction

// Expected dumps up to a pass, keyed in the order they reach the host intake
function automatic void expected_by_arrival(longint unsigned last_pass,
                                            ref bit [511:0] ordered[longint unsigned]);
  ordered.delete();
  for (int band = 0; band < ML_BANDS; band++)
  for (int channel = 0; channel < ML_CHANNELS; channel++)
  foreach (expected_dumps[band][channel][k])
  if (dump_pass(expected_dumps[band][channel][k]) <= last_pass)
    ordered[arrival_rank_key(expected_dumps[band][channel][k])] = expected_dumps[band][channel][k];
endfunction

// Every delivered dump up to last_pass must be one the model made, bit for bit, and only once
function automatic void delivered_by_key(bit [511:0] records[$], longint unsigned last_pass,
                                         ref bit [511:0] ordered[longint unsigned],
                                         ref bit [511:0] delivered[bit [63:0]]);
  bit [511:0] expected[bit [63:0]];
  delivered.delete();
  foreach (ordered[rank]) expected[dump_key(ordered[rank])] = ordered[rank];
  foreach (records[k]) begin
    bit [63:0] key = dump_key(records[k]);
    if (records[k][REC_TYPE_LSB+:REC_TYPE_BITS] != REC_DUMP || dump_pass(records[k]) > last_pass)
      continue;
    check(!delivered.exists(key), {"dump delivered twice: ", dump_name(records[k])});
    delivered[key] = records[k];
    if (!expected.exists(key)) fail({"dump not made by the model: ", dump_name(records[k])});
    else if (expected[key] != records[k]) begin
      fail({"dump differs: ", dump_name(records[k])});
      $display("  expected %0128h", expected[key]);
      $display("  actual   %0128h", records[k]);
    end
  end
endfunction

// CHANNELS WITH A PLACED EPOCH
// The first epoch falls on sample n after the start of the start block. INIT leaves the
// prompt on chip 2 with code fraction F, and a slew moves it on by N chips, so the mark chip
// M is reached by the carry that ends (M - 2 - N) 2^32 - F. Putting that carry half a sample
// before sample n keeps it clear of a tie.
typedef struct {
  int        band;
  int        channel;
  ml_kind_e  kind;
  longint    epoch_sample;
  bit [31:0] code_rate;
  bit [31:0] code_fraction;
  bit [31:0] chip_count;
  int        slew_chips;
  bit [15:0] start_block;
} ml_timed_channel_t;

ml_timed_channel_t timed_channels[$];

task automatic start_timed_channel(int band, int channel, ml_kind_e kind, int prn, int dump_ms,
                                   longint epoch_sample, int mark_chip, real doppler,
                                   ml_random random, bit [15:0] start_block);
  ml_satellite satellite;
  ml_timed_channel_t timed;
  bit [26:0] init_state[ML_LFSRS];
  bit [31:0] corr[4];
  bit [63:0] before_epoch, whole;
  bit [31:0] status;

  timed.band = band;
  timed.channel = channel;
  timed.kind = kind;
  timed.epoch_sample = epoch_sample;
  timed.code_rate = code_rate_word(kind, band, doppler);
  timed.start_block = start_block;
  before_epoch = (64'(timed.code_rate) * 64'(2 * epoch_sample - 1)) >> 1;
  whole = (before_epoch + 64'hFFFF_FFFF) >> 32;
  timed.code_fraction = 32'((whole << 32) - before_epoch);
  timed.slew_chips = mark_chip - 2 - int'(whole);
  timed.chip_count = random.next();
  check(timed.slew_chips >= 0, $sformatf("epoch sample %0d is out of reach", epoch_sample));

  satellite = new(kind, prn, band, random.next());
  satellite.doppler = doppler;
  satellite.amplitude = 0.8 + real'(random.range(0, 60)) / 100.0;
  satellite.carrier_cycles = random.uniform();
  satellite.delay_chips(random.range(0, 3000));
  rf.add(band, satellite);

  satellite_init(kind, prn, init_state);
  for (int k = 0; k < 4; k++)
    corr[k] = {
      corr_field(
          int'(random.range(0, 1024)) - 512, kind != KIND_CA && random.chance(50), random.chance(30)
      ),
      corr_field(
          int'(random.range(0, 1024)) - 512, kind != KIND_CA && random.chance(50), random.chance(30)
      )
    };
  firmware.setup_channel(band, channel, cfg_lane(kind, dump_ms, 0, random.range(1, 255), 1), corr,
                         init_state, carrier_rate_word(doppler), timed.code_rate, random.next(),
                         timed.code_fraction, timed.chip_count, 32'(timed.slew_chips), start_block);
  firmware.lane_read(band, channel, CTX_LANE_START, status);
  check_equal($sformatf("start block of band %0d channel %0d", band, channel), status[15:0],
              start_block);
  timed_channels.push_back(timed);
endtask

// The first dump of each placed channel must carry the started flag and the block and
// position of its epoch sample, as worked out from the specification.
function automatic void check_first_dumps(bit [511:0] records[$], ref int unsigned positions[int]);
  foreach (timed_channels[t]) begin
    bit found = 0;
    longint unsigned block = longint'(timed_channels[t].start_block) +
        longint'(timed_channels[t].epoch_sample / ML_BLOCK_SAMPLES);
    int position = int'(timed_channels[t].epoch_sample % ML_BLOCK_SAMPLES);
    foreach (records[k]) begin
      if (found || records[k][REC_BAND_LSB+:ML_BAND_BITS] != timed_channels[t].band ||
          records[k][REC_CHANNEL_LSB+:ML_CHANNEL_BITS] != timed_channels[t].channel)
        continue;
      found = 1;
      check(records[k][DUMP_STARTED_BIT], {
            "first dump is not the started one: ", dump_name(records[k])});
      check_equal({"block of the first epoch: ", dump_name(records[k])},
                  records[k][DUMP_BLOCK_LSB+:16], 16'(block));
      check_equal({"position of the first epoch: ", dump_name(records[k])},
                  records[k][DUMP_SAMPLE_LSB+:ML_BLOCK_SAMPLE_BITS], position);
      if (!positions.exists(position)) positions[position] = 0;
      positions[position]++;
    end
    check(found, $sformatf(
          "no dump of band %0d channel %0d", timed_channels[t].band, timed_channels[t].channel));
  end
endfunction

// DUMP DROPS
// The dump ring holds 16 records, so it is full at level 15. While it is full the ring
// refuses, and only a stalled AXI4 port fills the intake (16 records a band) behind it.
localparam int DropRingSize = 16;
localparam int IntakeRecords = 16;
localparam int StallBlocks = 60;

task automatic read_drop_counters(output bit [31:0] ring_drops, output bit [31:0] intake_drops);
  ring_register(ML_RING_DUMP, RING_DROPS_OFFSET, ring_drops);
  firmware.read(REG_DUMP_DROPS, intake_drops);
endtask

task automatic poll_paused(int unsigned cycles);
  for (int unsigned waited = 0; waited < cycles; waited += 400) begin
    dump_reader.poll();
    firmware.wait_cycles(400);
  end
endtask

task automatic test_dump_drops(int seed);
  ml_random random = new(64'(seed));
  bit [31:0] now, write_index, full_block, resume_before, resume_after, stall_first, stall_last;
  bit [31:0] ring_start, intake_start, ring_full, intake_full, ring_resumed, intake_resumed;
  bit [31:0] ring_end, intake_end;
  bit [511:0] ordered[longint unsigned];
  bit [511:0] delivered[bit [63:0]];
  longint unsigned last_block;
  int unsigned rank = 0, missing_total = 0, missing_a = 0, missing_b = 0, missing_early_b = 0;
  int unsigned produced_b = 0, intake_expected;
  bit full_seen = 0;

  rf = new(64'(seed) + 47);
  bring_up(seed);
  start_traffic(DropRingSize);
  dump_reader.running = 0;
  dump_reader.paused  = 1;
  firmware.wait_cycles(2 * dump_reader.poll_cycles);
  firmware.write(REG_IRQ_ENABLE, 0);
  clear_irq(32'hFFFF_FFFF);
  read_drop_counters(ring_start, intake_start);
  firmware.read(REG_BLOCK, now);
  for (int channel = 0; channel < ML_CHANNELS; channel++)
    start_sky_channel(ML_BAND_L1, channel, KIND_CA, channel + 1, 1, random, 16'(now + 6));

  // RING FULL, HOST NOT READING
  for (int step = 0; step < 200 && !full_seen; step++) begin
    poll_paused(2000);
    ring_register(ML_RING_DUMP, RING_WRITE_OFFSET, write_index);
    full_seen = write_index == DropRingSize - 1;
  end
  check(full_seen, "dump ring never filled");
  firmware.read(REG_BLOCK, full_block);
  poll_paused(531960 / 2);
  ring_register(ML_RING_DUMP, RING_WRITE_OFFSET, write_index);
  check_equal("R_WRITE of the full ring", write_index, DropRingSize - 1);
  read_drop_counters(ring_full, intake_full);
  check(ring_full != ring_start, "full ring dropped nothing");
  check_equal("DUMP_DROPS while the ring refuses", intake_full, intake_start);
  expect_irq_bit(IRQ_RING_DROP_LSB + ML_RING_DUMP, 1, "ring drop");
  expect_irq_bit(IRQ_DUMP_DROP_BIT, 0, "intake drop while the ring refuses");

  // HOST FREES SPACE
  dump_reader.paused = 0;
  firmware.read(REG_BLOCK, resume_before);
  dump_reader.poll();
  firmware.read(REG_BLOCK, resume_after);
  check_equal("records read from the full ring", dump_reader.records_read, DropRingSize - 1);
  dump_reader.poll_cycles = 16;
  fork
    dump_reader.run();
  join_none
  run_for_ms(1.0);
  read_drop_counters(ring_resumed, intake_resumed);
  clear_irq(32'hFFFF_FFFF);

  // AXI4 STALL FILLS THE INTAKE
  wait_block_change(stall_first);
  memory.stall = 1;
  firmware.wait_cycles((StallBlocks - 2) * ML_BLOCK_CYCLES);
  do firmware.read(REG_BLOCK, stall_last); while (stall_last < stall_first + StallBlocks);
  memory.stall = 0;
  run_for_ms(1.2);
  read_drop_counters(ring_end, intake_end);
  expect_irq_bit(IRQ_DUMP_DROP_BIT, 1, "dump dropped at the intake");

  // ACCOUNTING
  firmware.read(REG_BLOCK, now);
  last_block = longint'(now) - 2;
  firmware.wait_cycles(3 * ML_BLOCK_CYCLES);
  dump_reader.poll();
  dump_reader.running = 0;
  model_run(last_block);
  expected_by_arrival(last_block - 1, ordered);
  delivered_by_key(dump_reader.records, last_block - 1, ordered, delivered);
  foreach (ordered[order]) begin
    bit [511:0] record = ordered[order];
    longint unsigned pass = dump_pass(record);
    bit arrived = delivered.exists(dump_key(record));
    if (!arrived) missing_total++;

    if (rank < DropRingSize - 1) begin
      check(arrived, {"dump admitted before the ring filled is missing: ", dump_name(record)});
      if (rank < dump_reader.records.size())
        check(dump_reader.records[rank] == record, $sformatf(
              "record %0d of the ring is not the dump produced in that order", rank));
    end
    if (pass >= longint'(full_block) && pass + 2 <= longint'(resume_before))
      check(!arrived, {"dump delivered while the ring was full: ", dump_name(record)});
    if (pass >= longint'(resume_after) && pass + 2 <= longint'(stall_first))
      check(arrived, {"dump missing after the host freed space: ", dump_name(record)});
    if (pass + 2 <= longint'(stall_first) && !arrived) missing_a++;

    if (pass + 1 >= longint'(stall_first) && pass + 2 <= longint'(stall_last)) begin
      produced_b++;
      if (!arrived) missing_b++;
      if (produced_b > IntakeRecords)
        check(!arrived, {"dump delivered after the intake filled: ", dump_name(record)});
      else if (!arrived) missing_early_b++;
    end
    if (pass + 1 >= longint'(stall_last))
      check(arrived, {"dump missing after the stall: ", dump_name(record)});
    rank++;
  end

  intake_expected = produced_b > IntakeRecords ? produced_b - IntakeRecords : 0;
  $display("dump drops: ring full from block %0d, freed in block %0d, %0d missing, R_DROPS %0d",
           full_block, resume_after, missing_a, ring_resumed - ring_start);
  $display("dump drops: stall over blocks %0d to %0d, %0d dumps, %0d missing, DUMP_DROPS %0d",
           stall_first, stall_last, produced_b, missing_b, intake_end - intake_resumed);
  $display("dump drops: %0d intake drops expected, %0d refused by the ring during the stall",
           intake_expected, ring_end - ring_resumed);
  check_equal("missing dumps up to the stall against R_DROPS", missing_a,
              ring_resumed - ring_start);
  check_equal("DUMP_DROPS before the stall", intake_resumed, intake_start);
  check(intake_expected > 0, "stall too short to fill the intake");
  check_equal("DUMP_DROPS against the dumps beyond the intake", intake_end - intake_resumed,
              intake_expected);
  check_equal("dumps missing inside the intake during the stall", missing_early_b,
              ring_end - ring_resumed);
  check_equal("missing dumps against R_DROPS plus DUMP_DROPS", missing_total,
              (ring_end - ring_start) + (intake_end - intake_start));
  check(ordered.num() > 100, $sformatf("only %0d dumps expected", ordered.num()));
endtask

// IRQ LINE MONITOR
// Status bits only rise between clears, and the enables change only through writes, so a
// read that finds an enabled bit set holds irq high from then on, and one that finds none
// means irq was low since the last clear or enable write. irq may fall only while such a
// write is taking effect.
bit irq_watch = 0;
bit [31:0] irq_enable_known = 0;  // enables certain in this cycle
bit [31:0] irq_set_known = 0;  // status bits read as set and not cleared since
bit [31:0] irq_seen = 0;  // every status bit read as set
longint unsigned irq_high_from = 0;
longint unsigned irq_quiet_from = 0;
longint unsigned irq_change_end = 0;
bit irq_change_open = 0;
bit irq_last = 0;
bit irq_first_value = 0;
longint unsigned irq_edge_cycles[$];
bit irq_edge_values[$];
int unsigned irq_cycles_high_checked = 0;
int unsigned irq_cycles_low_checked = 0;
longint unsigned irq_low_checked_to = 0;
int unsigned irq_reads_high = 0;
int unsigned irq_reads_low = 0;

int unsigned irq_restart_request = 0;  // raised by tests
int unsigned irq_restart_done = 0;  // followed by the monitor

always @(negedge clk_core) begin
  bit level;
  level = irq === 1'b1;
  if (irq_restart_done != irq_restart_request) begin
    irq_edge_cycles.delete();
    irq_edge_values.delete();
    irq_first_value  = level;
    irq_last         = level;
    irq_restart_done = irq_restart_request;
  end else if (irq_watch) begin
    if (irq !== 1'b0 && irq !== 1'b1) fail("irq is unknown");
    if (level != irq_last) begin
      irq_edge_cycles.push_back(core_edges);
      irq_edge_values.push_back(level);
      if (!level && !irq_change_open && core_edges > irq_change_end)
        fail($sformatf("irq fell in cycle %0d with no clear or enable write", core_edges));
    end
    if ((irq_set_known & irq_enable_known) != 0 && core_edges >= irq_high_from) begin
      irq_cycles_high_checked++;
      if (!level)
        fail($sformatf(
             "irq low in cycle %0d with status 0x%08h known set and enable 0x%08h",
             core_edges,
             irq_set_known,
             irq_enable_known
             ));
    end
    irq_last = level;
  end
end

function automatic bit irq_level_at(longint unsigned cycle);
  bit level = irq_first_value;
  foreach (irq_edge_cycles[k]) begin
    if (irq_edge_cycles[k] > cycle) break;
    level = irq_edge_values[k];
  end
  return level;
endfunction

// True when irq held one level over cycles first to last
function automatic bit irq_held(longint unsigned first, longint unsigned last, bit level);
  if (irq_level_at(first) != level) return 0;
  foreach (irq_edge_cycles[k])
  if (irq_edge_cycles[k] > first && irq_edge_cycles[k] <= last) return 0;
  return 1;
endfunction

task automatic irq_watch_begin();
  irq_restart_request++;
  @(negedge clk_core);
  #1;
  irq_quiet_from = core_edges + 1;
  irq_change_end = core_edges;
  irq_set_known  = 0;
  irq_watch      = 1;
endtask

task automatic irq_read(output bit [31:0] status);
  bit [1:0] response;
  longint unsigned first = core_edges;
  longint unsigned last;
  axil.read(REG_IRQ_STATUS, status, response);
  last = core_edges;
  check(response == ML_AXI_RESP_OKAY, "IRQ_STATUS read response");
  irq_seen |= status;
  if ((status & irq_enable_known) != 0) begin
    if ((irq_set_known & irq_enable_known) == 0) irq_high_from = last + 1;
    irq_set_known |= status;
    irq_reads_high++;
  end else begin
    irq_set_known |= status;
    irq_reads_low++;
    if (first + 1 >= irq_quiet_from) begin
      irq_cycles_low_checked += int'(first + 2 - (irq_low_checked_to > irq_quiet_from ?
                                                  irq_low_checked_to : irq_quiet_from));
      irq_low_checked_to = first + 2;
      if (!irq_held(irq_quiet_from, first + 1, 0))
        fail($sformatf(
             "irq high between cycles %0d and %0d while status 0x%08h has no enabled bit",
             irq_quiet_from,
             first + 1,
             status
             ));
    end
  end
endtask

task automatic irq_change_done();
  repeat (2) @(negedge clk_core);
  irq_change_open = 0;
  irq_change_end  = core_edges;
  irq_quiet_from  = core_edges + 1;
endtask

task automatic irq_clear(bit [31:0] mask);
  bit [1:0] response;
  irq_set_known &= ~mask;
  irq_change_open = 1;
  axil.write(REG_IRQ_STATUS, mask, response);
  check(response == ML_AXI_RESP_OKAY, "IRQ_STATUS write response");
  irq_change_done();
endtask

task automatic irq_set_enable(bit [31:0] mask);
  bit [1:0] response;
  irq_enable_known &= mask;
  irq_change_open = 1;
  axil.write(REG_IRQ_ENABLE, mask, response);
  check(response == ML_AXI_RESP_OKAY, "IRQ_ENABLE write response");
  irq_change_done();
  irq_enable_known = mask;
endtask

// RACE OF AN EVENT AND ITS CLEAR
// The watermark of the dump ring (R_MARK 1, host reading between trials) is set by the OKAY
// response of each record, and the testbench holds responses back and releases one at a
// chosen cycle. Both latencies are measured first on their own.
localparam int RaceOffsets = 3;
localparam int RaceRepeats = 2;

task automatic wait_response_ready();
  int unsigned waited = 0;
  while (!(memory.response_queue.size() != 0 &&
           memory.response_queue[0].ready_cycle + 2 <= memory.cycle) && waited < 4 * 531960) begin
    @(negedge clk_core);
    waited++;
  end
  check(memory.response_queue.size() != 0, "no record response to release");
endtask

task automatic release_response_at(longint unsigned cycle);
  wait_for_cycle(cycle);
  memory.b_valid_percent = 100;
  @(posedge clk_core);
  #1;
  memory.b_valid_percent = 0;
endtask

task automatic wait_irq_level(bit level, longint unsigned from, output longint unsigned cycle);
  int unsigned waited = 0;
  while (irq_last != level && waited < 200) begin
    @(negedge clk_core);
    #1;
    waited++;
  end
  check(irq_last == level, $sformatf("irq did not go to %0d", level));
  cycle = core_edges;
  for (int k = irq_edge_cycles.size() - 1; k >= 0; k--)
    if (irq_edge_cycles[k] >= from && irq_edge_values[k] == level) begin
      cycle = irq_edge_cycles[k];
      break;
    end
endtask

task automatic race_arm();
  longint unsigned start, rise;
  if (irq_last) return;
  dump_reader.poll();
  wait_response_ready();
  after_edge(start);
  release_response_at(start + 1);
  wait_irq_level(1, start, rise);
endtask

task automatic measure_event_delay(output int delay);
  longint unsigned start, rise;
  bit [31:0] status;
  dump_reader.poll();
  wait_response_ready();
  firmware.wait_cycles(100);
  irq_clear(1);
  irq_read(status);
  check(!status[IRQ_RING_MARK_LSB], "watermark set with every response held");
  check(irq_last == 0, "irq high with the watermark cleared");
  after_edge(start);
  release_response_at(start + 1);
  wait_irq_level(1, start, rise);
  delay = int'(rise - (start + 1));
endtask

task automatic measure_clear_delay(output int delay);
  longint unsigned start, fall;
  race_arm();
  after_edge(start);
  wait_for_cycle(start + 1);
  irq_clear(1);
  wait_irq_level(0, start, fall);
  delay = int'(fall - (start + 1));
endtask

task automatic race_trial(int offset, int event_delay, int clear_delay, output bit same_cycle);
  longint unsigned start, write_cycle, release_cycle, fall, rise, last;
  bit [31:0] status;
  int lead = clear_delay - event_delay + offset;
  race_arm();
  dump_reader.poll();
  wait_response_ready();
  after_edge(start);
  write_cycle   = start + 2 + longint'(lead < 0 ? -lead : 0);
  release_cycle = start + 2 + longint'(lead > 0 ? lead : 0);
  fork
    begin
      wait_for_cycle(write_cycle);
      irq_clear(1);
    end
    release_response_at(release_cycle);
  join
  firmware.wait_cycles(20);
  last = core_edges;
  fall = write_cycle + longint'(clear_delay);
  rise = release_cycle + longint'(event_delay);
  if (offset == 0)
    check(irq_held(start, last, 1), $sformatf(
          "irq dropped when the clear met the event in one cycle (cycle %0d)", fall));
  else if (offset > 0)
    check(irq_held(start, fall - 1, 1) && irq_held(fall, rise - 1, 0) && irq_held(rise, last, 1),
          $sformatf("irq not low for exactly %0d cycles from cycle %0d", offset, fall));
  else
    check(irq_held(start, fall - 1, 1) && irq_held(fall, last, 0), $sformatf(
          "irq not low from cycle %0d after a clear %0d cycles behind the event", fall, -offset));
  irq_read(status);
  check_equal($sformatf("watermark bit after a clear %0d cycles from its event", offset),
              status[IRQ_RING_MARK_LSB], offset >= 0);
  same_cycle = offset == 0;
endtask

task automatic run_races();
  int event_delay[2], clear_delay[2];
  int same_cycle_trials = 0;
  bit same_cycle;
  dump_reader.running = 0;
  firmware.wait_cycles(2 * dump_reader.poll_cycles);
  dump_reader.paused = 0;
  memory.stall = 0;
  memory.b_valid_percent = 0;
  axil.max_delay = 0;
  axil.ready_percent = 100;
  firmware.write(ring_address(ML_RING_DUMP, RING_MARK_OFFSET), 1);
  irq_set_enable(32'(1) << IRQ_RING_MARK_LSB);
  for (int k = 0; k < 2; k++) begin
    measure_event_delay(event_delay[k]);
    measure_clear_delay(clear_delay[k]);
  end
  $display("irq race: event to irq %0d and %0d cycles, clear to irq %0d and %0d cycles",
           event_delay[0], event_delay[1], clear_delay[0], clear_delay[1]);
  check(event_delay[0] == event_delay[1] && clear_delay[0] == clear_delay[1],
        "interrupt latencies differ between two measurements");
  for (int repeat_index = 0; repeat_index < RaceRepeats; repeat_index++)
    for (int offset = -RaceOffsets; offset <= RaceOffsets; offset++) begin
      race_trial(offset, event_delay[0], clear_delay[0], same_cycle);
      if (same_cycle) same_cycle_trials++;
    end
  $display("irq race: %0d trials, %0d with the event and the clear in one cycle",
           RaceRepeats * (2 * RaceOffsets + 1), same_cycle_trials);
  memory.b_valid_percent = 60;
  axil.max_delay = 3;
  axil.ready_percent = 75;
endtask

// IRQ AGAINST STATUS AND ENABLE
localparam bit [31:0] IrqCauses = 32'(1) << IRQ_RING_MARK_LSB | 32'(1) << IRQ_RING_DROP_LSB |
    32'h7 << IRQ_REJECT_LSB | 32'(1) << IRQ_COMMIT_BIT | 32'(1) << IRQ_DUMP_DROP_BIT;
localparam bit [31:0] IrqImpossible = 32'h6 << IRQ_RING_MARK_LSB | 32'h7 << IRQ_RING_ERROR_LSB |
    32'h6 << IRQ_RING_DROP_LSB | 32'h7 << IRQ_OVERRUN_LSB | 32'(1) << IRQ_STREAM_BIT;

task automatic test_irq_status(int seed);
  ml_random random = new(64'(seed));
  bit [31:0] now, status, boundary;
  longint unsigned last_block, stall_until = 0, pause_until = 0;
  int unsigned rejects = 0, commits = 0, stalls = 0, pauses = 0;
  rf = new(64'(seed) + 53);
  bring_up(seed);
  start_traffic(DropRingSize);
  dump_reader.poll_cycles = 64;
  irq_watch_begin();
  irq_set_enable(0);
  irq_clear(32'hFFFF_FFFF);
  firmware.read(REG_BLOCK, now);
  for (int channel = 0; channel < 20; channel++)
    start_sky_channel(ML_BAND_L1, channel, KIND_CA, channel + 1, 1, random, 16'(now + 6));
  for (int channel = 0; channel < 4; channel++)
    start_sky_channel(ML_BAND_L5, channel, KIND_L5, channel + 3, random.range(1, 2), random,
                      16'(now + 6));
  irq_set_enable(IrqCauses);

  // TRAFFIC
  for (int step = 0; step < 90; step++) begin
    int unsigned choice = random.range(0, 99);
    case (step)
      5: choice = 80;
      15: choice = 84;
      30: choice = 72;
      40: choice = 65;
      default: ;
    endcase
    if (stall_until != 0 && core_edges >= stall_until) begin
      memory.stall = 0;
      stall_until  = 0;
    end
    if (pause_until != 0 && core_edges >= pause_until) begin
      dump_reader.paused = 0;
      pause_until = 0;
    end
    if (choice < 35) irq_read(status);
    else if (choice < 50) irq_clear(random.chance(50) ? random.next() : IrqCauses);
    else if (choice < 60)
      irq_set_enable(random.next() & IrqCauses | (random.chance(20
                     ) ? 0 : 32'(1) << IRQ_COMMIT_BIT));
    else if (choice < 70) begin
      firmware.park(int'(random.range(0, ML_BANDS - 1)), 23, CMD_BAD_STATE);
      rejects++;
    end else if (choice < 76) begin
      firmware.commit(boundary);
      commits++;
    end else if (choice < 82 && pause_until == 0) begin
      dump_reader.paused = 1;
      pause_until = core_edges + longint'(random.range(100000, 400000));
      pauses++;
    end else if (choice < 86 && stall_until == 0 && stalls < 2) begin
      memory.stall = 1;
      stall_until  = core_edges + longint'(random.range(600000, 800000));
      stalls++;
    end
    repeat (random.range(1, 4)) irq_read(status);
    firmware.wait_cycles(random.range(200, 25000));
    irq_read(status);
  end
  memory.stall = 0;
  dump_reader.paused = 0;
  irq_set_enable(IrqCauses);
  irq_read(status);
  $display("irq: %0d rejects, %0d commits, %0d ring pauses, %0d stalls, status seen 0x%08h",
           rejects, commits, pauses, stalls, irq_seen);

  // RACES
  run_races();

  // COVERAGE OF THE CHECKS
  irq_watch = 0;
  $display("irq: %0d reads with an enabled bit, %0d without, %0d cycles held high, %0d low",
           irq_reads_high, irq_reads_low, irq_cycles_high_checked, irq_cycles_low_checked);
  check(irq_reads_high > 20 && irq_reads_low > 20, "too few reads of either kind");
  check(irq_cycles_high_checked > 100000, "irq compared high in too few cycles");
  check(irq_cycles_low_checked > 10000, "irq compared low in too few cycles");
  check(irq_seen[IRQ_RING_MARK_LSB], "no watermark event");
  check(irq_seen[IRQ_RING_DROP_LSB], "no ring drop event");
  check(irq_seen[IRQ_COMMIT_BIT], "no commit event");
  check(irq_seen[IRQ_DUMP_DROP_BIT], "no intake drop event");
  check((irq_seen & (32'h7 << IRQ_REJECT_LSB)) != 0, "no reject event");
  check((irq_seen & IrqImpossible) == 0, $sformatf(
        "status bits 0x%08h set without a cause", irq_seen & IrqImpossible));

  // DUMPS
  firmware.read(REG_BLOCK, now);
  last_block = longint'(now) - 2;
  dump_reader.poll_cycles = 400;
  memory.b_valid_percent = 60;
  fork
    dump_reader.run();
  join_none
  firmware.wait_cycles(3 * ML_BLOCK_CYCLES);
  dump_reader.poll();
  dump_reader.running = 0;
  model_run(last_block);
  for (int band = 0; band < ML_BANDS; band++)
    for (int channel = 0; channel < 20; channel++)
      loose_windows.push_back('{band, channel, 0, 1 << 20});
  void'(compare_dumps(dump_reader.records, last_block));
endtask

// CORRELATOR CHANGES ON ACTIVE CHANNELS
// A correlator lane written while the channel is active is used from its next context load.
// A write late in block N follows every load of the pass over N-1, so the model applies it
// from the pass over N. A write at the start of block N to a channel from slot 3 on comes
// before that channel's load in the pass over N-1, so the model applies it one pass earlier.
localparam int EarlyFirstChannel = 3;

function automatic bit [31:0] random_corr_lane(ml_kind_e kind, ml_random random);
  int offsets[2];
  for (int half = 0; half < 2; half++)
  case (random.range(
      0, 5
  ))
    0: offsets[half] = -512;
    1: offsets[half] = 512;
    default: offsets[half] = int'(random.range(0, 1024)) - 512;
  endcase
  return {
    corr_field(
        offsets[1], kind != KIND_CA ? random.chance(50) : random.chance(10), random.chance(40)
    ),
    corr_field(
        offsets[0], kind != KIND_CA ? random.chance(50) : random.chance(10), random.chance(40)
    )
  };
endfunction

task automatic test_corr_active(int seed);
  ml_random random = new(64'(seed));
  ml_kind_e kinds[ML_BANDS][LateChannels];
  bit [31:0] now, block, value, lane_data;
  longint unsigned last_block;
  int unsigned early_writes = 0, late_writes = 0;
  rf = new(64'(seed) + 59);
  bring_up(seed);
  start_traffic(256);
  firmware.write(REG_IRQ_ENABLE, 0);
  for (int band = 0; band < ML_BANDS; band++)
    for (int channel = 0; channel < LateChannels; channel++) begin
      kinds[band][channel] = random_kind(band, random);
      firmware.read(REG_BLOCK, now);
      start_sky_channel(band, channel, kinds[band][channel], channel + 4, 1, random, 16'(now + 3));
    end
  for (int band = 0; band < ML_BANDS; band++)
    for (int channel = 0; channel < LateChannels; channel++)
      firmware.wait_state(band, channel, RUN_ACTIVE);

  // WRITES AFTER AND BEFORE THE LOAD
  for (int step = 0; step < 40; step++) begin
    int band = int'(random.range(0, ML_BANDS - 1));
    bit early = random.chance(40);
    int channel = early ? int'(random.range(
        EarlyFirstChannel, LateChannels - 1
    )) : int'(random.range(
        0, LateChannels - 1
    ));
    int lane = int'(random.range(4, 7));
    ml_command_log_t entry;
    longint unsigned seen, done;
    lane_data = random_corr_lane(kinds[band][channel], random);
    if (early) wait_block_change(block);
    else wait_late_in_block(block);
    seen = core_edges;
    firmware.lane_write(band, channel, lane, lane_data);
    done  = core_edges;
    entry = firmware.command_log[firmware.command_log.size()-1];
    check(entry.block_before == block && entry.block_after == block, $sformatf(
          "correlator write of step %0d left block %0d", step, block));
    if (early)
      check(done - seen < EarlyFirstChannel * ML_BLOCK_SAMPLES / 2, $sformatf(
            "early correlator write took %0d cycles after the block began", done - seen));
    if (early) begin
      firmware.command_log[firmware.command_log.size()-1].block_after = block - 1;
      early_writes++;
    end else late_writes++;
    firmware.lane_read(band, channel, lane, value);
    check_equal($sformatf("lane %0d of active band %0d channel %0d", lane, band, channel), value,
                lane_data);
    if (random.chance(20)) begin
      wait_late_in_block(block);
      firmware.nco(band, channel, carrier_rate_word(real'(random.range(0, 6000)) - 3000.0),
                   code_rate_word(kinds[band][channel], band, real'(random.range(0, 6000)) - 3000.0
                   ), 16'(block + random.range(1, 3)));
    end
    firmware.wait_cycles(random.range(0, 2 * ML_BLOCK_CYCLES));
  end

  // WRITES THAT AN ACTIVE CHANNEL REFUSES
  wait_late_in_block(block);
  firmware.lane_write(ML_BAND_L1, 1, CTX_LANE_CFG, cfg_lane(KIND_CA, 2, 0, 10, 1), CMD_BAD_STATE);
  firmware.lane_write(ML_BAND_L5, 2, 5, {corr_field(0, 0, 0), corr_field(513, 0, 0)},
                      CMD_BAD_VALUE);
  firmware.lane_write(ML_BAND_L2, 0, 6, 32'h0000_2000, CMD_BAD_VALUE);
  $display("correlator changes: %0d written before the load, %0d after it", early_writes,
           late_writes);
  check(early_writes >= 5 && late_writes >= 5, "too few writes of one kind");
  run_for_ms(1.2);
  stop_traffic_and_compare(last_block);
  for (int band = 0; band < ML_BANDS; band++)
    firmware.expect_read(REG_OVERRUNS + 16'(4 * band), 0, "OVERRUNS");
  firmware.expect_read(REG_DUMP_DROPS, 0, "DUMP_DROPS");
  firmware.expect_read(ring_address(ML_RING_DUMP, RING_DROPS_OFFSET), 0, "R_DROPS");
endtask

// CORNER: UPDATE AT A CM SYMBOL EDGE
// Five L2C channels put their 20 ms CM edge (composite chip 20,460) two samples either side
// of the first sample of block E. An NCO update effective at E and a correlator change
// written in block E after the loads both take effect from that first sample.
localparam int EdgeBlocks = 8;
localparam int CmEdgeChip = 20460;

task automatic test_cm_symbol_edge(int seed);
  ml_random random = new(64'(seed));
  bit [31:0] now, block, status;
  bit [15:0] start_block, edge_block;
  longint unsigned last_block;
  int periods[5] = '{1, 20, 1, 2, 1};
  int unsigned positions[int];
  rf = new(64'(seed) + 61);
  bring_up(seed);
  start_traffic(256);
  firmware.write(REG_IRQ_ENABLE, 0);
  timed_channels.delete();
  firmware.read(REG_BLOCK, now);
  start_block = 16'(now + 14);
  edge_block  = start_block + 16'(EdgeBlocks);
  for (int channel = 0; channel < 5; channel++)
    start_timed_channel(ML_BAND_L2, channel, KIND_L2C, channel + 7, periods[channel],
                        longint'(EdgeBlocks * ML_BLOCK_SAMPLES + channel - 2), CmEdgeChip,
                        real'(random.range(0, 4000)) - 2000.0, random, start_block);

  // RATE UPDATE DUE AT THE EDGE BLOCK
  for (int channel = 0; channel < 5; channel++) begin
    real doppler = real'(random.range(0, 4000)) - 2000.0;
    firmware.nco(ML_BAND_L2, channel, carrier_rate_word(doppler), code_rate_word(
                 KIND_L2C, ML_BAND_L2, doppler), edge_block);
  end
  firmware.read(REG_BLOCK, now);
  check(16'(now) != edge_block && 16'(edge_block - 16'(now)) < 16'h8000, $sformatf(
        "rate updates reached block %0d, the edge block is %0d", now, edge_block));

  // CORRELATOR CHANGE IN THE EDGE BLOCK
  firmware.wait_block(32'(edge_block) - 1);
  do
    wait_late_in_block(block);
  while (16'(block) != edge_block && 16'(block - edge_block) >= 16'h8000);
  check_equal("block of the correlator changes", block, edge_block);
  for (int channel = 0; channel < 5; channel++) begin
    ml_command_log_t entry;
    firmware.lane_write(ML_BAND_L2, channel, 4 + channel % 4, random_corr_lane(KIND_L2C, random));
    entry = firmware.command_log[firmware.command_log.size()-1];
    check(entry.block_after == block, "correlator change left the edge block");
  end
  firmware.wait_block(32'(edge_block) + 2);
  for (int channel = 0; channel < 5; channel++) begin
    firmware.channel_status(ML_BAND_L2, channel, status);
    check(!status[CHST_PENDING_BIT], $sformatf(
          "update of channel %0d still pending after the pass over block %0d", channel, edge_block
          ));
  end

  run_for_ms(2.3);
  stop_traffic_and_compare(last_block);
  expect_no_loss();
  check_first_dumps(dump_reader.records, positions);
  check(positions.exists(0) && positions.exists(ML_BLOCK_SAMPLES - 1),
        "no CM edge on the boundary");
  foreach (dump_reader.records[k]) begin
    bit [511:0] record = dump_reader.records[k];
    if (record[DUMP_STARTED_BIT]) continue;
    check(!record[DUMP_LATE_BIT] && !record[DUMP_REPLACED_BIT], {
          "update at the edge reported late or replaced: ", dump_name(record)});
  end
endtask

// CORNER: EPOCH ON A BLOCK'S LAST SAMPLE
// Five channels a band put their first epoch from two samples before to two after the last
// sample of the block two after the start. The epoch one after the last sample is made by
// its advance and labelled position 0 of the next block.
localparam int LastSampleBlocks = 3;

task automatic test_epoch_last_sample(int seed);
  ml_random random = new(64'(seed));
  bit [31:0] now;
  bit [15:0] start_block;
  longint unsigned last_block;
  int unsigned positions[int];
  ml_kind_e kinds[ML_BANDS] = '{KIND_CA, KIND_L2C, KIND_L5};
  int mark_chips[ML_BANDS] = '{1023, 1023, 10230};
  rf = new(64'(seed) + 67);
  bring_up(seed);
  start_traffic(256);
  firmware.write(REG_IRQ_ENABLE, 0);
  timed_channels.delete();
  firmware.read(REG_BLOCK, now);
  start_block = 16'(now + 20);
  for (int band = 0; band < ML_BANDS; band++)
    for (int channel = 0; channel < 5; channel++)
      start_timed_channel(band, channel, kinds[band], channel + 11, 1,
                          longint'(LastSampleBlocks * ML_BLOCK_SAMPLES - 1 + channel - 2),
                          mark_chips[band], real'(random.range(0, 6000)) - 3000.0, random,
                          start_block);
  firmware.read(REG_BLOCK, now);
  check(16'(start_block - 16'(now)) < 16'h8000 && 16'(now) != start_block,
        "set-up ran past the start block");
  firmware.wait_block(32'(start_block) + LastSampleBlocks);
  run_for_ms(1.3);
  stop_traffic_and_compare(last_block);
  expect_no_loss();
  check_first_dumps(dump_reader.records, positions);
  foreach (positions[position])
    $display("epoch last sample: %0d first dumps at position %0d", positions[position], position);
  check(positions.exists(ML_BLOCK_SAMPLES - 1), "no epoch on the last sample of a block");
  check(positions.exists(0), "no epoch made by the advance of the last sample");
endtask

// CORNER: L5 SLEW ACROSS THE XB RESTART
// XA and XB restart together every 10,230 chips, XA also short-cycles at 8,190 and XB runs
// its natural 8,191. Each channel is slewed across one of these points twice, once from INIT
// and once after tracking, and every dump and the integrated code phase are checked.
localparam int XbChannels = 6;
localparam int L5MsChips = 10230;

task automatic park_late(int band, int channels, output bit [31:0] block);
  wait_late_in_block(block);
  for (int channel = 0; channel < channels; channel++) firmware.park(band, channel);
  for (int channel = 0; channel < channels; channel++) begin
    ml_command_log_t entry = firmware.command_log[firmware.command_log.size()-channels+channel];
    check(entry.block_after == block, $sformatf("park of channel %0d left block %0d", channel, block
          ));
  end
endtask

task automatic test_l5_xb_restart(int seed);
  ml_random random = new(64'(seed));
  bit [31:0] now, parked_block, final_block, start_second;
  bit [31:0] corr[4];
  bit [26:0] init_state[ML_LFSRS];
  bit [31:0] lanes[CTX_LANES], lanes_slewed[CTX_LANES];
  bit [31:0] chip_count[XbChannels], code_fraction[XbChannels], code_rate[XbChannels];
  bit [31:0] first_start[XbChannels];
  int first_slew[XbChannels] = '{10227, 10228, 10229, 8188, 8189, 10228 + 3 * L5MsChips};
  int second_landing[XbChannels] = '{-1, 0, 1, 8190 - L5MsChips, 8191 - L5MsChips, 2};
  longint unsigned slewed[XbChannels];
  longint unsigned last_block;
  ml_profile own = new(KIND_L5);
  bit [31:0] registers[PROF_USED_REGS];
  ml_model_pkg::ml_profile profile = new();
  rf = new(64'(seed) + 71);
  bring_up(seed);
  start_traffic(256);
  firmware.write(REG_IRQ_ENABLE, 0);
  for (int index = 0; index < PROF_USED_REGS; index++) registers[index] = own.register_value(index);
  profile.from_regs(registers);

  // FIRST SLEW FROM INIT
  firmware.read(REG_BLOCK, now);
  for (int channel = 0; channel < XbChannels; channel++) begin
    ml_satellite satellite = new(KIND_L5, channel + 20, ML_BAND_L5, random.next());
    real doppler = real'(random.range(0, 8000)) - 4000.0;
    satellite.doppler   = doppler;
    satellite.amplitude = 1.0;
    satellite.delay_chips(random.range(0, 3000));
    rf.add(ML_BAND_L5, satellite);
    satellite_init(KIND_L5, channel + 20, init_state);
    for (int k = 0; k < 4; k++) corr[k] = random_corr_lane(KIND_L5, random);
    chip_count[channel] = random.next();
    code_fraction[channel] = random.next();
    code_rate[channel] = code_rate_word(KIND_L5, ML_BAND_L5, doppler);
    firmware.setup_channel(
        ML_BAND_L5, channel, cfg_lane(KIND_L5, 1, random.range(0, 8), random.range(1, 255), 1),
        corr, init_state, carrier_rate_word(doppler), code_rate[channel], random.next(),
        code_fraction[channel], chip_count[channel], first_slew[channel], 16'(now + 8));
    firmware.lane_read(ML_BAND_L5, channel, CTX_LANE_START, first_start[channel]);
    slewed[channel] = longint'(first_slew[channel]);
  end
  for (int channel = 0; channel < XbChannels; channel++)
    firmware.wait_state(ML_BAND_L5, channel, RUN_ACTIVE);
  run_for_ms(1.1);

  // SECOND SLEW AFTER TRACKING
  park_late(ML_BAND_L5, XbChannels, parked_block);
  for (int channel = 0; channel < XbChannels; channel++) begin
    longint unsigned chips_since_init, prompt_in_ms;
    int chips;
    for (int lane = 0; lane < CTX_LANE_WEIL; lane++)
    firmware.lane_read(ML_BAND_L5, channel, lane, lanes[lane]);
    chips_since_init = longint'(lanes[15] - chip_count[channel]);
    prompt_in_ms = (2 + chips_since_init) % L5MsChips;
    chips = int'(L5MsChips - prompt_in_ms) + second_landing[channel] + L5MsChips *
        int'(random.range(0, 2));
    if (chips <= 0) chips += L5MsChips;
    firmware.slew(ML_BAND_L5, channel, chips);
    firmware.wait_state(ML_BAND_L5, channel, RUN_PARKED, 400000);
    for (int lane = 12; lane < CTX_LANE_WEIL; lane++)
    firmware.lane_read(ML_BAND_L5, channel, lane, lanes_slewed[lane]);
    check_equal($sformatf("chip count of channel %0d after a slew of %0d", channel, chips),
                lanes_slewed[15], lanes[15] + 32'(chips));
    check_equal($sformatf("code fraction of channel %0d after a slew", channel), lanes_slewed[14],
                lanes[14]);
    begin
      ml_model_pkg::ml_ctx context_model = new();
      for (int lane = 0; lane < CTX_LANES; lane++) context_model.write_lane(lane, lanes[lane]);
      ml_model_pkg::ml_cgen_model::slew(context_model, profile, chips);
      // Lane 40 is configuration and holds SRAM power-up contents on an L5 channel.
      for (int lane = ML_CTX_CONFIG_WORDS * ML_CTX_LANES; lane < CTX_LANE_WEIL; lane++)
      check_equal($sformatf("lane %0d of channel %0d after a slew of %0d", lane, channel, chips),
                  lanes_slewed[lane], context_model.read_lane(lane));
    end
    slewed[channel] += longint'(chips);
  end
  firmware.read(REG_BLOCK, now);
  start_second = now + 3;
  for (int channel = 0; channel < XbChannels; channel++)
    firmware.start(ML_BAND_L5, channel, 16'(start_second));
  firmware.read(REG_BLOCK, now);
  check(now < start_second, "restart block passed before every channel was started");
  run_for_ms(1.1);

  // INTEGRATED CODE PHASE
  park_late(ML_BAND_L5, XbChannels, final_block);
  for (int channel = 0; channel < XbChannels; channel++) begin
    longint unsigned samples = 512 * (longint'(parked_block) - longint'(first_start[channel][15:0]) +
                                      longint'(final_block) - longint'(start_second));
    bit [95:0] phase = 96'(code_fraction[channel]) + 96'(code_rate[channel]) * 96'(samples);
    bit [31:0] count, fraction;
    firmware.lane_read(ML_BAND_L5, channel, 14, fraction);
    firmware.lane_read(ML_BAND_L5, channel, 15, count);
    check_equal($sformatf("code fraction of channel %0d after %0d samples", channel, samples),
                fraction, phase[31:0]);
    check_equal($sformatf("chip count of channel %0d after %0d samples", channel, samples), count,
                chip_count[channel] + 32'(slewed[channel]) + 32'(phase[95:32]));
  end
  stop_traffic_and_compare(last_block);
  expect_no_loss();
endtask

task automatic run_misc_tests(string name, int seed, output bit found);
  found = 1'b1;
  case (name)
    "dump_drops": test_dump_drops(seed);
    "irq_status": test_irq_status(seed);
    "corr_active": test_corr_active(seed);
    "cm_symbol_edge": test_cm_symbol_edge(seed);
    "epoch_last_sample": test_epoch_last_sample(seed);
    "l5_xb_restart": test_l5_xb_restart(seed);
    default: found = 1'b0;
  endcase
endtask
