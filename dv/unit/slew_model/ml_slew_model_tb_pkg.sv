package ml_slew_model_tb_pkg;
  import ml_model_pkg::*;
  import ml_corr_tb_pkg::ml_corr_scoreboard;

  `include "ml_slew_model_test.svh"
  `include "ml_slew_l1c_test.svh"
endpackage
