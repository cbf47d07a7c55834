function automatic bit [15:0] channel_address(int band, int channel, int offset);
  return REG_CHANNEL_BASE + 16'(band * CHANNEL_BAND_STRIDE) + 16'(channel * CHANNEL_STRIDE) +
      16'(offset);
endfunction

function automatic bit [15:0] ring_address(int ring, bit [15:0] offset);
  return REG_RING_BASE + 16'(ring * RING_STRIDE) + offset;
endfunction

function automatic bit [31:0] cfg_lane(int profile, int dump_ms, int dither_shift, int gate,
                                       bit raw_log);
  return 32'(profile) << CFG_PROFILE_LSB | 32'(dump_ms) << CFG_DUMP_MS_LSB |
      32'(dither_shift) << CFG_DITHER_LSB | 32'(gate) << CFG_GATE_LSB |
      32'(raw_log) << CFG_RAW_LOG_BIT;
endfunction

function automatic bit [15:0] corr_field(int offset, bit pilot, bit gated, bit boc11_only = 0);
  bit [ML_OFFSET_BITS-1:0] field = ML_OFFSET_BITS'(offset);
  return 16'(field) | 16'(pilot) << CORR_ARM_BIT | 16'(gated) << CORR_KIND_BIT |
      16'(boc11_only) << CORR_BOC11_BIT;
endfunction

function automatic bit [15:0] table_address(bit [15:0] offset);
  return REG_TABLE_BASE + offset;
endfunction

typedef struct {
  int        band;
  int        channel;
  bit [3:0]  opcode;
  int        lane;
  bit [31:0] data;
  bit [31:0] arguments[3];
  bit [31:0] result;
  bit [31:0] read_data;
  bit [31:0] block_before;
  bit [31:0] block_after;
} ml_command_log_t;

localparam bit [3:0] SLEW_DONE_MARKER = 4'hF;

class ml_firmware;
  ml_axil_driver          axil;
  semaphore               command_lock;  // CMD_ARG registers are shared by every command
  bit              [31:0] arguments                                                      [3];
  ml_command_log_t        command_log                                                    [$];
  bit              [31:0] table_words                                                    [$];  // as stored, by word index

  function new(ml_axil_driver axil);
    this.axil = axil;
    command_lock = new(1);
  endfunction

  // REGISTER ACCESS
  task write(bit [15:0] address, bit [31:0] data);
    bit [1:0] response;
    axil.write(address, data, response);
    if (response == ML_AXI_RESP_OKAY && address >= REG_CMD_ARG0 && address <= REG_CMD_ARG2)
      arguments[(address-REG_CMD_ARG0)/4] = data;
    check(response == ML_AXI_RESP_OKAY, $sformatf(
          "write 0x%08h to 0x%04h: response %0d", data, address, response));
  endtask

  task read(bit [15:0] address, output bit [31:0] data);
    bit [1:0] response;
    axil.read(address, data, response);
    check(response == ML_AXI_RESP_OKAY, $sformatf("read of 0x%04h: response %0d", address, response
          ));
  endtask

  task expect_read(bit [15:0] address, bit [31:0] expected, string what = "");
    bit [31:0] data;
    read(address, data);
    check_equal($sformatf("%s register 0x%04h", what, address), data, expected);
  endtask

  task write_response(bit [15:0] address, bit [31:0] data, output bit [1:0] response);
    axil.write(address, data, response);
  endtask

  task wait_cycles(int unsigned cycles);
    repeat (cycles) @(negedge axil.vif.clk);
  endtask

  // PROFILES AND COMMIT
  task program_profile(int number, ml_profile profile);
    for (int index = 0; index < PROF_USED_REGS; index++)
      write(REG_PROFILE_BASE + 16'(PROFILE_STRIDE * number + 4 * index), profile.register_value(
            index));
  endtask

  // Returns the boundary B at which the commit took effect
  task commit(output bit [31:0] boundary, input int unsigned timeout_cycles = 40000);
    bit [31:0] control, block_before, block_after, block_done;
    int unsigned polls = 0;
    read(REG_BLOCK, block_before);
    write(REG_CTRL, 32'(1) << CTRL_COMMIT_BIT);
    read(REG_BLOCK, block_after);
    do begin
      wait_cycles(200);
      read(REG_CTRL, control);
      polls++;
    end while (control[CTRL_COMMIT_BIT] && polls * 200 < timeout_cycles);
    read(REG_BLOCK, block_done);
    check(!control[CTRL_COMMIT_BIT], "commit did not take effect");
    boundary = block_before == block_after ? block_after + 1 : block_done;
    check(block_done == boundary, $sformatf(
          "commit requested in block %0d took effect by block %0d", block_after, block_done));
  endtask

  task program_standard_profiles();
    for (int kind = 0; kind < ML_PROFILES; kind++) begin
      ml_profile profile = new(ml_kind_e'(kind));
      program_profile(kind, profile);
    end
  endtask

  // LEGENDRE TABLE
  // Loads the words that cover N + 64 bits from word 0 and reads them back. Firmware loads
  // the table before any channel is put on a Weil profile.
  task load_table(int unsigned words = (L1C_TABLE_BITS + 31) / 32);
    write(table_address(TABLE_INDEX_OFFSET), 0);
    for (int unsigned k = 0; k < words; k++) begin
      bit [31:0] word = legendre_word(k);
      write(table_address(TABLE_DATA_OFFSET), word);
      if (k < table_words.size()) table_words[k] = word;
      else table_words.push_back(word);
    end
    expect_read(table_address(TABLE_INDEX_OFFSET), words % TABLE_WORDS, "TABLE_INDEX");
    write(table_address(TABLE_INDEX_OFFSET), 0);
    for (int unsigned k = 0; k < words; k++)
      expect_read(table_address(TABLE_DATA_OFFSET), table_words[k], $sformatf("table word %0d", k));
  endtask

  // A TABLE_DATA write that must be refused: SLVERR, nothing stored, index unchanged
  task table_write_refused(bit [8:0] index, bit [31:0] data);
    bit [1:0] response;
    bit [31:0] value;
    write(table_address(TABLE_INDEX_OFFSET), 32'(index));
    write_response(table_address(TABLE_DATA_OFFSET), data, response);
    check_equal("TABLE_DATA write response with a Weil channel running", response,
                ML_AXI_RESP_SLVERR);
    expect_read(table_address(TABLE_INDEX_OFFSET), 32'(index), "TABLE_INDEX after a refused write");
    read(table_address(TABLE_STATUS_OFFSET), value);
    check_equal("TABLE_STATUS busy with a Weil channel running", value[TABLE_BUSY_BIT], 1);
    if (index < table_words.size())
      expect_read(table_address(TABLE_DATA_OFFSET), table_words[index], "table word after a refused write");
  endtask

  // CHANNEL COMMANDS
  // Each command waits for its own result in CMD_STATUS, so a band must not be driven by two
  // processes at once.
  task channel_write(int band, int channel, int offset, bit [31:0] data);
    write(channel_address(band, channel, offset), data);
  endtask

  task command(int band, int channel, int offset, bit [31:0] data, output bit [31:0] result,
               input bit [2:0] expected = CMD_OK, input bit [3:0] opcode = 4'hF);
    bit [31:0] previous;
    ml_command_log_t entry;
    int unsigned polls = 0;
    read(REG_CMD_STATUS + 16'(4 * band), previous);
    read(REG_BLOCK, entry.block_before);
    channel_write(band, channel, offset, data);
    do begin
      read(REG_CMD_STATUS + 16'(4 * band), result);
      polls++;
    end while (result[CMDST_COUNT_LSB+:16] == previous[CMDST_COUNT_LSB+:16] && polls < 2000);
    read(REG_BLOCK, entry.block_after);
    entry.band = band;
    entry.channel = channel;
    entry.opcode = opcode;
    entry.lane = offset / 4;
    entry.data = data;
    entry.arguments = arguments;
    entry.result = result;
    entry.read_data = 0;
    command_log.push_back(entry);
    check_equal($sformatf("command count, band %0d channel %0d offset 0x%02h", band, channel, offset
                ), result[CMDST_COUNT_LSB+:16] - previous[CMDST_COUNT_LSB+:16], 1);
    check_equal($sformatf(
                "command status, band %0d channel %0d offset 0x%02h", band, channel, offset),
                result[CMDST_STATUS_LSB+:CMD_STATUS_BITS], expected);
    check_equal("command channel", result[CMDST_CHANNEL_LSB+:ML_CHANNEL_BITS], channel);
    check_equal("command source", result[CMDST_SOURCE_BIT], 0);
    if (opcode != 4'hF) check_equal("command opcode", result[CMDST_OP_LSB+:CMD_OP_BITS], opcode);
  endtask

  task run(int band, int channel, int offset, bit [31:0] data, bit [3:0] opcode,
           bit [2:0] expected = CMD_OK);
    bit [31:0] result;
    command(band, channel, offset, data, result, expected, opcode);
  endtask

  task lane_write(int band, int channel, int lane, bit [31:0] data, bit [2:0] expected = CMD_OK);
    run(band, channel, 4 * lane, data, CMD_WRITE, expected);
  endtask

  // A lane read is a READ command, so it is logged as one.
  task lane_read(int band, int channel, int lane, output bit [31:0] data);
    ml_command_log_t entry;
    read(REG_BLOCK, entry.block_before);
    read(channel_address(band, channel, 4 * lane), data);
    read(REG_BLOCK, entry.block_after);
    read(REG_CMD_STATUS + 16'(4 * band), entry.result);
    entry.band = band;
    entry.channel = channel;
    entry.opcode = CMD_READ;
    entry.lane = lane;
    entry.data = 0;
    entry.arguments = arguments;
    entry.read_data = data;
    command_log.push_back(entry);
  endtask

  task channel_status(int band, int channel, output bit [31:0] status);
    read(channel_address(band, channel, CH_STATUS_OFFSET), status);
  endtask

  task enable(int band, int channel, bit [2:0] expected = CMD_OK);
    run(band, channel, CH_ENABLE_OFFSET, 0, CMD_ENABLE, expected);
  endtask

  task disable_channel(int band, int channel, bit [2:0] expected = CMD_OK);
    run(band, channel, CH_DISABLE_OFFSET, 0, CMD_DISABLE, expected);
  endtask

  task park(int band, int channel, bit [2:0] expected = CMD_OK);
    run(band, channel, CH_PARK_OFFSET, 0, CMD_PARK, expected);
  endtask

  task init(int band, int channel, bit [31:0] carrier_phase, bit [31:0] code_fraction,
            bit [31:0] chip_count, bit [2:0] expected = CMD_OK);
    command_lock.get();
    write(REG_CMD_ARG0, carrier_phase);
    write(REG_CMD_ARG1, code_fraction);
    write(REG_CMD_ARG2, chip_count);
    run(band, channel, CH_INIT_OFFSET, 0, CMD_INIT, expected);
    command_lock.put();
  endtask

  task slew(int band, int channel, bit [31:0] chips, bit [2:0] expected = CMD_OK);
    run(band, channel, CH_SLEW_OFFSET, chips, CMD_SLEW, expected);
  endtask

  task start(int band, int channel, bit [15:0] block, bit [2:0] expected = CMD_OK);
    run(band, channel, CH_START_OFFSET, 32'(block), CMD_START, expected);
  endtask

  task nco(int band, int channel, bit [31:0] carrier_rate, bit [31:0] code_rate, bit [15:0] block,
           bit [2:0] expected = CMD_OK);
    command_lock.get();
    write(REG_CMD_ARG0, carrier_rate);
    write(REG_CMD_ARG1, code_rate);
    run(band, channel, CH_NCO_OFFSET, 32'(block), CMD_NCO, expected);
    command_lock.put();
  endtask

  // Code move in bits 17:16 of the block word
  task nco_move(int band, int channel, bit [31:0] carrier_rate, bit [31:0] code_rate,
                bit [15:0] block, bit [1:0] move, bit [2:0] expected = CMD_OK);
    command_lock.get();
    write(REG_CMD_ARG0, carrier_rate);
    write(REG_CMD_ARG1, code_rate);
    run(band, channel, CH_NCO_OFFSET, 32'(block) | 32'(move) << NCO_MOVE_LSB, CMD_NCO, expected);
    command_lock.put();
  endtask

  task overlay_request(int band, int channel, int unsigned bit_index, bit [15:0] epoch,
                       bit [2:0] expected = CMD_OK);
    run(band, channel, CH_OVERLAY_OFFSET, 32'(epoch) << OVL_EPOCH_LSB | 32'(bit_index),
        CMD_OVERLAY, expected);
  endtask

  // Marks in the command log that the slew engine is known to be idle again
  task log_marker(int band, int channel);
    ml_command_log_t entry;
    read(REG_BLOCK, entry.block_before);
    entry.block_after = entry.block_before;
    entry.band = band;
    entry.channel = channel;
    entry.opcode = SLEW_DONE_MARKER;
    entry.lane = 0;
    entry.data = 0;
    entry.arguments = arguments;
    entry.result = 0;
    entry.read_data = 0;
    command_log.push_back(entry);
  endtask

  task wait_state(int band, int channel, bit [2:0] state, int unsigned timeout_cycles = 200000);
    bit [31:0] status;
    int unsigned waited = 0;
    forever begin
      channel_status(band, channel, status);
      if (status[CHST_STATE_LSB+:RUN_STATE_BITS] == state) begin
        if (state == RUN_PARKED || state == RUN_DISABLED) log_marker(band, channel);
        break;
      end
      if (waited > timeout_cycles) begin
        fail($sformatf(
             "band %0d channel %0d stays in state %0d, expected %0d",
             band,
             channel,
             status[2:0],
             state
             ));
        break;
      end
      wait_cycles(64);
      waited += 64;
    end
  endtask

  task block_number(output bit [31:0] block);
    read(REG_BLOCK, block);
  endtask

  task wait_block(bit [31:0] block);
    bit [31:0] now;
    forever begin
      read(REG_BLOCK, now);
      if ($signed(now - block) >= 0) break;
      wait_cycles(500);
    end
  endtask

  // Configure, enable, init and start one channel; rates go in as a pending update first.
  // A start block less than two blocks ahead is moved to two blocks ahead, so the block of
  // activation never depends on when the command executes. CFG is written while the channel
  // is still disabled, because a parked channel refuses a change of its profile.
  task setup_channel(int band, int channel, bit [31:0] cfg, bit [31:0] corr[4],
                     bit [26:0] init_state[ML_LFSRS], bit [31:0] carrier_rate, bit [31:0] code_rate,
                     bit [31:0] carrier_phase, bit [31:0] code_fraction, bit [31:0] chip_count,
                     bit [31:0] slew_chips, bit [15:0] start_block,
                     bit write_weil = 0, bit [31:0] weil_lane = 0);
    bit [31:0] now;
    lane_write(band, channel, CTX_LANE_CFG, cfg);
    enable(band, channel);
    lane_write(band, channel, CTX_LANE_INIT0, 32'(init_state[0]));
    lane_write(band, channel, CTX_LANE_INIT1, 32'(init_state[1]));
    lane_write(band, channel, CTX_LANE_INIT2, 32'(init_state[2]));
    if (write_weil) lane_write(band, channel, CTX_LANE_WEIL, weil_lane);
    for (int k = 0; k < 4; k++) lane_write(band, channel, 4 + k, corr[k]);
    nco(band, channel, carrier_rate, code_rate, 0);
    init(band, channel, carrier_phase, code_fraction, chip_count);
    wait_state(band, channel, RUN_PARKED);
    if (slew_chips != 0) begin
      slew(band, channel, slew_chips);
      wait_state(band, channel, RUN_PARKED);
    end
    read(REG_BLOCK, now);
    if (16'(start_block - now[15:0]) < 2 || 16'(start_block - now[15:0]) >= 16'h8000)
      start_block = now[15:0] + 2;
    start(band, channel, start_block);
  endtask

  // The same for a channel on a Weil profile, with its four code lanes
  task setup_l1c_channel(int band, int channel, bit [31:0] cfg, bit [31:0] corr[4],
                         ml_l1c_code_t code, bit [31:0] carrier_rate, bit [31:0] code_rate,
                         bit [31:0] carrier_phase, bit [31:0] code_fraction,
                         bit [31:0] chip_count, bit [31:0] slew_chips, bit [15:0] start_block);
    int numbers[ML_LFSRS] = '{CTX_LANE_INIT0, CTX_LANE_INIT1, CTX_LANE_INIT2};
    bit [26:0] lanes[ML_LFSRS];
    for (int k = 0; k < ML_LFSRS; k++) lanes[k] = 27'(l1c_lane(code, numbers[k]));
    setup_channel(band, channel, cfg, corr, lanes, carrier_rate, code_rate, carrier_phase,
                  code_fraction, chip_count, slew_chips, start_block, 1,
                  l1c_lane(code, CTX_LANE_WEIL));
  endtask
endclass
