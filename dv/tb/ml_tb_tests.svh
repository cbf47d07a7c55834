// COMMON STEPS
task automatic bring_up(int seed);
  wait (!rst_core_n && !rst_sample_n);
  repeat (20) @(negedge clk_core);
  repeat (seed % ML_SLOT_CYCLES) @(negedge clk_core);
  release_core_reset();
  repeat (3) @(negedge clk_core);
  release_sample_reset();
  wait_stream_running();
endtask

// A test that watches buses inside the block cannot run on the netlist
function automatic bit probes_present(string test_name);
  check(INTERNAL_PROBES, $sformatf(
        "%s watches buses inside the block, which the gate build leaves out", test_name));
  return INTERNAL_PROBES;
endfunction

task automatic wait_stream_running();
  bit [31:0] status;
  int unsigned polls = 0;
  do begin
    firmware.wait_cycles(50);
    firmware.read(REG_STATUS, status);
    polls++;
  end while (!status[STATUS_RUNNING_BIT] && polls < 100);
  check(status[STATUS_RUNNING_BIT], "sample stream never started");
endtask

task automatic expect_response(bit is_write, bit [15:0] address, bit [1:0] expected,
                               bit [31:0] data = 32'h5A5A_A5A5, bit [3:0] strobe = 4'hF);
  bit [ 1:0] response;
  bit [31:0] value;
  if (is_write) axil.write(address, data, response, strobe);
  else axil.read(address, value, response);
  check_equal($sformatf("%s response at 0x%04h", is_write ? "write" : "read", address), response,
              expected);
endtask

task automatic expect_slverr(bit [15:0] address);
  expect_response(1, address, ML_AXI_RESP_SLVERR);
  expect_response(0, address, ML_AXI_RESP_SLVERR);
endtask

task automatic read_irq(output bit [31:0] status);
  firmware.read(REG_IRQ_STATUS, status);
endtask

task automatic expect_irq_bit(int bit_number, bit expected, string what);
  bit [31:0] status;
  read_irq(status);
  check_equal($sformatf("IRQ_STATUS bit %0d (%s)", bit_number, what), status[bit_number], expected);
endtask

task automatic clear_irq(bit [31:0] mask);
  firmware.write(REG_IRQ_STATUS, mask);
endtask

// irq must follow IRQ_STATUS AND IRQ_ENABLE while no event arrives
task automatic check_irq_line(string what);
  bit [31:0] status, enable;
  firmware.read(REG_IRQ_STATUS, status);
  firmware.read(REG_IRQ_ENABLE, enable);
  firmware.wait_cycles(4);
  check_equal($sformatf("irq line (%s)", what), irq, (status & enable) != 0);
endtask

task automatic command_count(int band, output bit [15:0] count);
  bit [31:0] value;
  firmware.read(REG_CMD_STATUS + 16'(4 * band), value);
  count = value[CMDST_COUNT_LSB+:16];
endtask

// Code and carrier rates for a satellite's nominal chip rate and Doppler
function automatic bit [31:0] code_rate_word(ml_kind_e kind, int band, real doppler);
  ml_profile profile = new(kind);
  real rate = real'(profile.ms_chips) * 1000.0 * (1.0 + doppler / BAND_CARRIER[band]);
  return 32'(longint'(rate / 20.46e6 * 4294967296.0));
endfunction

function automatic bit [31:0] carrier_rate_word(real doppler);
  return 32'(longint'(doppler / 20.46e6 * 4294967296.0));
endfunction

`include "ml_tb_host_tests.svh"
`include "ml_tb_track_tests.svh"
`include "ml_tb_burst_test.svh"
`include "ml_tb_cl_tests.svh"
`include "ml_tb_unit_tests.svh"
`include "ml_tb_loop_tests.svh"
`include "ml_tb_uc5_tests.svh"
`include "ml_tb_misc_tests.svh"
`include "ml_tb_acq_tests.svh"
`include "ml_tb_uc4_tests.svh"
`include "ml_tb_hold_tests.svh"
`include "ml_tb_full_sky.svh"
`include "ml_tb_sym_tests.svh"
`include "ml_tb_queue_tests.svh"
`include "ml_tb_late_tests.svh"
`include "ml_tb_l1c_tests.svh"
`include "ml_tb_fe_tests.svh"

task automatic run_test(string name, int seed);
  case (name)
    "host_regs": test_host_regs(seed);
    "host_commit": test_host_commit(seed);
    "host_rings": test_host_rings(seed);
    "reset_core": test_reset_core(seed);
    "reset_sample": test_reset_sample(seed);
    "band_alignment": test_band_alignment(seed);
    "full_sky": test_full_sky(seed);
    "full_sky_host": test_full_sky_host(seed);
    "dump_burst": test_dump_burst(seed);
    "commands": test_commands(seed);
    "cl_phase": test_cl_phase(seed);
    "cl_late": test_cl_late(seed);
    "time_latch": test_time_latch(seed);
    "loop_monitor": test_loop_monitor(seed);
    "fe_blank": test_fe_blank(seed);
    "acq_job": test_acq_job(seed);
    default: begin
      bit found;
      run_loop_tests(name, seed, found);
      if (!found) run_uc5_tests(name, seed, found);
      if (!found) run_misc_tests(name, seed, found);
      if (!found) run_acq_tests(name, seed, found);
      if (!found) run_uc4_tests(name, seed, found);
      if (!found) run_hold_tests(name, seed, found);
      if (!found) run_sym_tests(name, seed, found);
      if (!found) run_queue_tests(name, seed, found);
      if (!found) run_late_tests(name, seed, found);
      if (!found) run_l1c_tests(name, seed, found);
      if (!found) run_fe_tests(name, seed, found);
      if (!found) fail($sformatf("no test named %s", name));
    end
  endcase
endtask
