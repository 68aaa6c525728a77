+incdir+rtl/include
rtl/lib/aw_fp_exp2.v
dv/unit/arith/aw_arith_ref_pkg.sv
dv/unit/arith/tb_aw_fp_exp2.sv
dv/unit/arith/aw_arith_ref.c
