# ============================================================================
# aw_sched_own.sby : Slot allocation and ownership proof
# ============================================================================

[tasks]
proof
cover

[options]
proof: mode prove
proof: depth 4
cover: mode cover
cover: depth 16
timeout 300

[engines]
smtbmc yices

[script]
read_slang -I include --top aw_sched_own_fv aw_formal_macros.sv aw_lib_ram_sp.v aw_lib_fifo.v aw_kvbuf.v aw_sched_alloc.v aw_kvbuf_fv.sv aw_sched_own_fv.sv
prep -top aw_sched_own_fv
setundef -undriven -anyseq

[files]
../../rtl/include
../../rtl/lib/aw_lib_ram_sp.v
../../rtl/lib/aw_lib_fifo.v
../../rtl/units/aw_kvbuf.v
../../rtl/units/aw_sched_alloc.v
aw_formal_macros.sv
aw_kvbuf_fv.sv
aw_sched_own_fv.sv
