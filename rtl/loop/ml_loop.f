+incdir+rtl/include
rtl/lib/ml_ram_sp.v
rtl/lib/ml_ram_1r1w.v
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
