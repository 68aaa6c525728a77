+incdir+rtl/include
rtl/lib/macros/fakeram7_64x256.v
rtl/lib/aw_fp_add.v
rtl/lib/aw_fp_exp2.v
rtl/lib/aw_fp_max.v
rtl/lib/aw_fp_mul.v
rtl/lib/aw_fp_recip.v
rtl/lib/aw_fp_to_bf16.v
rtl/lib/aw_lib_fifo.v
rtl/lib/aw_lib_ram_sp.v
rtl/units/aw_smax_lane.v
rtl/units/aw_smax.v
dv/checkers/aw_smax_sva.sv
dv/checkers/aw_smax_bind.sv
dv/unit/smax/tb_aw_smax.sv
dv/unit/smax/tb_aw_smax_i8.sv
