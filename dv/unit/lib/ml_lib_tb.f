+incdir+rtl/include
-f dv/sim/ml_macros.f
rtl/lib/ml_ram_sp.v
rtl/lib/ml_ram_1r1w.v
rtl/lib/ml_sync.v
rtl/lib/ml_reset_sync.v
dv/unit/lib/ml_ram_sp_check.sv
dv/unit/lib/ml_ram_1r1w_check.sv
dv/unit/lib/ml_sync_check.sv
dv/unit/lib/ml_lib_tb.sv
