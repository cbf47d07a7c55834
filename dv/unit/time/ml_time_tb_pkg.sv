package ml_time_tb_pkg;
  `include "ml_time_model.svh"
endpackage
