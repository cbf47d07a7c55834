package ml_loop_tb_pkg;
  import ml_loop_dv_pkg::*;
  `include "ml_sizes.vh"
  `include "ml_record.vh"
  `include "ml_cmd.vh"
  `include "ml_loop.vh"

  `include "ml_loop_rtl.svh"
  `include "ml_loop_tests.svh"
endpackage
