# ============================================================================
# aw_mask_order.sby : Page generator order proof
# ============================================================================

[tasks]
proof
groups
cover

[options]
proof: mode bmc
proof: depth 25
groups: mode bmc
groups: depth 22
cover: mode cover
cover: depth 32
timeout 720

[engines]
smtbmc bitwuzla

[script]
proof: read_slang -I include --top aw_mask_gen_fv -G QP_MAX=7 aw_mask_leaf.v aw_mask_gen.v aw_mask_gen_fv.sv
cover: read_slang -I include --top aw_mask_gen_fv -G QP_MAX=7 aw_mask_leaf.v aw_mask_gen.v aw_mask_gen_fv.sv
groups: read_slang -I include --top aw_mask_gen_fv -G QP_MAX=200 aw_mask_leaf.v aw_mask_gen.v aw_mask_gen_fv.sv
prep -top aw_mask_gen_fv

[files]
../../rtl/include
../../rtl/units/aw_mask_leaf.v
../../rtl/units/aw_mask_gen.v
aw_mask_gen_fv.sv
