// ============================================================================
// aw_attn_bind.sv : Checker bind for aw_attn
// ============================================================================

// aw_qk keeps its visibility vector internal, so it is taken by its
// hierarchical name.
bind aw_attn aw_attn_sva #(
    .VARIANT(VARIANT)
) u_aw_attn_sva (
    .*,
    .qk_visible(u_qk.visible_q)
);
