+incdir+rtl/include
rtl/units/aw_append_quant.v
dv/unit/append/aw_append_ref_pkg.sv
dv/unit/append/tb_aw_append_quant.sv
