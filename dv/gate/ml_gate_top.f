dv/tb/ml_tb_waivers.vlt
dv/gate/ml_gate_waivers.vlt
--timescale 1ps/10fs
+define+ML_GATE_NETLIST
build/gate/netlist_logic.v
-f dv/sim/ml_macros.f
+incdir+rtl/include
+incdir+dv/model
+incdir+dv/env
+incdir+dv/tb
dv/model/ml_model_pkg.sv
dv/env/ml_env_if.sv
dv/env/ml_env_pkg.sv
dv/env/ml_regs_check.c
dv/tb/ml_tb_top.sv
