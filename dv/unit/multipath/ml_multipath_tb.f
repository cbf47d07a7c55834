+incdir+rtl/include
+incdir+dv/model
+incdir+dv/unit/multipath
-y rtl/corr
-y rtl/cgen
-y rtl/lib
-y dv/sim
dv/model/ml_model_pkg.sv
dv/unit/multipath/ml_multipath_pkg.sv
dv/unit/multipath/ml_multipath_tb.sv
dv/sva/ml_corr_checker.sv
