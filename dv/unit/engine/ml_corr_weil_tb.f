+incdir+rtl/include
-y rtl/corr
-y rtl/cgen
-y rtl/lib
-y dv/sim
dv/sva/ml_corr_checker.sv
dv/unit/engine/ml_corr_weil_tb.sv
