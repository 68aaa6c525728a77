# ============================================================================
# aw_kvbuf_own.sby : Page buffer ownership proof
# ============================================================================

[tasks]
proof
cover

[options]
proof: mode prove
proof: depth 12
cover: mode cover
cover: depth 16
timeout 300

[engines]
smtbmc yices

[script]
read_slang -I include --top aw_kvbuf_fv aw_formal_macros.sv aw_lib_ram_sp.v aw_kvbuf.v aw_kvbuf_fv.sv
prep -top aw_kvbuf_fv
setundef -undriven -anyseq

[files]
../../rtl/include
../../rtl/lib/aw_lib_ram_sp.v
../../rtl/units/aw_kvbuf.v
aw_formal_macros.sv
aw_kvbuf_fv.sv
