dv/unit/loop/ml_loop_tb.vlt
+incdir+rtl/include
+incdir+dv/unit/loop
+incdir+dv/model
dv/unit/loop/ml_loop_dv_pkg.sv
dv/unit/loop/ml_loop_model_tb.sv
