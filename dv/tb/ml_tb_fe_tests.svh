// NOTCH STARTED BY ITS ENABLING COMMIT
function automatic int fe_theta_distance(bit [31:0] first, bit [31:0] second);
  bit [19:0] difference = 20'(first - second);
  bit [19:0] magnitude = difference[19] ? 20'(~difference + 20'd1) : difference;
  return int'(magnitude);
endfunction

task automatic test_fe_notch_start(int seed);
  ml_random random = new(64'(seed));
  int band = random.range(0, ML_BANDS - 1);
  int rate = random.range(4, 5);
  real tone_hz = (random.chance(50) ? 1.0 : -1.0) * real'(random.range(250000, 900000));
  int offset = random.chance(50) ? 1 : -1;
  int start_field = (uc5_round(tone_hz / SAMPLE_RATE * 1024.0) + offset) & 1023;
  bit [31:0] notch_ctrl = 32'(1) << FE_CTRL_ENABLE_BIT | 32'(rate) << FE_NOTCH_RATE_LSB |
      32'(start_field) << FE_NOTCH_START_LSB;
  ml_satellite tone;
  uc5_read_t reads[$];
  bit [31:0] now, boundary;
  longint unsigned last_block, inputs;
  int distance;
  real notched, plain, theta_hz;
  rf = new(64'(seed) + 53);
  bring_up(seed);
  start_traffic(512);

  // CW TONE AND CHANNELS
  @(posedge clk_sample);
  tone = new(KIND_CA, 1, band, random.next());
  tone.chip_rate = 0.0;
  tone.doppler = tone_hz;
  tone.amplitude = 4.0;
  tone.carrier_cycles = random.uniform();
  rf.add(band, tone);
  for (int b = 0; b < ML_BANDS; b++)
    for (int channel = 0; channel < 3; channel++) begin
      ml_kind_e kind = random_kind(b, random);
      int dump_ms = b == band ? 1 : random_dump_period(kind, random, 1);
      firmware.read(REG_BLOCK, now);
      start_sky_channel(b, channel, kind, channel + 4, dump_ms, random, 16'(now + 3));
    end
  run_for_ms(0.5);

  // ENABLE AND START IN ONE COMMIT
  firmware.write(fe_unit_register(band, FE_NOTCH0_CTRL_OFFSET), notch_ctrl);
  firmware.expect_read(fe_unit_register(band, FE_NOTCH0_CTRL_OFFSET), notch_ctrl, "NOTCH0_CTRL");
  firmware.commit(boundary);
  model_fe.commit_unit_at_block(boundary, band, '{0, notch_ctrl, 0, 0});
  $display("notch start: band %0d, tone %.1f Hz, start %0d, rate %0d, from block %0d", band,
           tone_hz, start_field, rate, boundary);
  uc5_read_notch(band, FE_NOTCH0_FREQ_OFFSET, 0, reads);
  uc5_read_notch(band, FE_NOTCH0_DEPTH_OFFSET, 1, reads);
  inputs   = longint'(reads[0].last) - longint'(boundary) * 1024 + 1;
  distance = fe_theta_distance(reads[0].value, 32'(start_field) << 10);
  check(longint'(distance) <= longint'(inputs) << rate, $sformatf(
        "NOTCH0_FREQ 0x%05h is %0d from the start within %0d inputs of the commit",
        reads[0].value,
        distance,
        inputs
        ));

  run_for_ms(2.0);
  uc5_read_notch(band, FE_NOTCH0_FREQ_OFFSET, 0, reads);
  uc5_read_notch(band, FE_NOTCH0_DEPTH_OFFSET, 1, reads);
  stop_traffic_and_compare(last_block);
  expect_no_loss();

  // REGISTER READS AGAINST A REPLAY OF THE BAND
  uc5_notch_replay(band, boundary, notch_ctrl, tone_hz, longint'(boundary + 4) * 512,
                   longint'(last_block) * 512, reads, notched, plain);
  foreach (reads[k])
    if (reads[k].depth)
      check(reads[k].seen, $sformatf(
            "NOTCH0_DEPTH 0x%0h never held by the model during its read", reads[k].value));
    else
      check(reads[k].seen, $sformatf(
            "NOTCH0_FREQ 0x%0h never held by the model during its read", reads[k].value));
  theta_hz = real'(reads[2].value) * SAMPLE_RATE / 1048576.0;
  if (theta_hz > SAMPLE_RATE / 2.0) theta_hz -= SAMPLE_RATE;
  $display("notch start: NOTCH0_FREQ %.1f Hz at the end, tone level %.4f, %.4f notched", theta_hz,
           plain, notched);
  check(
      theta_hz - tone_hz <= Uc5NotchFrequencyBound && tone_hz - theta_hz <= Uc5NotchFrequencyBound,
      $sformatf("notch at %.1f Hz, tone at %.1f Hz", theta_hz, tone_hz));
endtask

// SAMPLE RESETS AT PHASES OF NEITHER CLOCK
typedef struct {
  longint unsigned low_slot;    // slot count before the fall, from TIME_SAMPLE
  longint unsigned start_slot;  // FE_START after the restart
  int unsigned     rise_index;
  longint unsigned flush_slot;  // first slot the flush leaves without a read
} fe_restart_t;

localparam realtime FeEdgeMargin = 5.0;  // ps kept from every clock edge
localparam realtime FeCaptureWindow = 100.0;  // ps before a core edge that may catch a fall late

// Input n is decided in the last cycle of the slot before it, so on core edge
// slot_base_edge + 13 n. Rising core edge k lies at 2k - 1 half periods.
function automatic longint unsigned decision_edge(longint unsigned input_index);
  return slot_base_edge + longint'(ML_SLOT_CYCLES) * input_index;
endfunction

function automatic realtime core_edge_time(longint unsigned edge_number);
  return real'(2 * edge_number - 1) * CORE_HALF;
endfunction

// First input without a read after a fall that follows core edge fall_edge. Inputs decided on
// the first two edges after the fall read as usual. The specification lets a fall in the
// capture window of the first edge move the flush one edge on, so a test must not place a fall
// there when an input is decided on the third.
function automatic longint unsigned fe_flush_slot(longint unsigned fall_edge, realtime fall_time);
  longint unsigned third = fall_edge + 3;
  longint unsigned slot = (third - slot_base_edge + ML_SLOT_CYCLES - 1) / ML_SLOT_CYCLES;
  realtime lead = core_edge_time(fall_edge + 1) - fall_time;
  check(decision_edge(slot) != third || lead >= FeCaptureWindow, $sformatf(
        "fall %.2f ps before a core edge leaves the flush slot open", lead));
  return slot;
endfunction

// Waits until offset ps after the rising core edge of cycle cycle of a sample period, counted
// from the core edge that clk_sample follows. The clock levels FeEdgeMargin earlier are
// returned for check_no_edge.
task automatic wait_sample_phase(int cycle, realtime offset, output logic core_before,
                                 output logic sample_before);
  realtime delay;
  @(posedge clk_sample);
  delay = real'(cycle) * CORE_PERIOD + offset - sample_phase_delay;
  if (delay <= FeEdgeMargin) delay += 13.0 * CORE_PERIOD;
  // The instant is a run-time delay, never zero
  /* verilator lint_off ZERODLY */
  #(delay - FeEdgeMargin);
  /* verilator lint_on ZERODLY */
  core_before   = clk_core;
  sample_before = clk_sample;
  #(FeEdgeMargin);
endtask

// Called FeEdgeMargin after the instant
function automatic void check_no_edge(logic core_before, logic sample_before, string what);
  check(clk_core === core_before && clk_sample === sample_before, $sformatf(
        "%s within %.0f ps of a clock edge", what, FeEdgeMargin));
endfunction

// Gap tracking samples of each restart, summed over the dumps of a channel whose span meets
// that restart alone. The largest sum over channels must equal the count from the flush slot
// to the start.
function automatic void fe_restart_segments(bit [511:0] records[$], fe_restart_t restarts[$]);
  bit [9:0] gap_count[bit [15:0]][longint unsigned];
  int unsigned most[] = new[restarts.size()];
  foreach (records[k]) begin
    bit [15:0] who = {
      records[k][REC_BAND_LSB+:ML_BAND_BITS], records[k][REC_CHANNEL_LSB+:ML_CHANNEL_BITS]
    };
    longint unsigned end_index = longint'(records[k][DUMP_BLOCK_LSB+:16]) * 512 +
        longint'(records[k][DUMP_SAMPLE_LSB+:ML_BLOCK_SAMPLE_BITS]);
    gap_count[who][end_index] = records[k][DUMP_GAP_LSB+:ML_COUNT_SAT_BITS];
  end
  foreach (gap_count[who]) begin
    bit [9:0] counts[longint unsigned] = gap_count[who];
    int unsigned sums[] = new[restarts.size()];
    longint previous_end = -1;
    foreach (counts[end_index]) begin
      int hit = -1;
      foreach (restarts[r])
      if (longint'(end_index) >= longint'(restarts[r].low_slot / 2) &&
            previous_end < longint'(restarts[r].start_slot / 2 + 1)) begin
        check(hit < 0, $sformatf(
              "band %0d channel %0d dump at %0d spans two sample resets",
              who[6:5],
              who[4:0],
              end_index
              ));
        hit = r;
      end
      if (counts[end_index] != 0) begin
        check(hit >= 0, $sformatf(
              "band %0d channel %0d dump at %0d has %0d gaps away from every sample reset",
              who[6:5],
              who[4:0],
              end_index,
              counts[end_index]
              ));
        if (hit >= 0) sums[hit] += counts[end_index];
      end
      previous_end = longint'(end_index);
    end
    foreach (sums[r]) if (sums[r] > most[r]) most[r] = sums[r];
  end
  foreach (restarts[r]) begin
    longint unsigned first_gap = restarts[r].flush_slot;
    check_equal($sformatf("gap tracking samples in the dumps of sample reset %0d", r), most[r],
                (restarts[r].start_slot - 1) / 2 - first_gap / 2 + 1);
    $display("sample reset %0d: %0d gap tracking samples, input slots %0d to %0d", r, most[r],
             first_gap, restarts[r].start_slot - 1);
    segments.push_back('{first_gap, restarts[r].start_slot, restarts[r].rise_index});
  end
endfunction

task automatic test_reset_sample_phase(int seed);
  ml_random random = new(64'(seed));
  fe_restart_t restarts[$];
  bit [31:0] now, value, time_sample, start, block_before, block_after;
  bit [1:0] response;
  longint unsigned last_block, core_cycles, flush_slot;
  longint elapsed_blocks, counted_blocks;
  logic core_before, sample_before;
  int unsigned rises;
  // Fall and rise of each reset: cycle of the sample period and offset after its core edge
  int fall_cycle[3] = '{0, 0, random.range(1, 12)};
  int rise_cycle[3] = '{random.range(1, 12), random.range(1, 5), 0};
  realtime fall_offset[3] = '{
      sample_phase_delay + 15.0,
      sample_phase_delay - 15.0,
      15.0 + real'(random.range(0, 20))
  };
  realtime rise_offset[3] = '{
      CORE_HALF + 100.0 + real'(random.range(0, 700)),
      CORE_PERIOD - 15.0,
      sample_phase_delay + 15.0
  };
  rf = new(64'(seed) + 31);
  bring_up(seed);
  start_traffic(256, 0);
  for (int channel = 0; channel < 3; channel++)
    for (int band = 0; band < ML_BANDS; band++) begin
      ml_kind_e kind = random_kind(band, random);
      firmware.read(REG_BLOCK, now);
      start_sky_channel(band, channel, kind, channel + 7, 1, random, 16'(now + 3));
    end
  run_for_ms(0.3);

  for (int r = 0; r < 3; r++) begin
    run_for_ms(1.1);
    firmware.expect_read(REG_FE_RESTARTS, 32'(r + 1), "FE_RESTARTS before a sample reset");
    firmware.read(REG_BLOCK, block_before);
    core_cycles = memory.cycle;
    firmware.read(time_register(TIME_SAMPLE_OFFSET), time_sample);

    // FALL
    rises = combined_rises.size();
    dump_reader.running = 0;
    firmware.wait_cycles(2 * dump_reader.poll_cycles);
    axil.max_delay = 0;
    wait_sample_phase(fall_cycle[r], fall_offset[r], core_before, sample_before);
    rst_sample_n = 0;
    flush_slot = fe_flush_slot(core_edges, $realtime);
    #(FeEdgeMargin);
    check_no_edge(core_before, sample_before, $sformatf("fall of sample reset %0d", r));
    axil.read(REG_ID, value, response);
    check(response == ML_AXI_RESP_OKAY && value == ML_ID_VALUE, "ID read during a sample reset");
    repeat (random.range(40, 300) * ML_SLOT_CYCLES) @(negedge clk_core);
    firmware.expect_read(REG_FE_RESTARTS, 32'(r + 1), "FE_RESTARTS during a sample reset");
    firmware.read(REG_STATUS, value);
    check(!value[STATUS_RUNNING_BIT], "stream still running during a sample reset");

    // RISE
    wait_sample_phase(rise_cycle[r], rise_offset[r], core_before, sample_before);
    rst_sample_n = 1;
    #(FeEdgeMargin);
    check_no_edge(core_before, sample_before, $sformatf("rise of sample reset %0d", r));
    axil.read(REG_VERSION, value, response);
    check(response == ML_AXI_RESP_OKAY && value == ML_VERSION_VALUE,
          "VERSION read in the first cycle after a sample reset");
    axil.max_delay = 3;
    $display("sample reset %0d: falls %.2f ps and rises %.2f ps after a core edge, clk_sample %.2f",
             r, fall_offset[r], rise_offset[r], sample_phase_delay);
    fork
      dump_reader.run();
    join_none

    // RESTART
    wait_stream_running();
    firmware.expect_read(REG_FE_RESTARTS, 32'(r + 2), "FE_RESTARTS after a sample reset");
    firmware.read(REG_FE_START, start);
    firmware.read(REG_BLOCK, block_after);
    elapsed_blocks = longint'(memory.cycle - core_cycles) / ML_BLOCK_CYCLES;
    counted_blocks = longint'(block_after) - longint'(block_before);
    check(counted_blocks >= elapsed_blocks - 1 && counted_blocks <= elapsed_blocks + 1, $sformatf(
          "BLOCK went from %0d to %0d in %0d core cycles",
          block_before,
          block_after,
          memory.cycle - core_cycles
          ));
    check(restarts.size() == 0 || longint'(start) > restarts[$].start_slot, $sformatf(
          "FE_START %0d not after the previous start", start));
    check_equal("combined reset rises in a sample reset", combined_rises.size(), rises + 1);
    restarts.push_back('{2 * longint'(time_sample), longint'(start), combined_rises.size() - 1,
                         flush_slot});
    firmware.expect_read(REG_FE_GAPS, 0, "FE_GAPS after a sample reset");
    firmware.expect_read(REG_FE_SLIPS, 0, "FE_SLIPS after a sample reset");
    expect_irq_bit(IRQ_STREAM_BIT, 0, "stream after a sample reset");
  end
  run_for_ms(1.1);

  // DUMPS AGAINST THE MODEL
  firmware.read(REG_BLOCK, value);
  last_block = longint'(value) - 2;
  firmware.wait_cycles(3 * ML_BLOCK_CYCLES);
  dump_reader.poll();
  dump_reader.running = 0;
  fe_restart_segments(dump_reader.records, restarts);
  model_run(last_block);
  void'(compare_dumps(dump_reader.records, last_block));
  for (int band = 0; band < ML_BANDS; band++)
    for (int channel = 0; channel < 3; channel++) begin
      firmware.channel_status(band, channel, value);
      check_equal("channel state after the sample resets", value[CHST_STATE_LSB+:RUN_STATE_BITS],
                  RUN_ACTIVE);
    end
  expect_no_loss();
  expect_irq_bit(IRQ_STREAM_BIT, 0, "stream at the end");
endtask

// SAMPLE RESETS AIMED AT FIFO ENTRY 0
// The core reset is released so that every input is decided on the first core edge after a
// clk_sample edge.
task automatic entry_bring_up();
  longint unsigned sample_edge;
  wait (!rst_core_n && !rst_sample_n);
  repeat (20) @(negedge clk_core);
  @(posedge clk_sample);
  sample_edge = core_edges;
  @(negedge clk_core);
  while ((core_edges + 3) % ML_SLOT_CYCLES != (sample_edge + 1) % ML_SLOT_CYCLES)
    @(negedge clk_core);
  release_core_reset();
  check_equal("input decision after a clk_sample edge",
              (slot_base_edge - sample_edge - 1) % ML_SLOT_CYCLES, 0);
  repeat (3) @(negedge clk_core);
  release_sample_reset();
  wait_stream_running();
endtask

task automatic test_reset_sample_entry(int seed);
  ml_random random = new(64'(seed));
  fe_restart_t restarts[$];
  bit [31:0] now, value, time_sample, start, next_start, block_before, block_after, boundary;
  bit [1:0] response;
  bit [3:0] shift[ML_BANDS];
  longint unsigned last_block, core_cycles, slot, decide_edge, fall_edge, flush_slot, written;
  longint elapsed_blocks, counted_blocks;
  logic core_before, sample_before;
  int unsigned rises, fall_samples;
  realtime edge_time, fall_time, sample_time, decide_time;
  // Lead of each fall on the next clk_sample edge, and the core edge after the fall (first or
  // second) that ends the aimed slot
  realtime lead[4];
  int decide_after[4] = '{2, 1, 2, 2};
  rf = new(64'(seed) + 37);
  entry_bring_up();
  lead = '{
      436.0,
      real'(random.range(10, int'(sample_phase_delay) - 10)),
      real'(random.range(600, 1300)),
      real'(random.range(1400, 1900))
  };
  start_traffic(256);

  // DC SHIFTS 0 TO 2
  for (int band = 0; band < ML_BANDS; band++) begin
    shift[band] = 4'((seed + band) % 3);
    firmware.write(REG_FE_BASE + 16'(FE_BAND_STRIDE * band) + REG_FE_CTRL_OFFSET,
                   32'(1) << FE_DC_ENABLE_BIT | 32'(shift[band]) << FE_DC_SHIFT_LSB);
  end
  firmware.commit(boundary);
  for (int band = 0; band < ML_BANDS; band++)
    fe_commits.push_back('{boundary, band, 1'b1, shift[band], 8'(FE_GAIN_RESET)});
  $display("sample entry: DC shifts %0d, %0d and %0d from block %0d", shift[0], shift[1], shift[2],
           boundary);

  for (int channel = 0; channel < 3; channel++)
    for (int band = 0; band < ML_BANDS; band++) begin
      ml_kind_e kind = random_kind(band, random);
      firmware.read(REG_BLOCK, now);
      start_sky_channel(band, channel, kind, channel + 7, 1, random, 16'(now + 3));
    end
  run_for_ms(0.3);

  for (int r = 0; r < 4; r++) begin
    run_for_ms(r == 0 ? 0.5 : 1.1);
    firmware.expect_read(REG_FE_RESTARTS, 32'(r + 1), "FE_RESTARTS before a sample reset");
    firmware.expect_read(REG_FE_GAPS, 0, "FE_GAPS before a sample reset");
    firmware.expect_read(REG_FE_SLIPS, 0, "FE_SLIPS before a sample reset");
    firmware.read(REG_FE_START, start);
    firmware.read(REG_BLOCK, block_before);
    core_cycles = memory.cycle;
    firmware.read(time_register(TIME_SAMPLE_OFFSET), time_sample);
    rises = combined_rises.size();
    dump_reader.running = 0;
    firmware.wait_cycles(2 * dump_reader.poll_cycles);
    axil.max_delay = 0;

    // AIM AT ENTRY 0
    // With no gap or slip, slot n reads entry (n - FE_START) mod 8.
    slot = (core_edges - slot_base_edge) / ML_SLOT_CYCLES + 4;
    slot += (8 - (slot - longint'(start)) % 8) % 8;
    decide_edge = decision_edge(slot);
    do begin
      @(posedge clk_core);
      edge_time = $realtime;
      #1;
    end while (core_edges < decide_edge - 2);
    // The instant is a run-time delay, never zero
    /* verilator lint_off ZERODLY */
    #(edge_time + CORE_PERIOD + sample_phase_delay - lead[r] - FeEdgeMargin - $realtime);
    /* verilator lint_on ZERODLY */
    core_before   = clk_core;
    sample_before = clk_sample;
    #(FeEdgeMargin);

    // FALL
    rst_sample_n = 0;
    fall_time = $realtime;
    fall_edge = core_edges;
    fall_samples = sample_edges;
    flush_slot = fe_flush_slot(fall_edge, fall_time);
    #(FeEdgeMargin);
    check_no_edge(core_before, sample_before, $sformatf("fall of sample reset %0d", r));
    @(posedge clk_sample);
    sample_time = $realtime;
    do begin
      @(posedge clk_core);
      decide_time = $realtime;
      #1;
    end while (core_edges < decide_edge);

    // AIMED WINDOW
    written = longint'(combined_rises[rises-1]) + 2 + slot - longint'(start);
    $display("sample reset %0d: fall %.2f ps before S, S %.2f ps before D, D is edge %0d after it",
             r, sample_time - fall_time, decide_time - sample_time, decide_edge - fall_edge);
    $display("sample reset %0d: input %0d at D reads entry %0d of sample edge %0d, fall after %0d",
             r, slot, (slot - longint'(start)) % 8, written + 1, fall_samples);
    check(core_edges == decide_edge && fall_edge + longint'(decide_after[r]) == decide_edge,
          $sformatf("sample reset %0d: input %0d decided on core edge %0d after the fall, not %0d",
                    r, slot, longint'(decide_edge) - longint'(fall_edge), decide_after[r]));
    check(decide_time - sample_time >= 1.0 && decide_time - sample_time <= 2.0 * CORE_PERIOD,
          $sformatf("sample reset %0d: clk_sample rises %.2f ps before the deciding core edge", r,
                    decide_time - sample_time));
    check(sample_time - fall_time > lead[r] - 1.0 && sample_time - fall_time < lead[r] + 1.0,
          $sformatf("sample reset %0d: fall %.2f ps before clk_sample, aimed at %.2f ps", r,
                    sample_time - fall_time, lead[r]));
    check_equal($sformatf("entry read by slot %0d of sample reset %0d", slot, r),
                (slot - longint'(start)) % 8, 0);
    check(written < longint'(fall_samples), $sformatf(
          "sample reset %0d: the model's sample of slot %0d is not written before the fall", r,
          slot));
    check_equal($sformatf("flush slot of sample reset %0d", r), flush_slot, slot + 1);
    axil.read(REG_ID, value, response);
    check(response == ML_AXI_RESP_OKAY && value == ML_ID_VALUE, "ID read during a sample reset");
    repeat (random.range(200, 500)) @(negedge clk_core);
    firmware.expect_read(REG_FE_RESTARTS, 32'(r + 1), "FE_RESTARTS during a sample reset");
    firmware.read(REG_STATUS, value);
    check(!value[STATUS_RUNNING_BIT], "stream still running during a sample reset");

    // RISE BETWEEN CORE EDGES
    wait_sample_phase(random.range(1, 12), real'(random.range(100, 1700)), core_before,
                      sample_before);
    rst_sample_n = 1;
    #(FeEdgeMargin);
    check_no_edge(core_before, sample_before, $sformatf("rise of sample reset %0d", r));
    axil.max_delay = 3;
    fork
      dump_reader.run();
    join_none

    // RESTART
    wait_stream_running();
    firmware.expect_read(REG_FE_RESTARTS, 32'(r + 2), "FE_RESTARTS after a sample reset");
    firmware.read(REG_FE_START, next_start);
    firmware.read(REG_BLOCK, block_after);
    elapsed_blocks = longint'(memory.cycle - core_cycles) / ML_BLOCK_CYCLES;
    counted_blocks = longint'(block_after) - longint'(block_before);
    check(counted_blocks >= elapsed_blocks - 1 && counted_blocks <= elapsed_blocks + 1, $sformatf(
          "BLOCK went from %0d to %0d in %0d core cycles",
          block_before,
          block_after,
          memory.cycle - core_cycles
          ));
    check(next_start > flush_slot, $sformatf(
          "FE_START %0d not after the flush slot %0d", next_start, flush_slot));
    check_equal("combined reset rises in a sample reset", combined_rises.size(), rises + 1);
    restarts.push_back('{2 * longint'(time_sample), longint'(next_start),
                         combined_rises.size() - 1, flush_slot});
    firmware.expect_read(REG_FE_GAPS, 0, "FE_GAPS after a sample reset");
    firmware.expect_read(REG_FE_SLIPS, 0, "FE_SLIPS after a sample reset");
    expect_irq_bit(IRQ_STREAM_BIT, 0, "stream after a sample reset");
  end
  run_for_ms(1.1);

  // DUMPS AGAINST THE MODEL
  firmware.read(REG_BLOCK, value);
  last_block = longint'(value) - 2;
  firmware.wait_cycles(3 * ML_BLOCK_CYCLES);
  dump_reader.poll();
  dump_reader.running = 0;
  fe_restart_segments(dump_reader.records, restarts);
  model_run(last_block);
  void'(compare_dumps(dump_reader.records, last_block));
  for (int band = 0; band < ML_BANDS; band++)
    for (int channel = 0; channel < 3; channel++) begin
      firmware.channel_status(band, channel, value);
      check_equal("channel state after the sample resets", value[CHST_STATE_LSB+:RUN_STATE_BITS],
                  RUN_ACTIVE);
    end
  firmware.expect_read(REG_FE_RESTARTS, 32'(restarts.size() + 1), "FE_RESTARTS at the end");
  firmware.expect_read(REG_FE_GAPS, 0, "FE_GAPS at the end");
  firmware.expect_read(REG_FE_SLIPS, 0, "FE_SLIPS at the end");
  expect_no_loss();
  expect_irq_bit(IRQ_STREAM_BIT, 0, "stream at the end");
endtask

task automatic run_fe_tests(string name, int seed, output bit found);
  found = 1'b1;
  case (name)
    "fe_notch_start": test_fe_notch_start(seed);
    "reset_sample_phase": test_reset_sample_phase(seed);
    "reset_sample_entry": test_reset_sample_entry(seed);
    default: found = 1'b0;
  endcase
endtask
