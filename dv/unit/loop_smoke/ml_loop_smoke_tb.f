dv/unit/loop_smoke/ml_loop_smoke_tb.vlt
+incdir+rtl/include
-f dv/sim/ml_macros.f
-f rtl/loop/ml_loop.f
dv/sva/ml_loop_checker.sv
dv/unit/loop_smoke/ml_loop_smoke_tb.sv
