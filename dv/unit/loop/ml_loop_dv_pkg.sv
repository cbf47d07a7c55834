package ml_loop_dv_pkg;
  `include "ml_sizes.vh"
  `include "ml_record.vh"
  `include "ml_cmd.vh"
  `include "ml_loop.vh"

  `include "ml_loop_model.svh"
  `include "ml_loop_motion.svh"
  `include "ml_loop_corr_model.svh"
  `include "ml_loop_ref.svh"
  `include "ml_loop_firmware.svh"
  `include "ml_loop_env.svh"
endpackage
