+incdir+rtl/include
rtl/cgen/ml_cgen_step.v
rtl/cgen/ml_cgen_weil_step.v
rtl/cgen/ml_cgen_weil_stream.v
rtl/cgen/ml_cgen_weil.v
rtl/cgen/ml_cgen.v
rtl/corr/ml_corr_nco.v
rtl/corr/ml_corr_lane.v
rtl/corr/ml_corr_dump.v
rtl/corr/ml_corr_wipe.v
rtl/corr/ml_corr_record.v
rtl/corr/ml_corr_table.v
rtl/corr/ml_corr.v
dv/sva/ml_corr_checker.sv
dv/unit/corr_bringup/ml_corr_bringup_tb.sv
