+incdir+rtl/include
+incdir+dv/model
+incdir+dv/unit/engine
+incdir+dv/unit/slew_model
-y rtl/cgen
-y rtl/lib
-y dv/sim
dv/model/ml_model_pkg.sv
dv/unit/engine/ml_eng_if.sv
dv/unit/engine/ml_corr_tb_pkg.sv
dv/unit/slew_model/ml_slew_if.sv
dv/unit/slew_model/ml_slew_model_tb_pkg.sv
-GBand=0
dv/unit/slew_model/ml_cgen_slew_model_tb.sv
dv/sva/ml_cgen_slew_checker.sv
