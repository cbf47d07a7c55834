dv/unit/acq/ml_acq_tb.vlt
+incdir+rtl/include
+incdir+dv/model
+incdir+dv/env
+incdir+dv/unit/acq
-y rtl/acq
-y rtl/fft
-y rtl/cgen
-y rtl/lib
-y dv/sim
dv/model/ml_model_pkg.sv
dv/unit/acq/ml_acq_tb_pkg.sv
dv/unit/acq/ml_acq_tb.sv
dv/sva/ml_fft_checker.sv
dv/sva/ml_acq_checker.sv
