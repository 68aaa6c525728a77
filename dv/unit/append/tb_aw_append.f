+incdir+rtl/include
rtl/lib/macros/fakeram7_64x256.v
rtl/lib/aw_lib_fifo.v
rtl/lib/aw_lib_ram_sp.v
rtl/units/aw_append.v
rtl/units/aw_append_quant.v
dv/checkers/aw_append_sva.sv
dv/checkers/aw_append_bind.sv
dv/unit/append/aw_append_ref_pkg.sv
dv/unit/append/tb_aw_append.sv
dv/unit/append/tb_aw_append_i8.sv
