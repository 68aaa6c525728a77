+incdir+rtl/include
rtl/lib/aw_fp_add.v
rtl/lib/aw_fp_bf16_mul.v
rtl/lib/aw_fp_kv8_to_bf16.v
rtl/lib/aw_fp_max.v
rtl/lib/aw_fp_mul.v
rtl/units/aw_qk_qregs.v
rtl/units/aw_qk_tree.v
rtl/units/aw_qk_row.v
rtl/units/aw_qk.v
dv/checkers/aw_qk_sva.sv
dv/checkers/aw_qk_bind.sv
dv/unit/qk/tb_aw_qk.sv
dv/unit/qk/tb_aw_qk_i8.sv
