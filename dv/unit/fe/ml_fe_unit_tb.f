+incdir+rtl/include
-f dv/sim/ml_macros.f
rtl/lib/ml_ram_1r1w.v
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
dv/sva/ml_fe_checker.sv
+incdir+dv/model
dv/model/ml_model_pkg.sv
dv/unit/fe/ml_fe_unit_tb.sv
