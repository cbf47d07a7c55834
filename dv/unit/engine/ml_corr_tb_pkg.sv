package ml_corr_tb_pkg;
  import ml_model_pkg::*;

  `include "ml_corr_scoreboard.svh"
  `include "ml_corr_channel.svh"
  `include "ml_corr_driver.svh"
  `include "ml_corr_signal.svh"
  `include "ml_corr_test.svh"
  `include "ml_corr_random_test.svh"
  `include "ml_corr_directed_test.svh"
  `include "ml_corr_long_test.svh"
  `include "ml_corr_latch_test.svh"
  `include "ml_corr_cl_test.svh"
  `include "ml_corr_l1c_driver.svh"
  `include "ml_corr_l1c_test.svh"
endpackage
