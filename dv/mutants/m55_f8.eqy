# ============================================================================
# m55_f8.eqy : Equivalence of mutant m55 on aw_qk in -F8
# ============================================================================
# Run from the top of the tree once the gate copy is written:
#   python3 dv/mutants/run.py apply dv/mutants/mutants.tsv m55 build/mutants/m55
#   eqy -f -j2 -d build/m55_f8 dv/mutants/m55_f8.eqy

[gold]
read_slang -I rtl/include --top m55_seen -G ROWS=2 -G VARIANT=3 rtl/lib/aw_fp_add.v rtl/lib/aw_fp_bf16_mul.v rtl/lib/aw_fp_kv8_to_bf16.v rtl/lib/aw_fp_max.v rtl/lib/aw_fp_mul.v rtl/units/aw_qk_qregs.v rtl/units/aw_qk_tree.v rtl/units/aw_qk_row.v rtl/units/aw_qk.v dv/mutants/m55_seen.sv

[gate]
read_slang -I rtl/include --top m55_seen -G ROWS=2 -G VARIANT=3 rtl/lib/aw_fp_add.v rtl/lib/aw_fp_bf16_mul.v rtl/lib/aw_fp_kv8_to_bf16.v rtl/lib/aw_fp_max.v rtl/lib/aw_fp_mul.v rtl/units/aw_qk_qregs.v rtl/units/aw_qk_tree.v rtl/units/aw_qk_row.v build/mutants/m55/root/rtl/units/aw_qk.v dv/mutants/m55_seen.sv

[script]
script dv/mutants/m55_copy.ys

# ============================================================================
# Unpaired signals
# ============================================================================
# Visibility stage, score and key registers and the maxima select differ
# between the copies in cycles without a score write. Names that the copy
# script has already merged into another are listed all the same.

[match *]
gold-nomatch u_qk.vis_bank
gold-nomatch u_qk.vis_j0
gold-nomatch u_qk.vis_node
gold-nomatch u_qk.vis_in_block
gold-nomatch u_qk.vis_tail
gold-nomatch u_qk.vis_outside
gold-nomatch u_qk.vis_rows
gold-nomatch u_qk.vis_next
gold-nomatch u_qk.visible_q
gold-nomatch u_qk.g_vis[0].word
gold-nomatch u_qk.g_vis[1].word
gold-nomatch u_qk.score_q
gold-nomatch u_qk.qk_sc_wr_data
gold-nomatch sc_wr_data
gold-nomatch u_qk.g_max[0].score_key_q
gold-nomatch u_qk.g_max[1].score_key_q
gold-nomatch u_qk.g_max[0].score_raw
gold-nomatch u_qk.g_max[1].score_raw
gold-nomatch u_qk.g_max[0].score_value
gold-nomatch u_qk.g_max[1].score_value
gold-nomatch u_qk.g_max[0].keep_page
gold-nomatch u_qk.g_max[1].keep_page
gold-nomatch u_qk.max_next

# ============================================================================
# Tag pipeline and front end
# ============================================================================
# A partition that reads these takes their definitions along, so the tag in
# ST_MASK is the ST_VIS tag of the cycle before, and the bank changes only
# on a pop, which clears the chunk count. -B16 keeps cycle_q under the name
# of the read address, and the 8-bit builds under its own.

[partition *]
amend u_qk.tag_q
amend u_qk.tag_s0
amend u_qk.cur_bank_q
amend u_qk.fe_state_q
amend qk_buf_rd_addr
amend u_qk.cycle_q
amend u_qk.mask_tag
amend u_qk.mask_token_end
amend qk_sc_wr_en
amend u_qk.max_write_q

# ============================================================================
# Strategies
# ============================================================================
# The deep strategy takes only the partitions that the quick one leaves
# undecided. Its depth covers the 39 tag stages and the score registers.

[strategy quick]
use sat
depth 2

[strategy deep]
use sby
depth 46
engine smtbmc bitwuzla
