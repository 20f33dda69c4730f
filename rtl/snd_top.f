+incdir+rtl/include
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
rtl/amo/snd_admit.v
rtl/amo/snd_amo_port.v
rtl/amo/snd_resp_return.v
rtl/axi/snd_axi_burst.v
rtl/axi/snd_axi_rob.v
rtl/axi/snd_axi_read.v
rtl/axi/snd_axi_write.v
rtl/axi/snd_axi_front.v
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
rtl/mgmt/snd_regs_admit.v
rtl/mgmt/snd_regs.v
rtl/mgmt/snd_scrubber.v
rtl/mgmt/snd_error_log.v
rtl/top/snd_top.v
