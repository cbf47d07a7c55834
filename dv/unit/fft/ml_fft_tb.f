+incdir+rtl/include
+incdir+dv/model
+incdir+rtl/fft
-y rtl/fft
-y rtl/lib
-y dv/sim
dv/unit/fft/ml_fft_tb_pkg.sv
dv/unit/fft/ml_fft_tb.sv
dv/sva/ml_fft_checker.sv
