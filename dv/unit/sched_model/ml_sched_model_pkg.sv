package ml_sched_model_pkg;
  import ml_model_pkg::*;

  `include "ml_sched_bench.svh"
  `include "ml_sched_test.svh"

endpackage
