// ============================================================================
// aw_kvbuf_bind.sv : Checker bind for aw_kvbuf
// ============================================================================

bind aw_kvbuf aw_kvbuf_sva #(.VARIANT(VARIANT)) u_aw_kvbuf_sva (.*);
