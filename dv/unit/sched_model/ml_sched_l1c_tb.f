+incdir+rtl/include
+incdir+dv/model
+incdir+dv/unit/sched_model
-y rtl/sched
-y rtl/lib
-y dv/sim
dv/model/ml_model_pkg.sv
dv/unit/sched_model/ml_sched_model_if.sv
dv/unit/sched_model/ml_sched_model_pkg.sv
-GBand=0
dv/unit/sched_model/ml_sched_model_tb.sv
dv/sva/ml_sched_checker.sv
