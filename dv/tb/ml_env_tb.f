dv/tb/ml_tb_waivers.vlt
--timescale 1ps/1ps
+incdir+rtl/include
+incdir+dv/env
+incdir+dv/tb
dv/env/ml_env_if.sv
dv/env/ml_env_pkg.sv
dv/tb/ml_env_responder.sv
dv/tb/ml_env_tb.sv
