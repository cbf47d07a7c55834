dv/unit/loop/ml_loop_tb.vlt
-f rtl/loop/ml_loop.f
-f dv/sim/ml_macros.f
+incdir+dv/model
+incdir+dv/unit/loop
dv/unit/loop/ml_loop_dv_pkg.sv
dv/unit/loop/ml_loop_if.sv
dv/unit/loop/ml_loop_tb_pkg.sv
dv/sva/ml_loop_checker.sv
dv/unit/loop/ml_loop_tb.sv
