// CL PHASE REQUESTS
// The channel is slewed so that prompt starts 823 chips before the millisecond mark of chip
// 19,437 and dumps every millisecond. Its first dump is then the started one, the dump with
// epoch field 1 falls on chip 20,460, and the CM epoch of that integration is generated
// about 72 blocks after activation. The first dump comes about 32 blocks after it.
localparam int ClBand = ML_BAND_L2;
localparam int ClChannel = 2;
localparam int ClSlewChips = 18612;
localparam int ClEpochBlocks = 72;
localparam int ClFirstDumpBlocks = 32;
localparam bit [15:0] ClEpoch = 16'd1;

task automatic start_cl_channel(int seed, ml_random random, output bit [15:0] start_block);
  bit [26:0] init_state[ML_LFSRS];
  bit [31:0] corr[4];
  bit [31:0] now;
  satellite_init(KIND_L2C, 5, init_state);
  for (int k = 0; k < 4; k++)
    corr[k] = {
      corr_field(int'(random.range(0, 512)) - 256, 1, random.chance(30)),
      corr_field(int'(random.range(0, 512)) - 256, k == 0, random.chance(30))
    };
  firmware.read(REG_BLOCK, now);
  firmware.setup_channel(ClBand, ClChannel, cfg_lane(KIND_L2C, 1, random.range(0, 8),
                                                     random.range(0, 255), 1), corr, init_state,
                         carrier_rate_word(300.0), code_rate_word(KIND_L2C, ClBand, 0.0),
                         random.next(), random.next(), random.next(), ClSlewChips, 16'(now + 4));
  firmware.wait_state(ClBand, ClChannel, RUN_ACTIVE);
  firmware.lane_read(ClBand, ClChannel, CTX_LANE_START, now);
  start_block = now[15:0];
endtask

task automatic cl_request(int phase, bit [15:0] epoch, bit [2:0] expected = CMD_OK);
  firmware.run(ClBand, ClChannel, CH_CL_PHASE_OFFSET, {epoch, 16'(phase)}, CMD_CL_PHASE, expected);
endtask

task automatic cl_status(output bit [2:0] state);
  bit [31:0] status;
  firmware.channel_status(ClBand, ClChannel, status);
  state = status[CL_STATUS_LSB+:CL_STATE_BITS];
endtask

task automatic wait_cl_status(bit [2:0] wanted, int unsigned timeout_blocks);
  bit [2:0] state;
  bit [31:0] first, now;
  firmware.read(REG_BLOCK, first);
  forever begin
    cl_status(state);
    if (state == wanted) break;
    firmware.read(REG_BLOCK, now);
    if (now - first > timeout_blocks) begin
      fail($sformatf("CL entry in state %0d, expected %0d", state, wanted));
      break;
    end
    firmware.wait_cycles(256);
  end
endtask

// Parks the channel and checks the CL state against the CM counter. Within one CM period
// the CL counter runs 10,230 j ahead of the CM counter, less one when the next chip is odd.
// Without an install, j is 1 in the second CM period after INIT.
task automatic check_cl_state(int phase);
  bit [31:0] lanes[4];
  bit [31:0] parity_lane;
  bit [63:0] low, high;
  bit [26:0] init_state[ML_LFSRS];
  bit [26:0] cl_expected, cm_expected, cl_lfsr, cm_lfsr;
  int unsigned cl_count, cm_count, parity;
  ml_profile own = new(KIND_L2C);
  firmware.park(ClBand, ClChannel);
  firmware.wait_state(ClBand, ClChannel, RUN_PARKED);
  for (int k = 0; k < 4; k++) firmware.lane_read(ClBand, ClChannel, 4 * CTX_W_CODE + k, lanes[k]);
  firmware.lane_read(ClBand, ClChannel, 4 * CTX_W_ACC0 + 3, parity_lane);
  low = {lanes[1], lanes[0]};
  high = {lanes[3], lanes[2]};
  cl_lfsr = low[CTX_LFSR0_LSB+:27];
  cm_lfsr = low[CTX_LFSR1_LSB+:27];
  cl_count = 32'(high[CTX_COUNT0_LSB-64+:CTX_COUNT0_BITS]);
  cm_count = 32'(high[CTX_COUNT1_LSB-64+:CTX_COUNT1_BITS]);
  parity = 32'(parity_lane[CTX_GEN_PARITY_BIT-96]);
  satellite_init(KIND_L2C, 5, init_state);
  check_equal("CL counter against the CM counter", cl_count, 10230 * phase + cm_count - parity);
  cl_expected = init_state[0];
  for (int unsigned n = 0; n < cl_count; n++)
    cl_expected = (cl_expected >> 1) ^ (cl_expected[0] ? own.taps[0] : 27'd0);
  cm_expected = init_state[1];
  for (int unsigned n = 0; n < cm_count; n++)
    cm_expected = (cm_expected >> 1) ^ (cm_expected[0] ? own.taps[1] : 27'd0);
  check_equal("CL LFSR", cl_lfsr, cl_expected);
  check_equal("CM LFSR", cm_lfsr, cm_expected);
  $display("cl: phase %0d, CL counter %0d, CM counter %0d, parity %0d", phase, cl_count,
           cm_count, parity);
endtask

task automatic test_cl_phase(int seed);
  ml_random random = new(64'(seed));
  bit [15:0] start_block;
  bit [31:0] now;
  bit [2:0] state;
  longint unsigned last_block;
  int phase = int'(random.range(2, 73));
  rf = new(64'(seed) + 43);
  bring_up(seed);
  start_traffic(128);
  start_cl_channel(seed, random, start_block);
  $display("cl: channel active from block %0d, phase %0d for epoch %0d", start_block, phase,
           ClEpoch);

  // REQUEST WHILE TRACKING
  // The first dump comes about 32 blocks after activation. Until then the epoch count
  // holds the start block, so the request waits for it.
  firmware.wait_block(32'(start_block) + ClFirstDumpBlocks + 3);
  cl_request(75, ClEpoch, CMD_BAD_VALUE);
  cl_request(phase | 16'h0100, ClEpoch, CMD_BAD_VALUE);
  cl_request(phase, ClEpoch);
  cl_request(0, ClEpoch, CMD_BUSY);
  firmware.enable(ClBand, 9);
  firmware.init(ClBand, 9, 0, 0, 0, CMD_BUSY);
  cl_status(state);
  check_equal("CL entry after the request", state, CL_COMPUTING);
  wait_cl_status(CL_WAITING, 30);
  firmware.log_marker(ClBand, ClChannel);
  cl_request(5, ClEpoch, CMD_BUSY);
  firmware.init(ClBand, 9, 0, 0, 0);
  firmware.wait_state(ClBand, 9, RUN_PARKED);
  firmware.read(REG_BLOCK, now);
  check(now < start_block + ClEpochBlocks - 4, $sformatf(
        "CL state ready in block %0d, too close to the epoch", now));

  // INSTALL AT THE EPOCH
  wait_cl_status(CL_INSTALLED, ClEpochBlocks + 20);
  firmware.read(REG_BLOCK, now);
  check(now >= start_block + ClEpochBlocks - 2, $sformatf(
        "CL state installed by block %0d, before its epoch", now));
  cl_request(74, ClEpoch + 2, CMD_OK);
  wait_cl_status(CL_WAITING, 30);
  firmware.log_marker(ClBand, ClChannel);
  firmware.wait_block(32'(start_block) + ClEpochBlocks + 50);
  stop_traffic_and_compare(last_block);
  expect_no_loss();
  cl_status(state);
  check_equal("CL entry of the second request", state, CL_WAITING);
  check_cl_state(phase);
endtask

task automatic test_cl_late(int seed);
  ml_random random = new(64'(seed));
  bit [15:0] start_block;
  bit [31:0] now;
  bit [2:0] state;
  longint unsigned last_block;
  rf = new(64'(seed) + 47);
  bring_up(seed);
  start_traffic(128);
  start_cl_channel(seed, random, start_block);

  // REQUEST TOO CLOSE TO THE EPOCH
  // Phase 74 takes about 14 blocks, so a request six blocks ahead of the epoch is late.
  firmware.wait_block(32'(start_block) + ClEpochBlocks - 6);
  cl_request(74, ClEpoch);
  firmware.read(REG_BLOCK, now);
  $display("cl: late request in block %0d, epoch due near block %0d", now,
           start_block + ClEpochBlocks);
  firmware.enable(ClBand, 9);
  firmware.init(ClBand, 9, 0, 0, 0, CMD_BUSY);
  wait_cl_status(CL_LATE, 30);
  firmware.wait_block(32'(start_block) + ClEpochBlocks + 20);
  firmware.log_marker(ClBand, ClChannel);
  cl_status(state);
  check_equal("CL entry after the late epoch", state, CL_LATE);

  // A NEW REQUEST IS TAKEN
  cl_request(3, ClEpoch + 30);
  wait_cl_status(CL_WAITING, 30);
  firmware.log_marker(ClBand, ClChannel);
  firmware.wait_block(32'(start_block) + ClEpochBlocks + 45);
  stop_traffic_and_compare(last_block);
  expect_no_loss();
  check_cl_state(1);
endtask
