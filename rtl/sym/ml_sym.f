+incdir+rtl/include
rtl/lib/ml_ram_sp.v
rtl/lib/ml_ram_1r1w.v
rtl/sym/ml_sym_regs.v
rtl/sym/ml_sym_viterbi.v
rtl/sym/ml_sym_generations.v
rtl/sym/ml_sym_calc.v
rtl/sym/ml_sym_state.v
rtl/sym/ml_sym_job.v
rtl/sym/ml_sym.v
