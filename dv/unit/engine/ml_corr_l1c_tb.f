+incdir+rtl/include
+incdir+dv/model
+incdir+dv/unit/engine
-y rtl/corr
-y rtl/cgen
-y rtl/lib
-y dv/sim
dv/model/ml_model_pkg.sv
dv/unit/engine/ml_eng_if.sv
dv/unit/engine/ml_corr_tb_pkg.sv
-GBand=0
dv/unit/engine/ml_corr_tb.sv
dv/sva/ml_corr_checker.sv
