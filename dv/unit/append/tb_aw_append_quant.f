+incdir+rtl/include
rtl/units/aw_append_quant.v
dv/unit/append/tb_aw_append_quant.sv
