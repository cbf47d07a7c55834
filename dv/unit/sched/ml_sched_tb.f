+incdir+rtl/include
+incdir+dv/model
+incdir+dv/unit/sched
-f dv/sim/ml_macros.f
rtl/lib/ml_ram_sp.v
rtl/lib/ml_ram_1r1w.v
rtl/sched/ml_sched_buffer.v
rtl/sched/ml_sched_seq.v
rtl/sched/ml_sched_chan.v
rtl/sched/ml_sched_queue.v
rtl/sched/ml_sched_cmd.v
rtl/sched/ml_sched_slew.v
rtl/sched/ml_sched.v
dv/model/ml_model_pkg.sv
dv/sva/ml_sched_checker.sv
dv/unit/sched/ml_sched_tb.sv
