dv/tb/ml_tb_waivers.vlt
--timescale 1ps/10fs
-f rtl/ml_baseband.f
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
dv/sva/ml_cgen_slew_checker.sv
dv/sva/ml_corr_checker.sv
dv/sva/ml_fe_checker.sv
dv/sva/ml_fe_input_checker.sv
dv/sva/ml_host_checker.sv
dv/sva/ml_sched_checker.sv
dv/sva/ml_loop_checker.sv
dv/sva/ml_fft_checker.sv
dv/sva/ml_acq_checker.sv
dv/sva/ml_sym_checker.sv
dv/sva/ml_time_checker.sv
