package ml_acq_ref_pkg;
  import ml_model_pkg::*;

  `include "ml_fft.vh"
  `include "ml_acq.vh"
  `include "ml_fft_model.svh"
  `include "ml_acq_model.svh"
endpackage
