+incdir+rtl/include
+incdir+dv/model
dv/model/aw_model_pkg.sv
rtl/units/aw_append_quant.v
dv/unit/append/tb_aw_append_quant_f8.sv
