dv/unit/time_ref/ml_time_ref_tb.vlt
+incdir+rtl/include
+incdir+dv/model
-f dv/sim/ml_macros.f
rtl/lib/ml_sync.v
rtl/lib/ml_ram_sp.v
rtl/time/ml_time_base.v
rtl/time/ml_time_record.v
rtl/time/ml_time.v
dv/sva/ml_time_checker.sv
dv/unit/time_ref/ml_time_ref_tb_pkg.sv
dv/unit/time_ref/ml_time_ref_tb.sv
