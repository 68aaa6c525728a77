# ============================================================================
# tests.mk : Tests run by make test
# ============================================================================

#       name          file list                  top        seed  simulator  plusargs                     random start
$(call test, lib_random,   dv/unit/lib/tb_aw_lib.f, tb_aw_lib, 1,    both,      +cycles=20000 +reset_every=1500)
$(call test, lib_two_state, dv/unit/lib/tb_aw_lib.f, tb_aw_lib, 7,    sim,       +cycles=5000,                aw_lib_fifo aw_lib_ram_sp aw_lib_rst_sync)
$(call test, fp_exp2_sweep, dv/unit/arith/tb_aw_fp_exp2.f, tb_aw_fp_exp2, 1, both, )
$(call test, fp_arith,      dv/unit/arith/tb_aw_fp_arith.f, tb_aw_fp_arith, 1, both, )
$(call test, append_quant_scales, dv/unit/append/tb_aw_append_quant.f, tb_aw_append_quant, 1, both, )
$(call test, append_random,   dv/unit/append/tb_aw_append.f, tb_aw_append,    3, both, )
$(call test, append_random_i8, dv/unit/append/tb_aw_append.f, tb_aw_append_i8, 4, both, )
$(call test, append_quant_f8, dv/unit/append/tb_aw_append_quant_f8.f, tb_aw_append_quant_f8, 1, both, )
$(call test, kv8_codes,     dv/unit/kv8/tb_aw_fp_kv8_to_bf16.f, tb_aw_fp_kv8_to_bf16, 1, both, )
$(call test, fetch_random,    dv/unit/fetch/tb_aw_fetch.f, tb_aw_fetch,    1, both, +cycles=40000)
$(call test, fetch_random_i8, dv/unit/fetch/tb_aw_fetch.f, tb_aw_fetch_i8, 2, both, +cycles=40000)
$(call test, model_selftest, dv/model/tb_model_selftest.f, tb_model_selftest, 1, both,    )
$(call test, model_cases,    dv/model/tb_model_dump.f,     tb_model_dump,     1, both,    +cases=dv/tests/cases)
$(call test, mask_random,     dv/unit/mask/tb_aw_mask.f,   tb_aw_mask,     1, both, )
$(call test, mask_bitmap_gap, dv/unit/mask/tb_aw_mask.f,   tb_aw_mask,     1, both, +bitmap_gap)
$(call test, qk_random,       dv/unit/qk/tb_aw_qk.f,       tb_aw_qk,       1, both, )
$(call test, qk_random_i8,    dv/unit/qk/tb_aw_qk.f,       tb_aw_qk_i8,    2, both, )
$(call test, smax_random,     dv/unit/smax/tb_aw_smax.f,   tb_aw_smax,     1, both, )
$(call test, smax_random_i8,  dv/unit/smax/tb_aw_smax.f,   tb_aw_smax_i8,  2, both, )
$(call test, pv_random,       dv/unit/pv/tb_aw_pv.f,       tb_aw_pv,       1, both, )
$(call test, pv_random_i8,    dv/unit/pv/tb_aw_pv.f,       tb_aw_pv_i8,    2, both, )
$(call test, pv_random_f8,    dv/unit/pv/tb_aw_pv.f,       tb_aw_pv_f8,    3, both, )
$(call test, csr_ring_wrap,   dv/unit/csr/tb_aw_csr_ring.f, tb_aw_csr_ring, 1, both, )
$(call test, csr_slot_reuse,  dv/unit/csr/tb_aw_csr_ring.f, tb_aw_csr_ring, 2, both, +TEST=slot_reuse)

# ---- Top level, -B16 ----
#       name                       file list                  top         seed  simulator  plusargs                            random start
$(call test, one_page,                  dv/tb/tb_aw_attn_b16.f, tb_aw_attn, 1,    both,      +TEST=one_page,                     aw_attn)
$(call test, multi_page,                dv/tb/tb_aw_attn_b16.f, tb_aw_attn, 2,    both,      +TEST=multi_page)
$(call test, back_to_back,              dv/tb/tb_aw_attn_b16.f, tb_aw_attn, 3,    both,      +TEST=back_to_back)
$(call test, append,                    dv/tb/tb_aw_attn_b16.f, tb_aw_attn, 4,    both,      +TEST=append)
$(call test, append_new_page,           dv/tb/tb_aw_attn_b16.f, tb_aw_attn, 5,    both,      +TEST=append_new_page)
$(call test, tail_stale,                dv/tb/tb_aw_attn_b16.f, tb_aw_attn, 6,    both,      +TEST=tail_stale)
$(call test, append_order,              dv/tb/tb_aw_attn_b16.f, tb_aw_attn, 7,    both,      +TEST=append_order)
$(call test, fault_below_tail_append,   dv/tb/tb_aw_attn_b16.f, tb_aw_attn, 8,    both,      +TEST=fault_below_tail_append)
$(call test, bad_mask_append,           dv/tb/tb_aw_attn_b16.f, tb_aw_attn, 9,    both,      +TEST=bad_mask_append)
$(call test, fault_order,               dv/tb/tb_aw_attn_b16.f, tb_aw_attn, 10,   both,      +TEST=fault_order)
$(call test, cache_stale,               dv/tb/tb_aw_attn_b16.f, tb_aw_attn, 11,   both,      +TEST=cache_stale)
$(call test, accuracy_dr07,             dv/tb/tb_aw_attn_b16.f, tb_aw_attn, 12,   both,      +TEST=accuracy_dr07)
$(call test, accuracy_random,           dv/tb/tb_aw_attn_b16.f, tb_aw_attn, 13,   both,      +TEST=accuracy_random)
$(call test, two_level_short,           dv/tb/tb_aw_attn_b16.f, tb_aw_attn, 14,   both,      +TEST=two_level_short)
$(call test, urgent_start,              dv/tb/tb_aw_attn_b16.f, tb_aw_attn, 15,   both,      +TEST=urgent_start)
$(call test, urgent_no_pages,           dv/tb/tb_aw_attn_b16.f, tb_aw_attn, 16,   both,      +TEST=urgent_no_pages)
$(call test, latency,                   dv/tb/tb_aw_attn_b16.f, tb_aw_attn, 17,   both,      +TEST=latency)
$(call test, result_write_error,        dv/tb/tb_aw_attn_b16.f, tb_aw_attn, 18,   both,      +TEST=result_write_error)
$(call test, len_zero,                  dv/tb/tb_aw_attn_b16.f, tb_aw_attn, 19,   both,      +TEST=len_zero)
$(call test, len_zero_append,           dv/tb/tb_aw_attn_b16.f, tb_aw_attn, 20,   both,      +TEST=len_zero_append)
$(call test, same_pair_urgent,          dv/tb/tb_aw_attn_b16.f, tb_aw_attn, 21,   both,      +TEST=same_pair_urgent)
$(call test, urgent_slot_pressure,      dv/tb/tb_aw_attn_b16.f, tb_aw_attn, 22,   both,      +TEST=urgent_slot_pressure)
$(call test, urgent_slot_sweep,         dv/tb/tb_aw_attn_b16.f, tb_aw_attn, 49,   both,      +TEST=urgent_slot_sweep +max_cycles=150000)
$(call test, urgent_start_loaded,       dv/tb/tb_aw_attn_b16.f, tb_aw_attn, 50,   both,      +TEST=urgent_start_loaded +max_cycles=150000)
$(call test, append_unvisited_tail,     dv/tb/tb_aw_attn_b16.f, tb_aw_attn, 23,   both,      +TEST=append_unvisited_tail)
$(call test, append_no_visit,           dv/tb/tb_aw_attn_b16.f, tb_aw_attn, 24,   both,      +TEST=append_no_visit)
$(call test, urgent_same_pair_readonly, dv/tb/tb_aw_attn_b16.f, tb_aw_attn, 25,   both,      +TEST=urgent_same_pair_readonly)
$(call test, q_error_append,            dv/tb/tb_aw_attn_b16.f, tb_aw_attn, 26,   both,      +TEST=q_error_append)
$(call test, reset_mid_traffic,         dv/tb/tb_aw_attn_b16.f, tb_aw_attn, 27,   both,      +TEST=reset_mid_traffic)
$(call test, random,                    dv/tb/tb_aw_attn_b16.f, tb_aw_attn, 1,    both,      +TEST=random,                       aw_attn)
$(call test, random_seed2,              dv/tb/tb_aw_attn_b16.f, tb_aw_attn, 2,    both,      +TEST=random)
$(call test, bitmap_last_page,          dv/tb/tb_aw_attn_b16.f, tb_aw_attn, 28,   both,      +TEST=bitmap_last_page)
$(call test, record_write_error,        dv/tb/tb_aw_attn_b16.f, tb_aw_attn, 29,   both,      +TEST=record_write_error)
$(call test, registers,                 dv/tb/tb_aw_attn_b16.f, tb_aw_attn, 30,   both,      +TEST=registers,                    aw_attn)
$(call test, cring_full,                dv/tb/tb_aw_attn_b16.f, tb_aw_attn, 47,   both,      +TEST=cring_full)
$(call test, ptw_round_robin,           dv/tb/tb_aw_attn_b16.f, tb_aw_attn, 51,   both,      +TEST=ptw_round_robin)
$(call test, mask_field_maxima,         dv/tb/tb_aw_attn_b16.f, tb_aw_attn, 53,   both,      +TEST=mask_field_maxima +max_cycles=250000)
$(call test, error_ops,                 dv/tb/tb_aw_attn_b16.f, tb_aw_attn, 54,   both,      +TEST=error_ops)
$(call test, append_write_error,        dv/tb/tb_aw_attn_b16.f, tb_aw_attn, 60,   both,      +TEST=append_write_error)
$(call test, append_special,            dv/tb/tb_aw_attn_b16.f, tb_aw_attn, 56,   both,      +TEST=append_special)
$(call test, write_backlog,             dv/tb/tb_aw_attn_b16.f, tb_aw_attn, 58,   both,      +TEST=write_backlog)
$(call test, kv_inflight_mid,           dv/tb/tb_aw_attn_b16.f, tb_aw_attn, 59,   both,      +TEST=kv_inflight_mid)
$(call test, append_last_slot_unvisited, dv/tb/tb_aw_attn_b16.f, tb_aw_attn, 89,  both,      +TEST=append_last_slot_unvisited)
$(call test, two_parked,                dv/tb/tb_aw_attn_b16.f, tb_aw_attn, 90,   both,      +TEST=two_parked)
$(call test, kv_inflight_lower,         dv/tb/tb_aw_attn_b16.f, tb_aw_attn, 89,   both,      +TEST=kv_inflight_lower +max_cycles=150000)
$(call test, register_share,            dv/tb/tb_aw_attn_b16.f, tb_aw_attn, 93,   both,      +TEST=register_share)
$(call test, nan_elements,              dv/tb/tb_aw_attn_b16.f, tb_aw_attn, 120,  both,      +TEST=nan_elements)

# ---- Top level, -I8 ----
$(call test, one_page_i8,               dv/tb/tb_aw_attn_i8.f,  tb_aw_attn, 31,   both,      +TEST=one_page)
$(call test, append_i8,                 dv/tb/tb_aw_attn_i8.f,  tb_aw_attn, 32,   both,      +TEST=append)
$(call test, accuracy_dr07_i8,          dv/tb/tb_aw_attn_i8.f,  tb_aw_attn, 38,   both,      +TEST=accuracy_dr07)
$(call test, accuracy_random_i8,        dv/tb/tb_aw_attn_i8.f,  tb_aw_attn, 33,   both,      +TEST=accuracy_random)
$(call test, i8_zero_vscale,            dv/tb/tb_aw_attn_i8.f,  tb_aw_attn, 34,   both,      +TEST=i8_zero_vscale)
$(call test, cache_stale_i8,            dv/tb/tb_aw_attn_i8.f,  tb_aw_attn, 51,   both,      +TEST=cache_stale)
$(call test, urgent_slot_sweep_i8,      dv/tb/tb_aw_attn_i8.f,  tb_aw_attn, 52,   both,      +TEST=urgent_slot_sweep +max_cycles=150000)
$(call test, latency_i8,                dv/tb/tb_aw_attn_i8.f,  tb_aw_attn, 35,   both,      +TEST=latency)
$(call test, bitmap_last_page_i8,       dv/tb/tb_aw_attn_i8.f,  tb_aw_attn, 36,   both,      +TEST=bitmap_last_page)
$(call test, random_i8,                 dv/tb/tb_aw_attn_i8.f,  tb_aw_attn, 37,   both,      +TEST=random)
$(call test, record_write_error_i8,     dv/tb/tb_aw_attn_i8.f,  tb_aw_attn, 39,   both,      +TEST=record_write_error)
$(call test, registers_i8,              dv/tb/tb_aw_attn_i8.f,  tb_aw_attn, 40,   both,      +TEST=registers)
$(call test, cring_full_i8,             dv/tb/tb_aw_attn_i8.f,  tb_aw_attn, 48,   both,      +TEST=cring_full)
$(call test, error_ops_i8,              dv/tb/tb_aw_attn_i8.f,  tb_aw_attn, 55,   both,      +TEST=error_ops)
$(call test, append_write_error_i8,     dv/tb/tb_aw_attn_i8.f,  tb_aw_attn, 61,   both,      +TEST=append_write_error)
$(call test, append_special_i8,         dv/tb/tb_aw_attn_i8.f,  tb_aw_attn, 57,   both,      +TEST=append_special)
$(call test, append_last_slot_unvisited_i8, dv/tb/tb_aw_attn_i8.f, tb_aw_attn, 91, both,   +TEST=append_last_slot_unvisited)
$(call test, two_parked_i8,             dv/tb/tb_aw_attn_i8.f,  tb_aw_attn, 92,   both,      +TEST=two_parked)
$(call test, kv_inflight_lower_i8,      dv/tb/tb_aw_attn_i8.f,  tb_aw_attn, 90,   both,      +TEST=kv_inflight_lower +max_cycles=150000)
$(call test, register_share_i8,         dv/tb/tb_aw_attn_i8.f,  tb_aw_attn, 94,   both,      +TEST=register_share)
$(call test, scale_extremes,            dv/tb/tb_aw_attn_i8.f,  tb_aw_attn, 121,  both,      +TEST=scale_extremes)
$(call test, append_zero_scales,        dv/tb/tb_aw_attn_i8.f,  tb_aw_attn, 122,  both,      +TEST=append_zero_scales)
$(call test, append_small_products_i8,  dv/tb/tb_aw_attn_i8.f,  tb_aw_attn, 139,  both,      +TEST=append_small_products)

# ---- Top level, -F8 ----
# Runs that reach the E4M3 converters, the -F8 append, the 8-bit layout or
# the VERSION value run in both simulators. The rest repeat paths that do
# not depend on the element format and run in the simulator only, or with
# make long.
#       name                       file list                  top         seed  simulator  plusargs                            random start
$(call test, one_page_f8,               dv/tb/tb_aw_attn_f8.f,  tb_aw_attn, 123,  both,      +TEST=one_page)
$(call test, accuracy_random_f8,        dv/tb/tb_aw_attn_f8.f,  tb_aw_attn, 124,  both,      +TEST=accuracy_random)
$(call test, nan_elements_f8,           dv/tb/tb_aw_attn_f8.f,  tb_aw_attn, 125,  both,      +TEST=nan_elements)
$(call test, scale_extremes_f8,         dv/tb/tb_aw_attn_f8.f,  tb_aw_attn, 126,  both,      +TEST=scale_extremes)
$(call test, append_f8,                 dv/tb/tb_aw_attn_f8.f,  tb_aw_attn, 127,  both,      +TEST=append)
$(call test, append_zero_scales_f8,     dv/tb/tb_aw_attn_f8.f,  tb_aw_attn, 128,  both,      +TEST=append_zero_scales)
$(call test, append_large_scales_f8,    dv/tb/tb_aw_attn_f8.f,  tb_aw_attn, 138,  both,      +TEST=append_large_scales)
$(call test, registers_f8,              dv/tb/tb_aw_attn_f8.f,  tb_aw_attn, 129,  both,      +TEST=registers,                    aw_attn)
$(call test, bad_descriptor_f8,         dv/tb/tb_aw_attn_f8.f,  tb_aw_attn, 130,  both,      +TEST=bad_descriptor)
$(call test, append_new_page_f8,        dv/tb/tb_aw_attn_f8.f,  tb_aw_attn, 131,  sim,       +TEST=append_new_page)
$(call test, latency_append_f8,         dv/tb/tb_aw_attn_f8.f,  tb_aw_attn, 132,  sim,       +TEST=latency_append)
$(call test, error_ops_f8,              dv/tb/tb_aw_attn_f8.f,  tb_aw_attn, 133,  sim,       +TEST=error_ops)
$(call test, latency_f8,                dv/tb/tb_aw_attn_f8.f,  tb_aw_attn, 134,  sim,       +TEST=latency)
$(call test, random_f8,                 dv/tb/tb_aw_attn_f8.f,  tb_aw_attn, 135,  sim,       +TEST=random)

# ---- Compute arrays: dropped pages and the score page period ----
$(call test, drop_start,                dv/tb/tb_aw_attn_b16.f, tb_aw_attn, 62,   both,      +TEST=drop_start)
$(call test, drop_start_i8,             dv/tb/tb_aw_attn_i8.f,  tb_aw_attn, 63,   both,      +TEST=drop_start)
$(call test, page_period_i8,            dv/tb/tb_aw_attn_i8.f,  tb_aw_attn, 64,   both,      +TEST=page_period)

# ---- Mask line reads and subnormal scales ----
#       name                       file list                  top         seed  simulator  plusargs
$(call test, mask_leaf_unneeded,        dv/tb/tb_aw_attn_b16.f, tb_aw_attn, 62,   both,      +TEST=mask_leaf_unneeded)
$(call test, mask_leaf_needed,          dv/tb/tb_aw_attn_b16.f, tb_aw_attn, 63,   both,      +TEST=mask_leaf_needed)
$(call test, mask_straddle,             dv/tb/tb_aw_attn_b16.f, tb_aw_attn, 64,   both,      +TEST=mask_straddle)
$(call test, mask_bitmap_clear,         dv/tb/tb_aw_attn_b16.f, tb_aw_attn, 65,   both,      +TEST=mask_bitmap_clear)
$(call test, mask_len_zero,             dv/tb/tb_aw_attn_b16.f, tb_aw_attn, 66,   both,      +TEST=mask_len_zero)
$(call test, mask_leaf_unneeded_i8,     dv/tb/tb_aw_attn_i8.f,  tb_aw_attn, 67,   both,      +TEST=mask_leaf_unneeded)
$(call test, mask_leaf_needed_i8,       dv/tb/tb_aw_attn_i8.f,  tb_aw_attn, 68,   both,      +TEST=mask_leaf_needed)
$(call test, mask_straddle_i8,          dv/tb/tb_aw_attn_i8.f,  tb_aw_attn, 69,   both,      +TEST=mask_straddle)
$(call test, mask_bitmap_clear_i8,      dv/tb/tb_aw_attn_i8.f,  tb_aw_attn, 70,   both,      +TEST=mask_bitmap_clear)
$(call test, mask_len_zero_i8,          dv/tb/tb_aw_attn_i8.f,  tb_aw_attn, 71,   both,      +TEST=mask_len_zero)
$(call test, mask_line_extent,          dv/tb/tb_aw_attn_b16.f, tb_aw_attn, 73,   both,      +TEST=mask_line_extent +max_cycles=150000)
$(call test, mask_burst_split,          dv/tb/tb_aw_attn_b16.f, tb_aw_attn, 74,   both,      +TEST=mask_burst_split +max_cycles=250000)
$(call test, mask_footprint_edge,       dv/tb/tb_aw_attn_b16.f, tb_aw_attn, 75,   both,      +TEST=mask_footprint_edge)
$(call test, append_unneeded_leaf_error, dv/tb/tb_aw_attn_b16.f, tb_aw_attn, 76,  both,      +TEST=append_unneeded_leaf_error)
$(call test, latency_append,            dv/tb/tb_aw_attn_b16.f, tb_aw_attn, 77,   both,      +TEST=latency_append)
$(call test, mask_overlap_write,        dv/tb/tb_aw_attn_b16.f, tb_aw_attn, 78,   both,      +TEST=mask_overlap_write)
$(call test, latency_far_page,          dv/tb/tb_aw_attn_b16.f, tb_aw_attn, 85,   both,      +TEST=latency_far_page)
$(call test, latency_late_leaf,         dv/tb/tb_aw_attn_b16.f, tb_aw_attn, 280,  both,      +TEST=latency_late_leaf)
$(call test, latency_late_leaf_urgent,  dv/tb/tb_aw_attn_b16.f, tb_aw_attn, 284,  both,      +TEST=latency_late_leaf_urgent)
$(call test, mask_error_order,          dv/tb/tb_aw_attn_b16.f, tb_aw_attn, 87,   both,      +TEST=mask_error_order)
$(call test, mask_header_after_abort,   dv/tb/tb_aw_attn_b16.f, tb_aw_attn, 89,   both,      +TEST=mask_header_after_abort)
$(call test, mask_line_extent_i8,       dv/tb/tb_aw_attn_i8.f,  tb_aw_attn, 79,   both,      +TEST=mask_line_extent +max_cycles=150000)
$(call test, mask_burst_split_i8,       dv/tb/tb_aw_attn_i8.f,  tb_aw_attn, 80,   both,      +TEST=mask_burst_split +max_cycles=250000)
$(call test, mask_footprint_edge_i8,    dv/tb/tb_aw_attn_i8.f,  tb_aw_attn, 81,   both,      +TEST=mask_footprint_edge)
$(call test, append_unneeded_leaf_error_i8, dv/tb/tb_aw_attn_i8.f, tb_aw_attn, 82, both,     +TEST=append_unneeded_leaf_error)
$(call test, latency_append_i8,         dv/tb/tb_aw_attn_i8.f,  tb_aw_attn, 83,   both,      +TEST=latency_append)
$(call test, mask_overlap_write_i8,     dv/tb/tb_aw_attn_i8.f,  tb_aw_attn, 84,   both,      +TEST=mask_overlap_write)
$(call test, latency_far_page_i8,       dv/tb/tb_aw_attn_i8.f,  tb_aw_attn, 86,   both,      +TEST=latency_far_page)
$(call test, latency_late_leaf_i8,      dv/tb/tb_aw_attn_i8.f,  tb_aw_attn, 281,  both,      +TEST=latency_late_leaf)
$(call test, mask_error_order_i8,       dv/tb/tb_aw_attn_i8.f,  tb_aw_attn, 88,   both,      +TEST=mask_error_order)
$(call test, mask_header_after_abort_i8, dv/tb/tb_aw_attn_i8.f, tb_aw_attn, 90,   both,      +TEST=mask_header_after_abort)
$(call test, mask_header_after_abort_f8, dv/tb/tb_aw_attn_f8.f, tb_aw_attn, 91,   both,      +TEST=mask_header_after_abort)
$(call test, i8_subnormal_scales,       dv/tb/tb_aw_attn_i8.f,  tb_aw_attn, 72,   both,      +TEST=i8_subnormal_scales)

# ---- Inputs outside the FP32 range ----
$(call test, fp32_overflow,             dv/tb/tb_aw_attn_b16.f, tb_aw_attn, 93,   both,      +TEST=fp32_overflow)
$(call test, fp32_overflow_i8,          dv/tb/tb_aw_attn_i8.f,  tb_aw_attn, 94,   both,      +TEST=fp32_overflow)
$(call test, kv_error_below_tail_append, dv/tb/tb_aw_attn_b16.f, tb_aw_attn, 95,  both,      +TEST=kv_error_below_tail_append)
$(call test, kv_error_below_tail_append_i8, dv/tb/tb_aw_attn_i8.f, tb_aw_attn, 96, both,     +TEST=kv_error_below_tail_append)

# ---- Quarter page buffers ----
#       name                       file list                  top         seed  simulator  plusargs
$(call test, kv_error_k1_late_k0,       dv/tb/tb_aw_attn_b16.f, tb_aw_attn, 97,   both,      +TEST=kv_error_k1_late_k0)
$(call test, kv_error_k1_late_k0_i8,    dv/tb/tb_aw_attn_i8.f,  tb_aw_attn, 98,   both,      +TEST=kv_error_k1_late_k0)
$(call test, kv_error_v1_after_v0,      dv/tb/tb_aw_attn_b16.f, tb_aw_attn, 99,   both,      +TEST=kv_error_v1_after_v0)
$(call test, kv_error_v1_after_v0_i8,   dv/tb/tb_aw_attn_i8.f,  tb_aw_attn, 100,  both,      +TEST=kv_error_v1_after_v0)
$(call test, quarters_out_of_order,     dv/tb/tb_aw_attn_b16.f, tb_aw_attn, 101,  both,      +TEST=quarters_out_of_order)
$(call test, quarters_out_of_order_i8,  dv/tb/tb_aw_attn_i8.f,  tb_aw_attn, 102,  both,      +TEST=quarters_out_of_order)
$(call test, append_write_error_one_page, dv/tb/tb_aw_attn_b16.f, tb_aw_attn, 103, both,     +TEST=append_write_error_one_page)
$(call test, append_write_error_one_page_i8, dv/tb/tb_aw_attn_i8.f, tb_aw_attn, 104, both,   +TEST=append_write_error_one_page)
$(call test, reset_mid_page,            dv/tb/tb_aw_attn_b16.f, tb_aw_attn, 105,  both,      +TEST=reset_mid_page)
$(call test, reset_mid_page_i8,         dv/tb/tb_aw_attn_i8.f,  tb_aw_attn, 106,  both,      +TEST=reset_mid_page)
$(call test, urgent_append_fail_drain,  dv/tb/tb_aw_attn_b16.f, tb_aw_attn, 107,  both,      +TEST=urgent_append_fail_drain)
$(call test, urgent_append_fail_drain_i8, dv/tb/tb_aw_attn_i8.f, tb_aw_attn, 108, both,      +TEST=urgent_append_fail_drain)
$(call test, drop_behind_running,       dv/tb/tb_aw_attn_b16.f, tb_aw_attn, 109,  both,      +TEST=drop_behind_running)
$(call test, drop_behind_running_i8,    dv/tb/tb_aw_attn_i8.f,  tb_aw_attn, 110,  both,      +TEST=drop_behind_running)
$(call test, kv_error_k1_late,          dv/tb/tb_aw_attn_b16.f, tb_aw_attn, 111,  both,      +TEST=kv_error_k1_late)
$(call test, kv_error_k1_late_i8,       dv/tb/tb_aw_attn_i8.f,  tb_aw_attn, 112,  both,      +TEST=kv_error_k1_late)
$(call test, kv_error_pages_behind,     dv/tb/tb_aw_attn_b16.f, tb_aw_attn, 113,  both,      +TEST=kv_error_pages_behind)
$(call test, kv_error_pages_behind_seed2, dv/tb/tb_aw_attn_b16.f, tb_aw_attn, 114, both,     +TEST=kv_error_pages_behind)
$(call test, kv_error_pages_behind_seed3, dv/tb/tb_aw_attn_b16.f, tb_aw_attn, 115, both,     +TEST=kv_error_pages_behind)
$(call test, qk_early_start,            dv/tb/tb_aw_attn_b16.f, tb_aw_attn, 116,  both,      +TEST=qk_early_start)
$(call test, qk_early_start_i8,         dv/tb/tb_aw_attn_i8.f,  tb_aw_attn, 117,  both,      +TEST=qk_early_start)
$(call test, urgent_slot_sweep_append,  dv/tb/tb_aw_attn_b16.f, tb_aw_attn, 118,  both,      +TEST=urgent_slot_sweep_append)
$(call test, urgent_slot_sweep_append_i8, dv/tb/tb_aw_attn_i8.f, tb_aw_attn, 119, both,      +TEST=urgent_slot_sweep_append)
$(call test, urgent_append_long,        dv/tb/tb_aw_attn_b16.f, tb_aw_attn, 282,  both,      +TEST=urgent_append_long +max_cycles=400000)
$(call test, urgent_append_long_i8,     dv/tb/tb_aw_attn_i8.f,  tb_aw_attn, 283,  both,      +TEST=urgent_append_long +max_cycles=400000)
# ---- Bulk pause for an urgent job ----
$(call test, bulk_pause,                dv/tb/tb_aw_attn_b16.f, tb_aw_attn, 97,   both,      +TEST=bulk_pause)
$(call test, bulk_pause_i8,             dv/tb/tb_aw_attn_i8.f,  tb_aw_attn, 98,   both,      +TEST=bulk_pause)
$(call test, bulk_pause_accept,         dv/tb/tb_aw_attn_b16.f, tb_aw_attn, 99,   both,      +TEST=bulk_pause +pause_from_accept)
$(call test, bulk_pause_accept_i8,      dv/tb/tb_aw_attn_i8.f,  tb_aw_attn, 100,  both,      +TEST=bulk_pause +pause_from_accept)

# ---- Errors reported out of program order ----
$(call test, error_rank,                dv/tb/tb_aw_attn_b16.f, tb_aw_attn, 101,  both,      +TEST=error_rank)
$(call test, error_rank_i8,             dv/tb/tb_aw_attn_i8.f,  tb_aw_attn, 102,  both,      +TEST=error_rank)

# ---- Q arrays across a 4 KiB boundary ----
$(call test, q_unaligned,               dv/tb/tb_aw_attn_b16.f, tb_aw_attn, 140,  both,      +TEST=q_unaligned)
$(call test, q_unaligned_i8,            dv/tb/tb_aw_attn_i8.f,  tb_aw_attn, 141,  both,      +TEST=q_unaligned)
# ---- Merge jobs ----
# A merge does not depend on the variant, so the full set runs in -B16. The
# 8-bit variants run the tests that mix merges with attention jobs of their
# own format, the two figures and one error mix.
#       name                       file list                  top         seed  simulator  plusargs
$(call test, merge_basic,               dv/tb/tb_aw_attn_b16.f, tb_aw_attn, 150,  both,      +TEST=merge_basic)
$(call test, merge_latency,             dv/tb/tb_aw_attn_b16.f, tb_aw_attn, 151,  both,      +TEST=merge_latency)
$(call test, merge_special_values,      dv/tb/tb_aw_attn_b16.f, tb_aw_attn, 152,  both,      +TEST=merge_special_values)
$(call test, merge_range_edges,         dv/tb/tb_aw_attn_b16.f, tb_aw_attn, 153,  both,      +TEST=merge_range_edges)
$(call test, merge_straddle,            dv/tb/tb_aw_attn_b16.f, tb_aw_attn, 154,  both,      +TEST=merge_straddle)
$(call test, merge_bad_desc,            dv/tb/tb_aw_attn_b16.f, tb_aw_attn, 155,  both,      +TEST=merge_bad_desc)
$(call test, merge_errors,              dv/tb/tb_aw_attn_b16.f, tb_aw_attn, 156,  both,      +TEST=merge_errors)
$(call test, merge_errors_seed2,        dv/tb/tb_aw_attn_b16.f, tb_aw_attn, 157,  both,      +TEST=merge_errors)
$(call test, merge_errors_seed3,        dv/tb/tb_aw_attn_b16.f, tb_aw_attn, 158,  both,      +TEST=merge_errors)
$(call test, merge_error_reads,         dv/tb/tb_aw_attn_b16.f, tb_aw_attn, 159,  both,      +TEST=merge_error_reads)
$(call test, merge_error_order,         dv/tb/tb_aw_attn_b16.f, tb_aw_attn, 160,  both,      +TEST=merge_error_order)
$(call test, merge_error_order_seed2,   dv/tb/tb_aw_attn_b16.f, tb_aw_attn, 161,  both,      +TEST=merge_error_order)
$(call test, merge_fail_then_merge,     dv/tb/tb_aw_attn_b16.f, tb_aw_attn, 162,  both,      +TEST=merge_fail_then_merge)
$(call test, merge_parked,              dv/tb/tb_aw_attn_b16.f, tb_aw_attn, 163,  both,      +TEST=merge_parked)
$(call test, merge_urgent_wait,         dv/tb/tb_aw_attn_b16.f, tb_aw_attn, 164,  both,      +TEST=merge_urgent_wait)
$(call test, merge_urgent_start,        dv/tb/tb_aw_attn_b16.f, tb_aw_attn, 165,  both,      +TEST=merge_urgent_start)
$(call test, reset_mid_merge,           dv/tb/tb_aw_attn_b16.f, tb_aw_attn, 166,  both,      +TEST=reset_mid_merge)
$(call test, merge_accuracy,            dv/tb/tb_aw_attn_b16.f, tb_aw_attn, 167,  both,      +TEST=merge_accuracy)
$(call test, merge_end_to_end,          dv/tb/tb_aw_attn_b16.f, tb_aw_attn, 168,  both,      +TEST=merge_end_to_end)
$(call test, merge_basic_i8,            dv/tb/tb_aw_attn_i8.f,  tb_aw_attn, 170,  both,      +TEST=merge_basic)
$(call test, merge_latency_i8,          dv/tb/tb_aw_attn_i8.f,  tb_aw_attn, 171,  both,      +TEST=merge_latency)
$(call test, merge_errors_i8,           dv/tb/tb_aw_attn_i8.f,  tb_aw_attn, 172,  both,      +TEST=merge_errors)
$(call test, merge_urgent_start_i8,     dv/tb/tb_aw_attn_i8.f,  tb_aw_attn, 173,  both,      +TEST=merge_urgent_start)
$(call test, merge_accuracy_i8,         dv/tb/tb_aw_attn_i8.f,  tb_aw_attn, 174,  both,      +TEST=merge_accuracy)
$(call test, merge_end_to_end_i8,       dv/tb/tb_aw_attn_i8.f,  tb_aw_attn, 175,  both,      +TEST=merge_end_to_end)
$(call test, merge_basic_f8,            dv/tb/tb_aw_attn_f8.f,  tb_aw_attn, 176,  both,      +TEST=merge_basic)
$(call test, merge_latency_f8,          dv/tb/tb_aw_attn_f8.f,  tb_aw_attn, 177,  both,      +TEST=merge_latency)
$(call test, merge_errors_f8,           dv/tb/tb_aw_attn_f8.f,  tb_aw_attn, 178,  both,      +TEST=merge_errors)
$(call test, merge_urgent_start_f8,     dv/tb/tb_aw_attn_f8.f,  tb_aw_attn, 179,  both,      +TEST=merge_urgent_start)
$(call test, merge_accuracy_f8,         dv/tb/tb_aw_attn_f8.f,  tb_aw_attn, 180,  both,      +TEST=merge_accuracy)
$(call test, merge_end_to_end_f8,       dv/tb/tb_aw_attn_f8.f,  tb_aw_attn, 181,  both,      +TEST=merge_end_to_end)

# ---- Tree jobs ----
# Every tree test runs in each variant, apart from tree_hidden_nan, whose NaN
# elements INT8 cannot hold.
#       name                       file list                  top         seed  simulator  plusargs
$(call test, tree_basic,                dv/tb/tb_aw_attn_b16.f, tb_aw_attn, 200,  both,      +TEST=tree_basic)
$(call test, tree_block_boundary,       dv/tb/tb_aw_attn_b16.f, tb_aw_attn, 201,  both,      +TEST=tree_block_boundary)
$(call test, tree_len_eq_t,             dv/tb/tb_aw_attn_b16.f, tb_aw_attn, 202,  both,      +TEST=tree_len_eq_t)
$(call test, tree_full_context,         dv/tb/tb_aw_attn_b16.f, tb_aw_attn, 203,  both,      +TEST=tree_full_context)
$(call test, tree_no_block_select,      dv/tb/tb_aw_attn_b16.f, tb_aw_attn, 204,  both,      +TEST=tree_no_block_select)
$(call test, tree_append,               dv/tb/tb_aw_attn_b16.f, tb_aw_attn, 205,  both,      +TEST=tree_append)
$(call test, tree_node_jobs,            dv/tb/tb_aw_attn_b16.f, tb_aw_attn, 206,  both,      +TEST=tree_node_jobs)
$(call test, tree_zero_row,             dv/tb/tb_aw_attn_b16.f, tb_aw_attn, 207,  both,      +TEST=tree_zero_row)
$(call test, tree_hidden_nan,           dv/tb/tb_aw_attn_b16.f, tb_aw_attn, 208,  both,      +TEST=tree_hidden_nan)
$(call test, tree_bad_t,                dv/tb/tb_aw_attn_b16.f, tb_aw_attn, 209,  both,      +TEST=tree_bad_t)
$(call test, tree_line1_error,          dv/tb/tb_aw_attn_b16.f, tb_aw_attn, 210,  both,      +TEST=tree_line1_error)
$(call test, tree_mask_reads,           dv/tb/tb_aw_attn_b16.f, tb_aw_attn, 211,  both,      +TEST=tree_mask_reads)
$(call test, tree_random,               dv/tb/tb_aw_attn_b16.f, tb_aw_attn, 212,  both,      +TEST=tree_random)
$(call test, tree_reset,                dv/tb/tb_aw_attn_b16.f, tb_aw_attn, 213,  both,      +TEST=tree_reset)
$(call test, tree_latency,              dv/tb/tb_aw_attn_b16.f, tb_aw_attn, 214,  both,      +TEST=tree_latency)
$(call test, tree_accuracy,             dv/tb/tb_aw_attn_b16.f, tb_aw_attn, 215,  both,      +TEST=tree_accuracy)
$(call test, tree_basic_i8,             dv/tb/tb_aw_attn_i8.f,  tb_aw_attn, 216,  both,      +TEST=tree_basic)
$(call test, tree_block_boundary_i8,    dv/tb/tb_aw_attn_i8.f,  tb_aw_attn, 217,  both,      +TEST=tree_block_boundary)
$(call test, tree_len_eq_t_i8,          dv/tb/tb_aw_attn_i8.f,  tb_aw_attn, 218,  both,      +TEST=tree_len_eq_t)
$(call test, tree_full_context_i8,      dv/tb/tb_aw_attn_i8.f,  tb_aw_attn, 219,  both,      +TEST=tree_full_context)
$(call test, tree_no_block_select_i8,   dv/tb/tb_aw_attn_i8.f,  tb_aw_attn, 220,  both,      +TEST=tree_no_block_select)
$(call test, tree_append_i8,            dv/tb/tb_aw_attn_i8.f,  tb_aw_attn, 221,  both,      +TEST=tree_append)
$(call test, tree_node_jobs_i8,         dv/tb/tb_aw_attn_i8.f,  tb_aw_attn, 222,  both,      +TEST=tree_node_jobs)
$(call test, tree_zero_row_i8,          dv/tb/tb_aw_attn_i8.f,  tb_aw_attn, 223,  both,      +TEST=tree_zero_row)
$(call test, tree_bad_t_i8,             dv/tb/tb_aw_attn_i8.f,  tb_aw_attn, 224,  both,      +TEST=tree_bad_t)
$(call test, tree_line1_error_i8,       dv/tb/tb_aw_attn_i8.f,  tb_aw_attn, 225,  both,      +TEST=tree_line1_error)
$(call test, tree_mask_reads_i8,        dv/tb/tb_aw_attn_i8.f,  tb_aw_attn, 226,  both,      +TEST=tree_mask_reads)
$(call test, tree_random_i8,            dv/tb/tb_aw_attn_i8.f,  tb_aw_attn, 227,  both,      +TEST=tree_random)
$(call test, tree_reset_i8,             dv/tb/tb_aw_attn_i8.f,  tb_aw_attn, 228,  both,      +TEST=tree_reset)
$(call test, tree_latency_i8,           dv/tb/tb_aw_attn_i8.f,  tb_aw_attn, 229,  both,      +TEST=tree_latency)
$(call test, tree_accuracy_i8,          dv/tb/tb_aw_attn_i8.f,  tb_aw_attn, 230,  both,      +TEST=tree_accuracy)
$(call test, tree_basic_f8,             dv/tb/tb_aw_attn_f8.f,  tb_aw_attn, 231,  both,      +TEST=tree_basic)
$(call test, tree_block_boundary_f8,    dv/tb/tb_aw_attn_f8.f,  tb_aw_attn, 232,  both,      +TEST=tree_block_boundary)
$(call test, tree_len_eq_t_f8,          dv/tb/tb_aw_attn_f8.f,  tb_aw_attn, 233,  both,      +TEST=tree_len_eq_t)
$(call test, tree_full_context_f8,      dv/tb/tb_aw_attn_f8.f,  tb_aw_attn, 234,  both,      +TEST=tree_full_context)
$(call test, tree_no_block_select_f8,   dv/tb/tb_aw_attn_f8.f,  tb_aw_attn, 235,  both,      +TEST=tree_no_block_select)
$(call test, tree_append_f8,            dv/tb/tb_aw_attn_f8.f,  tb_aw_attn, 236,  both,      +TEST=tree_append)
$(call test, tree_node_jobs_f8,         dv/tb/tb_aw_attn_f8.f,  tb_aw_attn, 237,  both,      +TEST=tree_node_jobs)
$(call test, tree_zero_row_f8,          dv/tb/tb_aw_attn_f8.f,  tb_aw_attn, 238,  both,      +TEST=tree_zero_row)
$(call test, tree_hidden_nan_f8,        dv/tb/tb_aw_attn_f8.f,  tb_aw_attn, 239,  both,      +TEST=tree_hidden_nan)
$(call test, tree_bad_t_f8,             dv/tb/tb_aw_attn_f8.f,  tb_aw_attn, 240,  both,      +TEST=tree_bad_t)
$(call test, tree_line1_error_f8,       dv/tb/tb_aw_attn_f8.f,  tb_aw_attn, 241,  both,      +TEST=tree_line1_error)
$(call test, tree_mask_reads_f8,        dv/tb/tb_aw_attn_f8.f,  tb_aw_attn, 242,  both,      +TEST=tree_mask_reads)
$(call test, tree_random_f8,            dv/tb/tb_aw_attn_f8.f,  tb_aw_attn, 243,  both,      +TEST=tree_random)
$(call test, tree_reset_f8,             dv/tb/tb_aw_attn_f8.f,  tb_aw_attn, 244,  both,      +TEST=tree_reset)
$(call test, tree_latency_f8,           dv/tb/tb_aw_attn_f8.f,  tb_aw_attn, 245,  both,      +TEST=tree_latency)
$(call test, tree_accuracy_f8,          dv/tb/tb_aw_attn_f8.f,  tb_aw_attn, 246,  both,      +TEST=tree_accuracy)
$(call test, tree_partial_nan,          dv/tb/tb_aw_attn_b16.f, tb_aw_attn, 247,  both,      +TEST=tree_partial_nan)
$(call test, tree_partial_nan_i8,       dv/tb/tb_aw_attn_i8.f,  tb_aw_attn, 248,  both,      +TEST=tree_partial_nan)
$(call test, tree_partial_nan_f8,       dv/tb/tb_aw_attn_f8.f,  tb_aw_attn, 249,  both,      +TEST=tree_partial_nan)
$(call test, tree_hidden_special,       dv/tb/tb_aw_attn_b16.f, tb_aw_attn, 250,  both,      +TEST=tree_hidden_special)
$(call test, tree_hidden_special_i8,    dv/tb/tb_aw_attn_i8.f,  tb_aw_attn, 251,  both,      +TEST=tree_hidden_special)
$(call test, tree_hidden_special_f8,    dv/tb/tb_aw_attn_f8.f,  tb_aw_attn, 252,  both,      +TEST=tree_hidden_special)
$(call test, tree_latency_offset,       dv/tb/tb_aw_attn_b16.f, tb_aw_attn, 253,  both,      +TEST=tree_latency_offset)
$(call test, tree_latency_offset_i8,    dv/tb/tb_aw_attn_i8.f,  tb_aw_attn, 254,  both,      +TEST=tree_latency_offset)
$(call test, tree_latency_offset_f8,    dv/tb/tb_aw_attn_f8.f,  tb_aw_attn, 255,  both,      +TEST=tree_latency_offset)
$(call test, tree_probe_edges,          dv/tb/tb_aw_attn_b16.f, tb_aw_attn, 260,  both,      +TEST=tree_probe_edges +max_cycles=400000)
$(call test, tree_probe_edges_i8,       dv/tb/tb_aw_attn_i8.f,  tb_aw_attn, 261,  both,      +TEST=tree_probe_edges +max_cycles=400000)
$(call test, tree_probe_edges_f8,       dv/tb/tb_aw_attn_f8.f,  tb_aw_attn, 262,  both,      +TEST=tree_probe_edges +max_cycles=400000)
$(call test, tree_probe_mix,            dv/tb/tb_aw_attn_b16.f, tb_aw_attn, 263,  both,      +TEST=tree_probe_mix +max_cycles=400000)
$(call test, tree_probe_mix_i8,         dv/tb/tb_aw_attn_i8.f,  tb_aw_attn, 264,  both,      +TEST=tree_probe_mix +max_cycles=400000)
$(call test, tree_probe_mix_f8,         dv/tb/tb_aw_attn_f8.f,  tb_aw_attn, 265,  both,      +TEST=tree_probe_mix +max_cycles=400000)
$(call test, latency_lower_line,        dv/tb/tb_aw_attn_b16.f, tb_aw_attn, 270,  both,      +TEST=latency_lower_line +max_cycles=400000)
$(call test, latency_lower_line_i8,     dv/tb/tb_aw_attn_i8.f,  tb_aw_attn, 271,  both,      +TEST=latency_lower_line +max_cycles=400000)
$(call test, latency_lower_line_f8,     dv/tb/tb_aw_attn_f8.f,  tb_aw_attn, 272,  sim,       +TEST=latency_lower_line +max_cycles=400000)

# ---- Submission slot reuse ----
#       name                       file list                  top         seed  simulator  plusargs
$(call test, slot_reuse,                dv/tb/tb_aw_attn_b16.f, tb_aw_attn, 270,  both,      +TEST=slot_reuse)
$(call test, slot_reuse_i8,             dv/tb/tb_aw_attn_i8.f,  tb_aw_attn, 271,  both,      +TEST=slot_reuse)
$(call test, slot_reuse_f8,             dv/tb/tb_aw_attn_f8.f,  tb_aw_attn, 272,  both,      +TEST=slot_reuse)

# ---- Bitmap jobs decoding at once ----
# Seeds picked by a sweep for the longest waits for a next page.
#       name                       file list                  top         seed  simulator  plusargs
$(call test, bitmap_gap,                dv/tb/tb_aw_attn_b16.f, tb_aw_attn, 1,    both,      +TEST=bitmap_gap)
$(call test, bitmap_gap_i8,             dv/tb/tb_aw_attn_i8.f,  tb_aw_attn, 6,    both,      +TEST=bitmap_gap)
$(call test, bitmap_gap_f8,             dv/tb/tb_aw_attn_f8.f,  tb_aw_attn, 6,    both,      +TEST=bitmap_gap)

# ---- Accuracy where V cancels ----
# Seeds of the random tests, found by a sweep of new seeds, whose jobs hold a
# row that sees two tokens with V of random sign. The arithmetic of the
# specification takes such a row just above 2^-8, so the runs are known
# failing.
#       name                       file list                  top         seed  simulator  plusargs
$(call test, tree_random_i8_seed1008,   dv/tb/tb_aw_attn_i8.f,  tb_aw_attn, 1008, sim,       +TEST=tree_random)
$(call test, random_f8_seed1012,        dv/tb/tb_aw_attn_f8.f,  tb_aw_attn, 1012, sim,       +TEST=random)
$(call test, tree_accuracy_f8_seed1001, dv/tb/tb_aw_attn_f8.f,  tb_aw_attn, 1001, sim,       +TEST=tree_accuracy)

# Rows built to cancel, each held to the bound on the weighted V magnitudes
$(call test, accuracy_cancel,           dv/tb/tb_aw_attn_b16.f, tb_aw_attn, 270,  sim,       +TEST=accuracy_cancel)
$(call test, accuracy_cancel_i8,        dv/tb/tb_aw_attn_i8.f,  tb_aw_attn, 271,  sim,       +TEST=accuracy_cancel)
$(call test, accuracy_cancel_f8,        dv/tb/tb_aw_attn_f8.f,  tb_aw_attn, 272,  sim,       +TEST=accuracy_cancel)

# ---- Cut down from the soak ----
# soak_seed10_i8 repeats the first 32 jobs of soak_10_i8, and runs in the
# simulator only, because Verilator draws other random values from a seed.
#       name                       file list                  top         seed  simulator  plusargs
$(call test, urgent_append_fail_pause,  dv/tb/tb_aw_attn_b16.f, tb_aw_attn, 97,   both,      +TEST=urgent_append_fail_pause +max_cycles=20000)
$(call test, urgent_append_fail_pause_i8, dv/tb/tb_aw_attn_i8.f, tb_aw_attn, 98,  both,      +TEST=urgent_append_fail_pause +max_cycles=20000)
$(call test, soak_seed10_i8,            dv/tb/tb_aw_attn_i8.f,  tb_aw_attn, 10,   sim,       +TEST=soak +jobs=32 +max_cycles=60000)

# ---- Long runs, make long only ----
# Longest first, because make long starts them in this order. two_level_full
# runs in the simulator only. Verilator takes about twice the simulator's time
# on the top level, so it would add about an hour of CPU time to make long
# (Awasa-ATTN Known Issues, section 3).
#            name                  file list                  top         seed  simulator  plusargs
$(call long_test, two_level_full,     dv/tb/tb_aw_attn_b16.f, tb_aw_attn, 42,   sim,       +TEST=two_level_full)
$(call long_test, two_level_full_i8,  dv/tb/tb_aw_attn_i8.f,  tb_aw_attn, 45,   sim,       +TEST=two_level_full)
$(call long_test, max_rise_1000,      dv/tb/tb_aw_attn_b16.f, tb_aw_attn, 41,   both,      +TEST=max_rise_1000)
$(call long_test, max_rise_1000_i8,   dv/tb/tb_aw_attn_i8.f,  tb_aw_attn, 44,   both,      +TEST=max_rise_1000)
$(call long_test, multi_page_f8,      dv/tb/tb_aw_attn_f8.f,  tb_aw_attn, 136,  sim,       +TEST=multi_page)
$(call long_test, random_seed2_f8,    dv/tb/tb_aw_attn_f8.f,  tb_aw_attn, 137,  sim,       +TEST=random)

# Random soak, one run a seed and variant, in the simulator only, like
# two_level_full (Awasa-ATTN Verification Plan, section 4.1). make long
# LONG_ONLY=soak runs them alone.
SOAK_SEEDS ?= $(shell seq 1 40)
SOAK_JOBS  ?= 100
$(foreach seed,$(SOAK_SEEDS), \
  $(call long_test, soak_$(seed),    dv/tb/tb_aw_attn_b16.f, tb_aw_attn, $(seed), sim, +TEST=soak +jobs=$(SOAK_JOBS)) \
  $(call long_test, soak_$(seed)_i8, dv/tb/tb_aw_attn_i8.f,  tb_aw_attn, $(seed), sim, +TEST=soak +jobs=$(SOAK_JOBS)))

$(call long_test, single_bit_full,    dv/tb/tb_aw_attn_b16.f, tb_aw_attn, 43,   both,      +TEST=single_bit_full)
$(call long_test, single_bit_full_i8, dv/tb/tb_aw_attn_i8.f,  tb_aw_attn, 46,   both,      +TEST=single_bit_full)
