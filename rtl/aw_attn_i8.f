+incdir+rtl/include
rtl/lib/macros/fakeram7_256x256.v
rtl/lib/macros/fakeram7_64x256.v
rtl/lib/aw_fp_add.v
rtl/lib/aw_fp_bf16_mul.v
rtl/lib/aw_fp_exp2.v
rtl/lib/aw_fp_kv8_to_bf16.v
rtl/lib/aw_fp_log2.v
rtl/lib/aw_fp_max.v
rtl/lib/aw_fp_mul.v
rtl/lib/aw_fp_recip.v
rtl/lib/aw_fp_to_bf16.v
rtl/lib/aw_lib_fifo.v
rtl/lib/aw_lib_ram_sp.v
rtl/lib/aw_lib_rst_sync.v
rtl/units/aw_append.v
rtl/units/aw_append_quant.v
rtl/units/aw_csr.v
rtl/units/aw_csr_cring.v
rtl/units/aw_csr_regs.v
rtl/units/aw_csr_ring.v
rtl/units/aw_fetch.v
rtl/units/aw_kvbuf.v
rtl/units/aw_mask.v
rtl/units/aw_mask_bits.v
rtl/units/aw_mask_bmap.v
rtl/units/aw_mask_gen.v
rtl/units/aw_mask_leaf.v
rtl/units/aw_mask_prio256.v
rtl/units/aw_mask_setup.v
rtl/units/aw_merge.v
rtl/units/aw_merge_acc.v
rtl/units/aw_merge_ctl.v
rtl/units/aw_out.v
rtl/units/aw_out_wr.v
rtl/units/aw_ptw.v
rtl/units/aw_ptw_xlate.v
rtl/units/aw_pv.v
rtl/units/aw_pv_array.v
rtl/units/aw_pv_merge.v
rtl/units/aw_qk.v
rtl/units/aw_qk_qregs.v
rtl/units/aw_qk_row.v
rtl/units/aw_qk_tree.v
rtl/units/aw_sched.v
rtl/units/aw_sched_alloc.v
rtl/units/aw_sched_ctx.v
rtl/units/aw_sched_merge.v
rtl/units/aw_sched_q.v
rtl/units/aw_smax.v
rtl/units/aw_smax_lane.v
rtl/top/aw_attn.v
rtl/top/aw_attn_i8.v
