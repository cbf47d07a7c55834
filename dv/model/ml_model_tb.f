+incdir+rtl/include
+incdir+dv/model
dv/model/ml_model_pkg.sv
dv/model/ml_model_tb.sv
