dv/unit/host/ml_host_tb.vlt
+incdir+rtl/include
-f dv/sim/ml_macros.f
rtl/lib/ml_ram_1r1w.v
rtl/host/ml_host_axil.v
rtl/host/ml_host_regs.v
rtl/host/ml_host_irq.v
rtl/host/ml_host_channel.v
rtl/host/ml_host_units.v
rtl/host/ml_host_intake.v
rtl/host/ml_host_ring.v
rtl/host/ml_host_axim.v
rtl/host/ml_host.v
dv/sva/ml_host_checker.sv
dv/unit/host/ml_host_tb.sv
dv/unit/host/ml_host_header.c
