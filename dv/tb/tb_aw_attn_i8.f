-f rtl/aw_attn_i8.f
+incdir+rtl/include
+incdir+dv/model
+incdir+dv/tb
+define+AW_TB_I8
dv/model/aw_model_pkg.sv
dv/tb/aw_tb_pkg.sv
dv/tb/aw_axi_mem.sv
dv/tb/aw_axil_driver.sv
dv/checkers/aw_append_sva.sv
dv/checkers/aw_attn_sva.sv
dv/checkers/aw_csr_sva.sv
dv/checkers/aw_fetch_sva.sv
dv/checkers/aw_kvbuf_sva.sv
dv/checkers/aw_lib_fifo_sva.sv
dv/checkers/aw_lib_ram_sp_sva.sv
dv/checkers/aw_mask_sva.sv
dv/checkers/aw_merge_acc_sva.sv
dv/checkers/aw_merge_sva.sv
dv/checkers/aw_out_sva.sv
dv/checkers/aw_ptw_sva.sv
dv/checkers/aw_pv_sva.sv
dv/checkers/aw_qk_sva.sv
dv/checkers/aw_sched_sva.sv
dv/checkers/aw_smax_sva.sv
dv/checkers/aw_binds.sv
dv/checkers/aw_append_bind.sv
dv/checkers/aw_attn_bind.sv
dv/checkers/aw_csr_bind.sv
dv/checkers/aw_fetch_bind.sv
dv/checkers/aw_kvbuf_bind.sv
dv/checkers/aw_mask_bind.sv
dv/checkers/aw_merge_acc_bind.sv
dv/checkers/aw_merge_bind.sv
dv/checkers/aw_out_bind.sv
dv/checkers/aw_pv_bind.sv
dv/checkers/aw_qk_bind.sv
dv/checkers/aw_sched_bind.sv
dv/checkers/aw_smax_bind.sv
dv/checkers/aw_ptw_bind.sv
dv/tb/tb_aw_attn.sv
