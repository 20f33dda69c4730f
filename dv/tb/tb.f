-f rtl/snd_top.f
+incdir+dv/tb
dv/model/snd_fp_ref.c
dv/model/snd_ecc_model_pkg.sv
dv/model/snd_ref_model_pkg.sv
dv/tb/snd_tb_pkg.sv
dv/tb/tb_top.sv
dv/checkers/snd_amo_port_chk.sv
dv/checkers/snd_amo_port_bind.sv
dv/checkers/snd_admit_chk.sv
dv/checkers/snd_admit_bind.sv
dv/checkers/snd_admit_cov.sv
dv/checkers/snd_admit_cov_bind.sv
dv/checkers/snd_ecc_decoder_chk.sv
dv/checkers/snd_ecc_decoder_bind.sv
dv/checkers/snd_ecc_decoder_cov.sv
dv/checkers/snd_ecc_decoder_cov_bind.sv
dv/checkers/snd_ecc_encoder_chk.sv
dv/checkers/snd_ecc_encoder_bind.sv
dv/checkers/snd_error_log_chk.sv
dv/checkers/snd_error_log_bind.sv
dv/checkers/snd_fifo_chk.sv
dv/checkers/snd_fifo_bind.sv
dv/checkers/snd_hazard_tracker_chk.sv
dv/checkers/snd_hazard_tracker_bind.sv
dv/checkers/snd_entry_table_chk.sv
dv/checkers/snd_entry_table_bind.sv
dv/checkers/snd_entry_class_chk.sv
dv/checkers/snd_entry_class_bind.sv
dv/checkers/snd_retain_cache_chk.sv
dv/checkers/snd_retain_cache_bind.sv
dv/checkers/snd_pipe_chk.sv
dv/checkers/snd_pipe_bind.sv
dv/checkers/snd_vec_store_chk.sv
dv/checkers/snd_vec_store_bind.sv
dv/checkers/snd_regs_chk.sv
dv/checkers/snd_regs_bind.sv
dv/checkers/snd_resp_return_chk.sv
dv/checkers/snd_resp_return_bind.sv
dv/checkers/snd_rr_arbiter_chk.sv
dv/checkers/snd_rr_arbiter_bind.sv
dv/checkers/snd_rr_pick_chk.sv
dv/checkers/snd_rr_pick_bind.sv
dv/checkers/snd_sched_if_chk.sv
dv/checkers/snd_sched_if_bind.sv
dv/checkers/snd_sched_line_chk.sv
dv/checkers/snd_sched_line_bind.sv
dv/checkers/snd_free_list_chk.sv
dv/checkers/snd_free_list_bind.sv
dv/checkers/snd_scrubber_chk.sv
dv/checkers/snd_scrubber_bind.sv
dv/checkers/snd_tracker_alloc_chk.sv
dv/checkers/snd_tracker_alloc_bind.sv
dv/checkers/snd_pipe_cov.sv
dv/checkers/snd_pipe_cov_bind.sv
dv/checkers/snd_top_cov.sv
dv/checkers/snd_top_cov_bind.sv
dv/checkers/snd_wr_pending_fv_chk.sv
dv/checkers/snd_wr_pending_fv_bind.sv
dv/checkers/snd_entry_table_fv_chk.sv
dv/checkers/snd_entry_table_fv_bind.sv
dv/checkers/snd_op_pool_fv_chk.sv
dv/checkers/snd_op_pool_fv_bind.sv
dv/checkers/snd_axi_read_fv_chk.sv
dv/checkers/snd_axi_read_fv_bind.sv
