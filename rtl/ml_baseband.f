+incdir+rtl/include
rtl/lib/ml_sync.v
rtl/lib/ml_reset_sync.v
rtl/lib/ml_ram_sp.v
rtl/lib/ml_ram_1r1w.v
rtl/cgen/ml_cgen_step.v
rtl/cgen/ml_cgen_weil_step.v
rtl/cgen/ml_cgen_weil_stream.v
rtl/cgen/ml_cgen_weil.v
rtl/cgen/ml_cgen.v
rtl/cgen/ml_cgen_slew_lfsr.v
rtl/cgen/ml_cgen_slew_step.v
rtl/cgen/ml_cgen_slew.v
rtl/corr/ml_corr_nco.v
rtl/corr/ml_corr_lane.v
rtl/corr/ml_corr_dump.v
rtl/corr/ml_corr_wipe.v
rtl/corr/ml_corr_record.v
rtl/corr/ml_corr_table.v
rtl/corr/ml_corr.v
rtl/fe/ml_fe_fifo.v
rtl/fe/ml_fe_input.v
rtl/fe/ml_fe_dc.v
rtl/fe/ml_fe_blank.v
rtl/fe/ml_fe_notch_table.v
rtl/fe/ml_fe_notch.v
rtl/fe/ml_fe_halfband.v
rtl/fe/ml_fe_requant.v
rtl/fe/ml_fe_cic.v
rtl/fe/ml_fe_hist.v
rtl/fe/ml_fe_regs.v
rtl/fe/ml_fe.v
rtl/sched/ml_sched_buffer.v
rtl/sched/ml_sched_seq.v
rtl/sched/ml_sched_chan.v
rtl/sched/ml_sched_queue.v
rtl/sched/ml_sched_cmd.v
rtl/sched/ml_sched_slew.v
rtl/sched/ml_sched.v
rtl/loop/ml_loop_alu.v
rtl/loop/ml_loop_mul.v
rtl/loop/ml_loop_cordic.v
rtl/loop/ml_loop_decode.v
rtl/loop/ml_loop_fetch.v
rtl/loop/ml_loop_ports.v
rtl/loop/ml_loop_core.v
rtl/loop/ml_loop_mailbox.v
rtl/loop/ml_loop_dram.v
rtl/loop/ml_loop_dispatch.v
rtl/loop/ml_loop_regs.v
rtl/loop/ml_loop.v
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
rtl/sym/ml_sym_regs.v
rtl/sym/ml_sym_viterbi.v
rtl/sym/ml_sym_generations.v
rtl/sym/ml_sym_calc.v
rtl/sym/ml_sym_state.v
rtl/sym/ml_sym_job.v
rtl/sym/ml_sym.v
rtl/time/ml_time_base.v
rtl/time/ml_time_record.v
rtl/time/ml_time.v
rtl/host/ml_host_axil.v
rtl/host/ml_host_regs.v
rtl/host/ml_host_irq.v
rtl/host/ml_host_channel.v
rtl/host/ml_host_units.v
rtl/host/ml_host_intake.v
rtl/host/ml_host_ring.v
rtl/host/ml_host_axim.v
rtl/host/ml_host.v
rtl/top/ml_band.v
rtl/top/ml_baseband.v
