+incdir+rtl/include
rtl/lib/ml_ram_sp.v
rtl/fft/ml_fft_address.v
rtl/fft/ml_fft_memory.v
rtl/fft/ml_fft_butterfly.v
rtl/fft/ml_fft_twiddle_rom.v
rtl/fft/ml_fft_twiddle.v
rtl/fft/ml_fft_multiply.v
rtl/fft/ml_fft.v
