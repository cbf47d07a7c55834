dv/unit/sym_ref/ml_sym_ref_tb.vlt
+incdir+rtl/include
+incdir+dv/model
-f dv/sim/ml_macros.f
rtl/lib/ml_ram_sp.v
rtl/lib/ml_ram_1r1w.v
rtl/sym/ml_sym_regs.v
rtl/sym/ml_sym_viterbi.v
rtl/sym/ml_sym_generations.v
rtl/sym/ml_sym_calc.v
rtl/sym/ml_sym_state.v
rtl/sym/ml_sym_job.v
rtl/sym/ml_sym.v
dv/unit/sym_ref/ml_sym_ref_tb_pkg.sv
dv/unit/sym_ref/ml_sym_ref_tb.sv
