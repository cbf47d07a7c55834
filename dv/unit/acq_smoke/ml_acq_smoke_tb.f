+incdir+rtl/include
-f dv/sim/ml_macros.f
-f rtl/acq/ml_acq.f
dv/sva/ml_acq_checker.sv
dv/unit/acq_smoke/ml_acq_smoke_pkg.sv
dv/unit/acq_smoke/ml_acq_smoke_tb.sv
