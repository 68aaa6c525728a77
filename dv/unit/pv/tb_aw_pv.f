+incdir+rtl/include
rtl/lib/macros/fakeram7_256x256.v
rtl/lib/aw_fp_add.v
rtl/lib/aw_fp_bf16_mul.v
rtl/lib/aw_fp_kv8_to_bf16.v
rtl/lib/aw_fp_mul.v
rtl/lib/aw_lib_ram_sp.v
rtl/units/aw_pv_array.v
rtl/units/aw_pv_merge.v
rtl/units/aw_pv.v
dv/checkers/aw_pv_sva.sv
dv/checkers/aw_pv_bind.sv
dv/unit/pv/tb_aw_pv.sv
dv/unit/pv/tb_aw_pv_i8.sv
dv/unit/pv/tb_aw_pv_f8.sv
