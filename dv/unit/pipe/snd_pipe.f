+incdir+rtl/include
+incdir+dv/unit/pipe
rtl/common/snd_fifo.v
rtl/common/snd_rr_arbiter.v
rtl/common/snd_ram_1r1w.v
rtl/ecc/snd_gf_mul_const.v
rtl/ecc/snd_ecc_encoder.v
rtl/ecc/snd_ecc_decoder.v
rtl/ecc/snd_ecc_extract.v
rtl/amo/snd_amo_alu.v
rtl/amo/snd_fp_add.v
rtl/amo/snd_vec_fp_lzc.v
rtl/amo/snd_vec_fp_adder.v
rtl/amo/snd_vec_fp_lane.v
rtl/amo/snd_vec_fp_add.v
rtl/pipe/snd_sched_if.v
rtl/pipe/snd_retain_cache.v
rtl/pipe/snd_free_list.v
rtl/pipe/snd_rr_pick.v
rtl/pipe/snd_wr_pending.v
rtl/pipe/snd_merge.v
rtl/pipe/snd_op_pool.v
rtl/pipe/snd_line_buffer.v
rtl/pipe/snd_seq_context.v
rtl/pipe/snd_vec_operand.v
rtl/pipe/snd_replay_seq.v
rtl/pipe/snd_buf_ctrl.v
rtl/pipe/snd_entry_table.v
rtl/pipe/snd_context_load.v
rtl/pipe/snd_vec_count.v
rtl/pipe/snd_hazard_tracker.v
rtl/pipe/snd_class_intake.v
rtl/pipe/snd_source_arb.v
rtl/pipe/snd_pipe.v
dv/checkers/snd_fifo_chk.sv
dv/checkers/snd_fifo_bind.sv
dv/checkers/snd_sched_if_chk.sv
dv/checkers/snd_sched_if_bind.sv
dv/checkers/snd_free_list_chk.sv
dv/checkers/snd_free_list_bind.sv
dv/checkers/snd_retain_cache_chk.sv
dv/checkers/snd_retain_cache_bind.sv
dv/checkers/snd_pipe_chk.sv
dv/checkers/snd_pipe_bind.sv
dv/checkers/snd_seq_context_chk.sv
dv/checkers/snd_seq_context_bind.sv
dv/checkers/snd_replay_seq_chk.sv
dv/checkers/snd_replay_seq_bind.sv
dv/checkers/snd_vec_store_chk.sv
dv/checkers/snd_vec_store_bind.sv
dv/checkers/snd_hazard_tracker_chk.sv
dv/checkers/snd_hazard_tracker_bind.sv
dv/checkers/snd_entry_table_chk.sv
dv/checkers/snd_entry_table_bind.sv
dv/checkers/snd_entry_class_chk.sv
dv/checkers/snd_entry_class_bind.sv
dv/checkers/snd_pipe_cov.sv
dv/checkers/snd_pipe_cov_bind.sv
dv/checkers/snd_wr_pending_fv_chk.sv
dv/checkers/snd_wr_pending_fv_bind.sv
dv/checkers/snd_entry_table_fv_chk.sv
dv/checkers/snd_entry_table_fv_bind.sv
dv/checkers/snd_op_pool_fv_chk.sv
dv/checkers/snd_op_pool_fv_bind.sv
dv/model/snd_fp_ref.c
dv/model/snd_ecc_model_pkg.sv
dv/unit/pipe/snd_pipe_tb_pkg.sv
dv/unit/pipe/snd_pipe_dram.sv
dv/unit/pipe/snd_pipe_tb.sv
