+incdir+rtl/include
+incdir+dv/model
dv/model/aw_model_pkg.sv
