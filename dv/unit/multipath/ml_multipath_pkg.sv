package ml_multipath_pkg;
  import ml_model_pkg::*;

  `include "ml_multipath_signal.svh"
  `include "ml_multipath_loop.svh"
endpackage
