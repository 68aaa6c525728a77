# ============================================================================
# aw_kvbuf_own.sby : Quarter buffer ownership proof
# ============================================================================

[tasks]
proof
proof_i8
cover

[options]
proof: mode prove
proof: depth 4
proof_i8: mode prove
proof_i8: depth 4
cover: mode cover
cover: depth 16
timeout 300

[engines]
smtbmc yices

[script]
proof: read_slang -I include --top aw_kvbuf_fv aw_formal_macros.sv aw_lib_ram_sp.v aw_kvbuf.v aw_kvbuf_fv.sv
cover: read_slang -I include --top aw_kvbuf_fv aw_formal_macros.sv aw_lib_ram_sp.v aw_kvbuf.v aw_kvbuf_fv.sv
proof_i8: read_slang -I include --top aw_kvbuf_fv -G VARIANT=1 aw_formal_macros.sv aw_lib_ram_sp.v aw_kvbuf.v aw_kvbuf_fv.sv
prep -top aw_kvbuf_fv
setundef -undriven -anyseq

[files]
../../rtl/include
../../rtl/lib/aw_lib_ram_sp.v
../../rtl/units/aw_kvbuf.v
aw_formal_macros.sv
aw_kvbuf_fv.sv
