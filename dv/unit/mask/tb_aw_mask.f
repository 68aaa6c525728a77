+incdir+rtl/include
rtl/lib/macros/fakeram7_256x256.v
rtl/lib/macros/fakeram7_64x256.v
rtl/lib/aw_lib_fifo.v
rtl/lib/aw_lib_ram_sp.v
rtl/units/aw_mask_leaf.v
rtl/units/aw_mask_prio256.v
rtl/units/aw_mask_gen.v
rtl/units/aw_mask_bits.v
rtl/units/aw_mask_bmap.v
rtl/units/aw_mask_setup.v
rtl/units/aw_mask.v
dv/checkers/aw_lib_fifo_sva.sv
dv/checkers/aw_lib_ram_sp_sva.sv
dv/checkers/aw_mask_sva.sv
dv/checkers/aw_binds.sv
dv/checkers/aw_mask_bind.sv
dv/unit/mask/tb_aw_mask.sv
