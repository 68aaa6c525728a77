+incdir+rtl/include
rtl/lib/aw_fp_bf16_mul.v
rtl/lib/aw_fp_add.v
rtl/lib/aw_fp_mul.v
rtl/lib/aw_fp_to_bf16.v
rtl/lib/aw_fp_max.v
rtl/lib/aw_fp_log2.v
rtl/lib/aw_fp_recip.v
dv/unit/arith/aw_arith_ref_pkg.sv
dv/unit/arith/tb_aw_fp_arith.sv
dv/unit/arith/aw_arith_ref.c
