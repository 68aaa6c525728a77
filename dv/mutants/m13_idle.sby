# ============================================================================
# m13_idle.sby : Proof behind the equivalence of mutant m13
# ============================================================================

[options]
mode prove
depth 4

[engines]
smtbmc bitwuzla

[script]
read_slang -I include --top aw_mask_gen aw_mask_leaf.v aw_mask_gen.v m13_idle.sv
prep -top aw_mask_gen
async2sync

[files]
../../rtl/include
../../rtl/units/aw_mask_leaf.v
../../rtl/units/aw_mask_gen.v
m13_idle.sv
