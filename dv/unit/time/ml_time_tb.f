+incdir+rtl/include
+incdir+dv/model
+incdir+dv/unit/time
-f dv/sim/ml_macros.f
rtl/lib/ml_sync.v
rtl/lib/ml_ram_sp.v
rtl/time/ml_time_base.v
rtl/time/ml_time_record.v
rtl/time/ml_time.v
dv/unit/time/ml_time_tb_pkg.sv
dv/sva/ml_time_checker.sv
dv/unit/time/ml_time_tb.sv
