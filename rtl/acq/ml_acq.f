+incdir+rtl/include
rtl/lib/ml_ram_sp.v
rtl/lib/ml_ram_1r1w.v
rtl/cgen/ml_cgen_step.v
rtl/fft/ml_fft_address.v
rtl/fft/ml_fft_memory.v
rtl/fft/ml_fft_butterfly.v
rtl/fft/ml_fft_twiddle_rom.v
rtl/fft/ml_fft_twiddle.v
rtl/fft/ml_fft_multiply.v
rtl/fft/ml_fft.v
rtl/acq/ml_acq_snap.v
rtl/acq/ml_acq_wipe.v
rtl/acq/ml_acq_code.v
rtl/acq/ml_acq_spectrum.v
rtl/acq/ml_acq_power.v
rtl/acq/ml_acq_sum.v
rtl/acq/ml_acq_peak.v
rtl/acq/ml_acq_regs.v
rtl/acq/ml_acq_seq.v
rtl/acq/ml_acq_record.v
rtl/acq/ml_acq.v
