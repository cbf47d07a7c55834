`timescale 1ps / 1ps

package ml_env_pkg;

  `include "ml_sizes.vh"
  `include "ml_cmd.vh"
  `include "ml_ctx.vh"
  `include "ml_profile.vh"
  `include "ml_record.vh"
  `include "ml_regs.vh"
  `include "ml_fe.vh"
  `include "ml_loop.vh"
  `include "ml_sym.vh"
  `include "ml_acq.vh"
  `include "ml_time.vh"

  // CHECK COUNTERS
  int unsigned error_count = 0;
  int unsigned check_count = 0;
  int unsigned error_limit = 20;

  function automatic void fail(string message);
    error_count++;
    $display("ERROR %t: %s", $realtime, message);
    if (error_count >= error_limit) begin
      $display("TEST FAILED: %0d errors", error_count);
      $finish;
    end
  endfunction

  function automatic void check(bit condition, string message);
    check_count++;
    if (!condition) fail(message);
  endfunction

  function automatic void check_equal(string what, longint unsigned actual,
                                      longint unsigned expected);
    check_count++;
    if (actual != expected)
      fail($sformatf("%s: got 0x%0h, expected 0x%0h", what, actual, expected));
  endfunction

  function automatic void final_report(string test_name);
    if (error_count != 0)
      $display("TEST FAILED: %s, %0d errors in %0d checks", test_name, error_count, check_count);
    else if (check_count == 0) $display("TEST FAILED: %s made no checks", test_name);
    else $display("TEST PASSED: %s, %0d checks", test_name, check_count);
  endfunction

  `include "ml_random.svh"
  `include "ml_axil_driver.svh"
  `include "ml_axi_memory.svh"
  `include "ml_code_gen.svh"
  `include "ml_rf_gen.svh"
  `include "ml_firmware.svh"
  `include "ml_ring_reader.svh"

endpackage
