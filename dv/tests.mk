# ============================================================================
# tests.mk : Tests run by make test
# ============================================================================

#       name          file list                  top        seed  simulator  plusargs                     random start
$(call test, lib_random,   dv/unit/lib/tb_aw_lib.f, tb_aw_lib, 1,    both,      +cycles=20000 +reset_every=1500)
$(call test, lib_two_state, dv/unit/lib/tb_aw_lib.f, tb_aw_lib, 7,    sim,       +cycles=5000,                aw_lib_fifo aw_lib_ram_sp aw_lib_rst_sync)
$(call test, fp_exp2_sweep, dv/unit/arith/tb_aw_fp_exp2.f, tb_aw_fp_exp2, 1, both, )
$(call test, fp_arith,      dv/unit/arith/tb_aw_fp_arith.f, tb_aw_fp_arith, 1, both, )
$(call test, fetch_random,    dv/unit/fetch/tb_aw_fetch.f, tb_aw_fetch,    1, both, +cycles=40000)
$(call test, fetch_random_i8, dv/unit/fetch/tb_aw_fetch.f, tb_aw_fetch_i8, 2, both, +cycles=40000)
$(call test, model_selftest, dv/model/tb_model_selftest.f, tb_model_selftest, 1, both,    )
$(call test, model_cases,    dv/model/tb_model_dump.f,     tb_model_dump,     1, both,    +cases=dv/tests/cases)
$(call test, mask_random,     dv/unit/mask/tb_aw_mask.f,   tb_aw_mask,     1, both, )
