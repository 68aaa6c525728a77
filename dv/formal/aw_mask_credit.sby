# ============================================================================
# aw_mask_credit.sby : Page queue credit proof
# ============================================================================

[tasks]
proof
cover

[options]
proof: mode prove
proof: depth 4
cover: mode cover
cover: depth 33
timeout 1200

[engines]
smtbmc yices

[script]
read_slang -I include --top aw_mask_credit_fv aw_formal_macros.sv aw_lib_fifo.v aw_lib_ram_sp.v aw_mask_leaf.v aw_mask_prio256.v aw_mask_gen.v aw_mask_bits.v aw_mask_bmap.v aw_mask_setup.v aw_mask.v aw_mask_credit_fv.sv
prep -top aw_mask_credit_fv
memory_map
setundef -undriven -anyseq

[files]
../../rtl/include
../../rtl/lib/aw_lib_fifo.v
../../rtl/lib/aw_lib_ram_sp.v
../../rtl/units/aw_mask_leaf.v
../../rtl/units/aw_mask_prio256.v
../../rtl/units/aw_mask_gen.v
../../rtl/units/aw_mask_bits.v
../../rtl/units/aw_mask_bmap.v
../../rtl/units/aw_mask_setup.v
../../rtl/units/aw_mask.v
aw_formal_macros.sv
aw_mask_credit_fv.sv
