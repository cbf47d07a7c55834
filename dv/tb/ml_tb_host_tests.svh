// REGISTER MAP TABLES
typedef struct {
  bit [15:0] address;
  bit [31:0] reset_value;
  bit [31:0] mask;
  string     name;
} ml_rw_register_t;

function automatic void rw_registers(ref ml_rw_register_t table_out[$]);
  bit [31:0] profile_masks[PROF_USED_REGS] = '{
      32'h07FF_FFFF,
      32'h07FF_FFFF,
      32'h07FF_FFFF,
      32'h000F_FFFF,
      32'h0000_3FFF,
      32'h0000_1FFF,
      32'h0000_073F,
      32'h0000_1F1F,
      32'h001F_3FFF,
      32'h1F0F_FFFF,
      32'h1F0F_FFFF,
      32'h3FFF_7FFF,
      32'hFFFF_FFFF,
      32'h07FF_0001
  };
  table_out.delete();
  table_out.push_back('{REG_IRQ_ENABLE, 0, (32'(1) << IRQ_BITS) - 1, "IRQ_ENABLE"});
  table_out.push_back('{REG_CMD_ARG0, 0, 32'hFFFF_FFFF, "CMD_ARG0"});
  table_out.push_back('{REG_CMD_ARG1, 0, 32'hFFFF_FFFF, "CMD_ARG1"});
  table_out.push_back('{REG_CMD_ARG2, 0, 32'hFFFF_FFFF, "CMD_ARG2"});
  for (int band = 0; band < ML_BANDS; band++) begin
    bit [15:0] base = REG_FE_BASE + 16'(FE_BAND_STRIDE * band);
    table_out.push_back('{base + REG_FE_CTRL_OFFSET,
                        32'(1) << FE_DC_ENABLE_BIT | 32'(FE_DC_SHIFT_RESET) << FE_DC_SHIFT_LSB,
                        32'h0000_00F1, $sformatf("FE_CTRL%0d", band)});
    table_out.push_back('{base + REG_FE_GAIN_OFFSET, FE_GAIN_RESET, 32'h0000_00FF,
                        $sformatf("FE_GAIN%0d", band)});
  end
  for (int profile = 0; profile < ML_PROFILES; profile++)
  for (int index = 0; index < PROF_USED_REGS; index++)
  table_out.push_back('{REG_PROFILE_BASE + 16'(PROFILE_STRIDE * profile + 4 * index), 0,
                      profile_masks[index], $sformatf("PROFILE%0d+%0d", profile, index)});
  for (int ring = 0; ring < ML_RINGS; ring++) begin
    table_out.push_back('{ring_address(ring, RING_ADDR_OFFSET), 0, 32'hFFFF_FFC0,
                        $sformatf("R_ADDR%0d", ring)});
    table_out.push_back('{ring_address(ring, RING_MARK_OFFSET), 0, 32'h0000_FFFF,
                        $sformatf("R_MARK%0d", ring)});
  end
endfunction

task automatic check_header_map();
  int unsigned entries;
  entries = ml_header_entries();
  check(entries != 0, "register header lists no entries");
  for (int unsigned index = 0; index < entries; index++) begin
    string name = ml_header_name(index);
    longint unsigned expected;
    bit known = map_value(name, expected);
    check(known, $sformatf("header entry %s has no counterpart in the register map", name));
    if (known) check_equal($sformatf("header %s", name), ml_header_value(index), expected);
  end
  check(ml_header_missing() == 0, "register header not found");

  // RECORD HELPERS OF THE HEADER
  for (int trial = 0; trial < 20; trial++) begin
    bit [511:0] record;
    for (int word = 0; word < 16; word++) record[32*word+:32] = $urandom;
    check_equal("header dump block field", ml_header_record_field(record, DUMP_BLOCK_LSB, 16),
                record[DUMP_BLOCK_LSB+:16]);
    check_equal("header dump epoch field", ml_header_record_field(record, DUMP_EPOCH_LSB, 16),
                record[DUMP_EPOCH_LSB+:16]);
    check_equal("header generation field", ml_header_record_field(record, REC_GENERATION_LSB, 4),
                record[REC_GENERATION_LSB+:4]);
    for (int k = 0; k < ML_CORRELATORS; k++) begin
      check_equal($sformatf("header correlator %0d I", k), 32'(ml_header_dump_corr(record, k, 0)),
                  32'(signed'(record[DUMP_CORR_LSB+DUMP_CORR_STRIDE*k+:ML_ACC_BITS])));
      check_equal($sformatf("header correlator %0d Q", k), 32'(ml_header_dump_corr(record, k, 1)),
                  32'(signed'(record[DUMP_CORR_LSB+ML_ACC_BITS+DUMP_CORR_STRIDE*k+:ML_ACC_BITS])));
    end
  end
endtask

// HOST REGISTERS
task automatic test_host_regs(int seed);
  ml_rw_register_t registers[$];
  ml_random random = new(64'(seed));
  bit [31:0] value, previous;
  bit [1:0] response;
  bit [15:0] count_before, count_after;
  bit early;
  bit [15:0] read_only[5] = '{REG_ID, REG_VERSION, REG_FE_START, REG_FE_RESTARTS, REG_DUMP_DROPS};
  bit [15:0] undefined[7] = '{16'h001C, 16'h003C, 16'h004C, 16'h005C, 16'h006C, 16'h0078, 16'h00FC};
  bit [15:0] unit_pages[7] = '{
      REG_FE_UNIT_BASE,
      REG_FE_UNIT_BASE + 16'(FE_UNIT_STRIDE),
      REG_FE_UNIT_BASE + 16'(2 * FE_UNIT_STRIDE),
      REG_LOOP_BASE,
      REG_SYMBOL_BASE,
      REG_ACQ_BASE,
      REG_TIME_BASE
  };

  check_header_map();
  bring_up(seed);

  // IDENTITY
  firmware.expect_read(REG_ID, ML_ID_VALUE, "ID");
  firmware.expect_read(REG_VERSION, ML_VERSION_VALUE, "VERSION");
  for (int low = 1; low < 4; low++)
    firmware.expect_read(REG_ID + 16'(low), ML_ID_VALUE, "ID bits 1:0");

  // RESET VALUES
  rw_registers(registers);
  foreach (registers[index])
    firmware.expect_read(registers[index].address, registers[index].reset_value, {
                         registers[index].name, " reset"});
  firmware.expect_read(REG_CTRL, 0, "CTRL reset");
  firmware.expect_read(REG_IRQ_STATUS, 0, "IRQ_STATUS reset");
  for (int band = 0; band < ML_BANDS; band++) begin
    firmware.expect_read(REG_OVERRUNS + 16'(4 * band), 0, "OVERRUNS reset");
    firmware.expect_read(REG_CMD_STATUS + 16'(4 * band), 0, "CMD_STATUS reset");
    firmware.expect_read(REG_CMD_REJECTS + 16'(4 * band), 0, "CMD_REJECTS reset");
  end
  firmware.expect_read(REG_DUMP_DROPS, 0, "DUMP_DROPS reset");
  firmware.expect_read(REG_STALE_DROPS, 0, "STALE_DROPS reset");
  firmware.expect_read(REG_FE_GAPS, 0, "FE_GAPS after start");
  firmware.expect_read(REG_FE_SLIPS, 0, "FE_SLIPS after start");
  firmware.expect_read(REG_FE_RESTARTS, 1, "FE_RESTARTS after the first start");
  for (int ring = 0; ring < ML_RINGS; ring++) begin
    firmware.expect_read(ring_address(ring, RING_SIZE_OFFSET), 0, "R_SIZE reset");
    firmware.expect_read(ring_address(ring, RING_WRITE_OFFSET), 0, "R_WRITE reset");
    firmware.expect_read(ring_address(ring, RING_READ_OFFSET), 0, "R_READ reset");
    firmware.expect_read(ring_address(ring, RING_CTRL_OFFSET), 0, "R_CTRL reset");
    firmware.expect_read(ring_address(ring, RING_STATUS_OFFSET), 0, "R_STATUS reset");
    firmware.expect_read(ring_address(ring, RING_DROPS_OFFSET), 0, "R_DROPS reset");
  end
  for (int band = 0; band < ML_BANDS; band++)
    for (int channel = 0; channel < ML_CHANNELS; channel++)
      firmware.expect_read(channel_address(band, channel, CH_STATUS_OFFSET), 0, "CH_STATUS reset");

  // READ-BACK OF EVERY RW REGISTER
  for (int pass = 0; pass < 3; pass++) begin
    bit [31:0] written[$];
    foreach (registers[index]) begin
      bit [31:0] pattern = pass == 0 ? 32'hFFFF_FFFF : pass == 1 ? 32'h0 : random.next();
      written.push_back(pattern);
      firmware.write(registers[index].address, pattern);
    end
    foreach (registers[index])
    firmware.expect_read(registers[index].address, written[index] & registers[index].mask, {
                         registers[index].name, " read-back"});
  end

  // RING SIZE AND READ INDEX
  for (int ring = 1; ring < ML_RINGS; ring++) begin
    bit [31:0] size = random.range(RING_SIZE_MIN, 65535);
    bit [31:0] index = random.range(0, size - 1);
    firmware.write(ring_address(ring, RING_SIZE_OFFSET), size);
    firmware.expect_read(ring_address(ring, RING_SIZE_OFFSET), size, "R_SIZE read-back");
    firmware.write(ring_address(ring, RING_READ_OFFSET), index);
    firmware.expect_read(ring_address(ring, RING_READ_OFFSET), index, "R_READ read-back");
    expect_response(1, ring_address(ring, RING_READ_OFFSET), ML_AXI_RESP_SLVERR, size);
    firmware.expect_read(ring_address(ring, RING_READ_OFFSET), index,
                         "R_READ after a refused write");
    firmware.write(ring_address(ring, RING_CTRL_OFFSET), 1);
    firmware.expect_read(ring_address(ring, RING_CTRL_OFFSET), 1, "R_CTRL read-back");
    firmware.expect_read(ring_address(ring, RING_WRITE_OFFSET), index, "R_WRITE after enable");
    firmware.write(ring_address(ring, RING_CTRL_OFFSET), 0);
  end
  firmware.write(ring_address(1, RING_SIZE_OFFSET), 10);
  firmware.write(ring_address(1, RING_READ_OFFSET), 7);
  firmware.write(ring_address(1, RING_SIZE_OFFSET), 5);
  expect_response(1, ring_address(1, RING_CTRL_OFFSET), ML_AXI_RESP_SLVERR, 32'd1);
  firmware.expect_read(ring_address(1, RING_CTRL_OFFSET), 0,
                       "R_CTRL after enable with R_READ too high");

  // PARTIAL STROBES
  firmware.write(REG_CMD_ARG0, 32'h1234_5678);
  for (int strobe = 0; strobe < 15; strobe++)
    expect_response(1, REG_CMD_ARG0, ML_AXI_RESP_SLVERR, 32'hFFFF_FFFF, 4'(strobe));
  firmware.expect_read(REG_CMD_ARG0, 32'h1234_5678, "CMD_ARG0 after partial writes");

  // ADDRESS AND DATA PHASES ALONE
  axil.write_split(REG_CMD_ARG1, 32'hCAFE_0001, 12, 0, response, early);
  check(!early, "write accepted with the address phase alone");
  check_equal("split write response", response, ML_AXI_RESP_OKAY);
  axil.write_split(REG_CMD_ARG1, 32'hCAFE_0002, 12, 1, response, early);
  check(!early, "write accepted with the data phase alone");
  firmware.expect_read(REG_CMD_ARG1, 32'hCAFE_0002, "CMD_ARG1 after split writes");

  // READ-ONLY REGISTERS IGNORE WRITES
  foreach (read_only[index]) begin
    bit [15:0] address = read_only[index];
    firmware.read(address, previous);
    firmware.write(address, ~previous);
    firmware.expect_read(address, previous, "read-only after write");
  end
  firmware.write(ring_address(0, RING_WRITE_OFFSET), 32'h5);
  firmware.expect_read(ring_address(0, RING_WRITE_OFFSET), 0, "R_WRITE after write");

  // UNDEFINED ADDRESSES
  foreach (undefined[index]) expect_slverr(undefined[index]);
  for (int band = 0; band < 4; band++) begin
    expect_slverr(REG_FE_BASE + 16'(FE_BAND_STRIDE * band + 8));
    expect_slverr(REG_FE_BASE + 16'(FE_BAND_STRIDE * band + 12));
  end
  expect_slverr(REG_FE_BASE + 16'(FE_BAND_STRIDE * 3));
  for (int profile = 0; profile < ML_PROFILES; profile++)
    for (int index = PROF_USED_REGS; index < PROFILE_REGS; index++)
      expect_slverr(REG_PROFILE_BASE + 16'(PROFILE_STRIDE * profile + 4 * index));
  expect_slverr(16'h02FC);
  expect_slverr(ring_address(3, RING_ADDR_OFFSET));
  expect_slverr(16'h05FC);

  // UNIT PAGES
  // Each unit page answers at its first register and refuses its last word.
  foreach (unit_pages[index]) begin
    bit [15:0] page = unit_pages[index];
    bit [15:0] last = page + (index < ML_BANDS ? 16'(FE_UNIT_STRIDE - 4) : 16'h00FC);
    expect_response(0, page, ML_AXI_RESP_OKAY);
    expect_slverr(last);
  end
  expect_slverr(REG_FE_UNIT_BASE + 16'(ML_BANDS * FE_UNIT_STRIDE));
  expect_slverr(REG_FE_UNIT_BASE + 16'h00FC);
  expect_slverr(REG_TABLE_BASE + 16'h000C);
  expect_slverr(REG_TABLE_BASE + 16'h00FC);
  expect_slverr(16'h0B00);
  expect_slverr(16'h7FFC);

  // CHANNELS 24 TO 31 AND BAND 3
  for (int channel = ML_CHANNELS; channel < 32; channel++) begin
    expect_slverr(channel_address(0, channel, CH_STATUS_OFFSET));
    expect_slverr(channel_address(2, channel, 0));
  end
  expect_slverr(channel_address(3, 0, 0));
  expect_slverr(channel_address(3, 5, CH_STATUS_OFFSET));
  expect_slverr(channel_address(3, 23, CH_ENABLE_OFFSET));
  expect_slverr(channel_address(1, 3, 16'h00A4));
  expect_slverr(channel_address(1, 3, 16'h00E8));
  expect_slverr(channel_address(1, 3, 16'h00FC));

  // DYNAMIC LANES
  command_count(1, count_before);
  for (int lane = CTX_CONFIG_LANES; lane < CTX_LANE_WEIL; lane += random.range(1, 5))
    expect_response(1, channel_address(1, 7, 4 * lane), ML_AXI_RESP_SLVERR);
  command_count(1, count_after);
  check_equal("commands after dynamic-lane writes", count_after, count_before);

  // WRITE-ONLY CHANNEL REGISTERS READ AS ZERO
  for (int offset = CH_ENABLE_OFFSET; offset <= CH_OVERLAY_OFFSET; offset += 4)
    firmware.expect_read(channel_address(2, 11, offset), 0, "write-only channel register");
  command_count(2, count_after);
  firmware.expect_read(channel_address(2, 11, CH_STATUS_OFFSET), 0, "CH_STATUS after reads");

  // CONFIGURATION LANES OF A DISABLED CHANNEL
  begin
    bit [31:0] cfg = cfg_lane(KIND_CA, 5, 3, 40, 1);
    firmware.lane_write(0, 4, CTX_LANE_CFG, cfg);
    firmware.lane_write(0, 4, CTX_LANE_INIT0, 32'h07AB_CDEF);
    firmware.lane_write(0, 4, CTX_LANE_INIT1, 32'h0000_0155);
    firmware.lane_write(0, 4, CTX_LANE_INIT2, 32'h0400_0001);
    firmware.lane_write(0, 4, 4, {corr_field(-512, 1, 1), corr_field(512, 0, 0)});
    firmware.lane_write(0, 4, 7, {corr_field(-3, 0, 1), corr_field(77, 1, 0)});
    firmware.lane_read(0, 4, CTX_LANE_CFG, value);
    check_equal("CFG lane read-back", value, cfg);
    firmware.lane_read(0, 4, CTX_LANE_INIT0, value);
    check_equal("INIT0 lane read-back", value, 32'h07AB_CDEF);
    firmware.lane_read(0, 4, CTX_LANE_INIT2, value);
    check_equal("INIT2 lane read-back", value, 32'h0400_0001);
    firmware.lane_read(0, 4, 4, value);
    check_equal("CORR lane read-back", value, {corr_field(-512, 1, 1), corr_field(512, 0, 0)});
    firmware.lane_read(0, 4, 7, value);
    check_equal("CORR lane 7 read-back", value, {corr_field(-3, 0, 1), corr_field(77, 1, 0)});
  end

  // INTERRUPT STATUS, ENABLE AND LINE
  firmware.write(REG_IRQ_ENABLE, 0);
  clear_irq(32'hFFFF_FFFF);
  firmware.park(1, 9, CMD_BAD_STATE);
  expect_irq_bit(IRQ_REJECT_LSB + 1, 1, "rejected command");
  check_irq_line("status set, enable clear");
  firmware.write(REG_IRQ_ENABLE, 32'(1) << (IRQ_REJECT_LSB + 1));
  check_irq_line("status and enable set");
  check(irq === 1'b1, "irq low with an enabled status bit");
  clear_irq(32'(1) << (IRQ_REJECT_LSB + 0));
  expect_irq_bit(IRQ_REJECT_LSB + 1, 1, "W1C of another bit");
  clear_irq(32'(1) << (IRQ_REJECT_LSB + 1));
  expect_irq_bit(IRQ_REJECT_LSB + 1, 0, "after W1C");
  check_irq_line("after W1C");
  check(irq === 1'b0, "irq high after W1C");
  firmware.expect_read(REG_CMD_REJECTS + 16'(4), 1, "CMD_REJECTS band 1");
  firmware.write(REG_IRQ_ENABLE, 0);
endtask

// COMMIT
task automatic test_host_commit(int seed);
  ml_random random = new(64'(seed));
  bit [31:0] block_before, block_after, control, status, value;
  bit [31:0] gains[ML_BANDS];
  int unsigned polls;
  bring_up(seed);
  clear_irq(32'hFFFF_FFFF);
  firmware.write(REG_IRQ_ENABLE, 32'(1) << IRQ_COMMIT_BIT);

  for (int round = 0; round < 4; round++) begin
    bit [31:0] last_block_pending = 0, first_block_done = 0;
    bit [31:0] taps = 32'(random.next()) & 32'h07FF_FFFF;

    // SHADOW WRITES READ BACK AT ONCE
    for (int band = 0; band < ML_BANDS; band++) begin
      gains[band] = random.range(1, 255);
      firmware.write(REG_FE_BASE + 16'(FE_BAND_STRIDE * band) + REG_FE_GAIN_OFFSET, gains[band]);
      firmware.expect_read(REG_FE_BASE + 16'(FE_BAND_STRIDE * band) + REG_FE_GAIN_OFFSET,
                           gains[band], "FE_GAIN shadow");
    end
    firmware.write(REG_PROFILE_BASE + 16'(PROFILE_STRIDE * (round % ML_PROFILES)), taps);
    check_irq_line("previous commit");

    // REQUEST AND WAIT FOR THE BOUNDARY
    firmware.read(REG_BLOCK, block_before);
    firmware.write(REG_CTRL, 1);
    if (round == 2) firmware.write(REG_CTRL, 1);  // merged with the pending one
    firmware.read(REG_BLOCK, block_after);
    firmware.read(REG_CTRL, control);
    firmware.read(REG_STATUS, status);
    check(control[CTRL_COMMIT_BIT] == 1 && status[STATUS_COMMIT_BIT] == 1,
          "commit not pending right after the request");
    firmware.expect_read(REG_PROFILE_BASE + 16'(PROFILE_STRIDE * (round % ML_PROFILES)), taps,
                         "profile shadow during commit");
    polls = 0;
    forever begin
      bit [31:0] block_now;
      firmware.read(REG_BLOCK, block_now);
      firmware.read(REG_CTRL, control);
      if (control[CTRL_COMMIT_BIT]) last_block_pending = block_now;
      else begin
        firmware.read(REG_BLOCK, first_block_done);
        break;
      end
      polls++;
      if (polls > 2000) break;
    end
    check(!control[CTRL_COMMIT_BIT], "commit never took effect");
    check(
        last_block_pending - block_after <= 1, $sformatf(
        "commit still pending in block %0d, requested in block %0d", last_block_pending, block_after
        ));
    check(first_block_done != block_before, $sformatf(
          "commit took effect within block %0d, previous its boundary", block_before));
    firmware.read(REG_STATUS, status);
    check(!status[STATUS_COMMIT_BIT], "STATUS commit bit still set");
    expect_irq_bit(IRQ_COMMIT_BIT, 1, "commit took effect");
    check(irq === 1'b1, "irq low with the commit bit enabled");
    clear_irq(32'(1) << IRQ_COMMIT_BIT);
    expect_irq_bit(IRQ_COMMIT_BIT, 0, "commit bit cleared");
    for (int band = 0; band < ML_BANDS; band++)
    firmware.expect_read(REG_FE_BASE + 16'(FE_BAND_STRIDE * band) + REG_FE_GAIN_OFFSET, gains[band],
                         "FE_GAIN after commit");
    firmware.wait_cycles(random.range(0, ML_BLOCK_CYCLES));
  end

  // NO SPURIOUS COMMIT
  firmware.wait_cycles(3 * ML_BLOCK_CYCLES);
  expect_irq_bit(IRQ_COMMIT_BIT, 0, "no commit requested");
  firmware.write(REG_IRQ_ENABLE, 0);

  // EFFECT AT THE BOUNDARY
  // A secondary code on the C/A profile and new gains reach active channels at the
  // committed boundary; the model applies them at the same one.
  rf = new(64'(seed) + 3);
  start_traffic(64);
  for (int band = 0; band < ML_BANDS; band++) begin
    bit [31:0] now;
    firmware.read(REG_BLOCK, now);
    start_sky_channel(band, 0, band == ML_BAND_L5 ? KIND_L5 : KIND_CA, 4, 1, random, 16'(now + 2));
  end
  run_for_ms(1.2);
  begin
    ml_profile_commit_t entry = profile_commits[$];
    bit [31:0] boundary;
    longint unsigned last_block;
    entry.registers[KIND_CA][PROF_SEC0] = 32'h0000_0006 | 32'(4) << PSEC_LENGTH_LSB;
    firmware.write(REG_PROFILE_BASE + 16'(PROFILE_STRIDE * KIND_CA + 4 * PROF_SEC0),
                   entry.registers[KIND_CA][PROF_SEC0]);
    for (int band = 0; band < ML_BANDS; band++) begin
      gains[band] = random.range(40, 140);
      firmware.write(REG_FE_BASE + 16'(FE_BAND_STRIDE * band) + REG_FE_GAIN_OFFSET, gains[band]);
    end
    firmware.commit(boundary);
    entry.boundary = boundary;
    profile_commits.push_back(entry);
    for (int band = 0; band < ML_BANDS; band++)
    fe_commits.push_back('{boundary, band, 1'b1, 4'(FE_DC_SHIFT_RESET), 8'(gains[band])});
    $display("commit: secondary code and gains at block %0d", boundary);
    run_for_ms(1.5);
    stop_traffic_and_compare(last_block);
  end
endtask
