+incdir+rtl/include
rtl/cgen/ml_cgen_slew_lfsr.v
rtl/cgen/ml_cgen_slew_step.v
rtl/cgen/ml_cgen_slew.v
dv/sva/ml_cgen_slew_checker.sv
dv/unit/slew/ml_slew_model_pkg.sv
dv/unit/slew/ml_cgen_slew_tb.sv
