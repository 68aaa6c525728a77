# ============================================================================
# aw_mask_order.sby : Page generator order proof
# ============================================================================

[tasks]
proof
groups
leaves
leaves_cover
block
fields
cover

[options]
proof: mode bmc
proof: depth 25
groups: mode bmc
groups: depth 23
leaves: mode bmc
leaves: depth 27
leaves_cover: mode cover
leaves_cover: depth 25
block: mode bmc
block: depth 29
fields: mode prove
fields: depth 4
cover: mode cover
cover: depth 32
timeout 720

[engines]
smtbmc bitwuzla

[script]
proof: read_slang -I include --top aw_mask_gen_fv -G QP_MAX=7 aw_mask_leaf.v aw_mask_gen.v aw_mask_gen_fv.sv
cover: read_slang -I include --top aw_mask_gen_fv -G QP_MAX=7 aw_mask_leaf.v aw_mask_gen.v aw_mask_gen_fv.sv
groups: read_slang -I include --top aw_mask_gen_fv -G QP_MAX=200 aw_mask_leaf.v aw_mask_gen.v aw_mask_gen_fv.sv
leaves: read_slang -I include --top aw_mask_gen_fv -G QP_MAX=200 -G WINDOW_ONLY=1 aw_mask_leaf.v aw_mask_gen.v aw_mask_gen_fv.sv
leaves_cover: read_slang -I include --top aw_mask_gen_fv -G QP_MAX=200 -G WINDOW_ONLY=1 aw_mask_leaf.v aw_mask_gen.v aw_mask_gen_fv.sv
block: read_slang -I include --top aw_mask_gen_fv -G QP_MAX=2 aw_mask_leaf.v aw_mask_gen.v aw_mask_gen_fv.sv
fields: read_slang -I include --top aw_mask_gen_fv -G QP_MAX=16383 aw_mask_leaf.v aw_mask_gen.v aw_mask_gen_fv.sv
prep -top aw_mask_gen_fv
# The fields task keeps only the tree field assertions and the job
# invariants that they need, which close by induction at every query page.
fields: chformal -remove t:$check n:a_* %i n:a_j0 n:a_block_only_visit n:a_job_* %u %u %d
fields: select -assert-count 8 t:$check n:a_* %i
# The leaves cover task keeps the two covers of a second token, which the
# groups task does not reach within its bound.
leaves_cover: chformal -remove t:$check n:c_* %i n:c_second_visit n:c_end_after_visit %u %d
leaves_cover: select -assert-count 2 t:$check n:c_* %i

[files]
../../rtl/include
../../rtl/units/aw_mask_leaf.v
../../rtl/units/aw_mask_gen.v
aw_mask_gen_fv.sv
