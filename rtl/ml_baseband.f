+incdir+rtl/include
rtl/lib/ml_sync.v
rtl/lib/ml_reset_sync.v
rtl/lib/ml_ram_sp.v
rtl/lib/ml_ram_1r1w.v
rtl/cgen/ml_cgen_step.v
rtl/cgen/ml_cgen.v
rtl/cgen/ml_cgen_slew_lfsr.v
rtl/cgen/ml_cgen_slew_step.v
rtl/cgen/ml_cgen_slew.v
rtl/corr/ml_corr_nco.v
rtl/corr/ml_corr_lane.v
rtl/corr/ml_corr_dump.v
rtl/corr/ml_corr.v
rtl/fe/ml_fe_fifo.v
rtl/fe/ml_fe_input.v
rtl/fe/ml_fe_dc.v
rtl/fe/ml_fe_halfband.v
rtl/fe/ml_fe_requant.v
rtl/fe/ml_fe.v
rtl/sched/ml_sched_buffer.v
rtl/sched/ml_sched_seq.v
rtl/sched/ml_sched_chan.v
rtl/sched/ml_sched_queue.v
rtl/sched/ml_sched_cmd.v
rtl/sched/ml_sched_slew.v
rtl/sched/ml_sched.v
rtl/host/ml_host_axil.v
rtl/host/ml_host_regs.v
rtl/host/ml_host_irq.v
rtl/host/ml_host_channel.v
rtl/host/ml_host_intake.v
rtl/host/ml_host_ring.v
rtl/host/ml_host_axim.v
rtl/host/ml_host.v
rtl/top/ml_band.v
rtl/top/ml_baseband.v
