// COMMAND HOLD AFTER A CORE RESET
// Cycle k after a core reset is the core cycle that begins k + 2 rising edges
// after rst_core_n rises, because the synchronizer takes two edges.
typedef struct {
  int        band;
  int        channel;
  bit [3:0]  opcode;
  int        lane;
  bit [31:0] data;
} ml_hold_command_t;

longint unsigned hold_base_edge;
ml_hold_command_t hold_queued[ML_BANDS][$];

function automatic int hold_cycle();
  return int'(longint'(core_edges) - longint'(hold_base_edge));
endfunction

task automatic hold_release_core();
  release_core_reset();
  hold_base_edge = core_edges + 2;
endtask

// One channel write, with the cycle of its response handshake
task automatic hold_write(ml_hold_command_t command, output int answered);
  bit [15:0] address;
  if (command.opcode == CMD_WRITE)
    address = channel_address(command.band, command.channel, 4 * command.lane);
  else if (command.opcode == CMD_ENABLE)
    address = channel_address(command.band, command.channel, CH_ENABLE_OFFSET);
  else address = channel_address(command.band, command.channel, CH_DISABLE_OFFSET);
  firmware.write(address, command.data);
  answered = hold_cycle() - 1;
  hold_queued[command.band].push_back(command);
endtask

// Commands written right after the core reset are checked against one band
// model a band once the hold is over.
task automatic hold_after_reset(ml_random random, string what);
  ml_model_pkg::ml_band_model models[ML_BANDS];
  ml_model_pkg::ml_command model_command;
  ml_hold_command_t command;
  bit [RESULT_BITS-1:0] result;
  bit [31:0] value;
  bit [31:0] config_value;
  int channel[ML_BANDS];
  int profile;
  int dither;
  int gate;
  int answered;
  int first_answer;
  int early_writes;
  int status_cycle;
  int read_cycle;

  for (int band = 0; band < ML_BANDS; band++) begin
    models[band] = new(band);
    hold_queued[band].delete();
    channel[band] = int'(random.range(0, ML_CHANNELS - 1));
  end
  profile = int'(random.range(0, ML_PROFILES - 1));
  dither = int'(random.range(0, ML_DITHER_SHIFT_MAX));
  gate = int'(random.range(1, 255));
  config_value = cfg_lane(profile, 20, dither, gate, 0);
  early_writes = 0;

  // QUEUED IN THE HOLD
  // The host port runs without random delays here, so that the writes reach
  // the scheduler as early as the port allows.
  axil.max_delay = 0;
  axil.ready_percent = 100;
  hold_release_core();
  hold_write('{0, channel[0], CMD_ENABLE, 0, 0}, first_answer);
  if (first_answer < ML_GEN_CLEAR_CYCLES) early_writes++;
  firmware.read(channel_address(0, channel[0], CH_STATUS_OFFSET), value);
  status_cycle = hold_cycle() - 1;
  check(status_cycle <= ML_GEN_CLEAR_CYCLES + 1, $sformatf(
        "%s: CH_STATUS read ended in cycle %0d, after the hold", what, status_cycle));
  if (status_cycle <= ML_GEN_CLEAR_CYCLES + 1)
    check_equal($sformatf("%s: CH_STATUS read in cycle %0d during the hold", what, status_cycle),
                value, 0);
  hold_write('{0, channel[0], CMD_WRITE, CTX_LANE_CFG, config_value}, answered);
  if (answered < ML_GEN_CLEAR_CYCLES) early_writes++;
  hold_write('{1, channel[1], CMD_ENABLE, 0, 0}, answered);
  if (answered < ML_GEN_CLEAR_CYCLES) early_writes++;
  $display(
      "%s: first channel write answered in cycle %0d, %0d before cycle %0d, CH_STATUS read in cycle %0d",
      what, first_answer, early_writes, ML_GEN_CLEAR_CYCLES, status_cycle);
  check(early_writes >= 2, $sformatf("%s: only %0d commands queued in the hold", what, early_writes
        ));

  // QUEUED AFTER THE HOLD
  axil.max_delay = 3;
  axil.ready_percent = 75;
  hold_write('{2, channel[2], CMD_ENABLE, 0, 0}, answered);
  firmware.read(channel_address(0, channel[0], 4 * CTX_LANE_CFG), value);
  read_cycle = hold_cycle() - 1;
  check(read_cycle > ML_GEN_CLEAR_CYCLES, $sformatf(
        "%s: lane read answered in cycle %0d, inside the hold", what, read_cycle));
  check_equal($sformatf("%s: CFG read back after its queued write", what), value, config_value);
  hold_write('{1, channel[1], CMD_DISABLE, 0, 0}, answered);
  firmware.wait_cycles(100);

  // AGAINST THE MODEL
  for (int band = 0; band < ML_BANDS; band++) begin
    while (hold_queued[band].size() > 0) begin
      command = hold_queued[band].pop_front();
      model_command = new();
      model_command.op = command.opcode;
      model_command.channel = command.channel;
      model_command.lane = command.lane;
      model_command.data = command.data;
      model_command.arg[2] = command.data;
      result = models[band].command(model_command);
      if (band == 0 && command.opcode == CMD_WRITE) begin
        model_command = new();
        model_command.op = CMD_READ;
        model_command.channel = command.channel;
        model_command.lane = command.lane;
        result = models[band].command(model_command);
        check_equal($sformatf("%s: model READ of CFG", what), result[RESULT_DATA_LSB+:32],
                    config_value);
      end
    end
    firmware.read(REG_CMD_STATUS + 16'(4 * band), value);
    check_equal($sformatf("%s: CMD_STATUS of band %0d", what, band), value,
                models[band].last_status);
    firmware.read(REG_CMD_REJECTS + 16'(4 * band), value);
    check_equal($sformatf("%s: CMD_REJECTS of band %0d", what, band), value, models[band].rejects);
    for (int other = 0; other < ML_BANDS; other++) begin
      firmware.read(channel_address(band, channel[other], CH_STATUS_OFFSET), value);
      check_equal($sformatf("%s: CH_STATUS of band %0d channel %0d", what, band, channel[other]),
                  value, models[band].status_word(channel[other]));
    end
  end
endtask

task automatic test_reset_command_hold(int seed);
  ml_random random = new(64'(seed));
  wait (!rst_core_n && !rst_sample_n);
  repeat (20 + seed % ML_SLOT_CYCLES) @(negedge clk_core);
  hold_after_reset(random, "power-on reset");

  release_sample_reset();
  wait_stream_running();
  firmware.wait_cycles(random.range(100, 3000));
  assert_core_reset();
  repeat (random.range(5, 60)) @(negedge clk_core);
  hold_after_reset(random, "core reset alone");
  wait_stream_running();
endtask

task automatic run_hold_tests(string name, int seed, output bit found);
  found = 1'b1;
  case (name)
    "reset_command_hold": test_reset_command_hold(seed);
    default: found = 1'b0;
  endcase
endtask
