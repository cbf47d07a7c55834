+incdir+rtl/include
rtl/lib/ml_sync.v
rtl/lib/ml_reset_sync.v
rtl/fe/ml_fe_fifo.v
rtl/fe/ml_fe_input.v
rtl/fe/ml_fe_dc.v
rtl/fe/ml_fe_halfband.v
rtl/fe/ml_fe_requant.v
rtl/fe/ml_fe.v
dv/sva/ml_fe_input_checker.sv
dv/sva/ml_fe_checker.sv
dv/unit/fe/ml_fe_tb.sv
