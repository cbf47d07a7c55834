+incdir+rtl/include
-f dv/sim/ml_macros.f
-f rtl/fft/ml_fft.f
dv/sva/ml_fft_checker.sv
dv/unit/fft_smoke/ml_fft_smoke_tb.sv
