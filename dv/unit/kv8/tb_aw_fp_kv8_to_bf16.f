+incdir+rtl/include
rtl/lib/aw_fp_kv8_to_bf16.v
dv/unit/kv8/tb_aw_fp_kv8_to_bf16.sv
