# ============================================================================
# m54.sby : retain write of the line pipeline against its M54 copy
# ============================================================================

[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 6

[engines]
smtbmc yices

[script]
read_slang --top snd_pipe --top snd_pipe_mut -U SYNTHESIS -I. snd_fifo.v snd_rr_arbiter.v snd_ram_1r1w.v snd_gf_mul_const.v snd_ecc_encoder.v snd_ecc_decoder.v snd_ecc_extract.v snd_amo_alu.v snd_fp_add.v snd_vec_fp_lzc.v snd_vec_fp_adder.v snd_vec_fp_lane.v snd_vec_fp_add.v snd_sched_if.v snd_retain_cache.v snd_free_list.v snd_rr_pick.v snd_wr_pending.v snd_merge.v snd_op_pool.v snd_line_buffer.v snd_seq_context.v snd_vec_operand.v snd_replay_seq.v snd_buf_ctrl.v snd_entry_table.v snd_context_load.v snd_vec_count.v snd_hazard_tracker.v snd_class_intake.v snd_source_arb.v snd_pipe.v snd_pipe_mut.v
proc
flatten -nocleanup

# Every path from the retain end index to a port or a register other than
# rt_ctx_q passes through the outputs of the cut below
select -set reach snd_pipe/w:rt_end_ctx %co*:rt_go:enc_in_valid:enc_in_line:enc_in_poison:enc_in_meta
select -assert-none @reach snd_pipe/o:* %i
select -assert-count 1 @reach snd_pipe/t:$dff snd_pipe/t:$adff snd_pipe/t:$dffe snd_pipe/t:$adffe snd_pipe/t:$aldff snd_pipe/t:$sdff snd_pipe/t:$memwr_v2 %u %u %u %u %u %u %i
select -set reach snd_pipe_mut/w:rt_end_ctx %co*:rt_go:enc_in_valid:enc_in_line:enc_in_poison:enc_in_meta
select -assert-none @reach snd_pipe_mut/o:* %i
select -assert-count 1 @reach snd_pipe_mut/t:$dff snd_pipe_mut/t:$adff snd_pipe_mut/t:$dffe snd_pipe_mut/t:$adffe snd_pipe_mut/t:$aldff snd_pipe_mut/t:$sdff snd_pipe_mut/t:$memwr_v2 %u %u %u %u %u %u %i

# Keep the retain write alone: its go flag and the encoder inputs are its
# outputs, and the wires that feed it from the rest of the pipeline become
# free inputs
delete -port snd_pipe/o:* snd_pipe_mut/o:*
expose -input snd_pipe/trk_end_grant snd_pipe/trk_end_action snd_pipe/seq_more snd_pipe/seq_poison snd_pipe/seq_hot snd_pipe/seq_line snd_pipe/seq_data snd_pipe/wb_line_q snd_pipe/trk_enc_valid snd_pipe/trk_enc_from_bank snd_pipe/trk_enc_ctx snd_pipe/trk_enc_poison snd_pipe/trk_enc_hot snd_pipe/trk_enc_id snd_pipe/trk_enc_line
expose -input snd_pipe_mut/trk_end_grant snd_pipe_mut/trk_end_action snd_pipe_mut/seq_more snd_pipe_mut/seq_poison snd_pipe_mut/seq_hot snd_pipe_mut/seq_line snd_pipe_mut/seq_data snd_pipe_mut/wb_line_q snd_pipe_mut/trk_enc_valid snd_pipe_mut/trk_enc_from_bank snd_pipe_mut/trk_enc_ctx snd_pipe_mut/trk_enc_poison snd_pipe_mut/trk_enc_hot snd_pipe_mut/trk_enc_id snd_pipe_mut/trk_enc_line
expose snd_pipe/rt_go snd_pipe/enc_in_valid snd_pipe/enc_in_line snd_pipe/enc_in_poison snd_pipe/enc_in_meta
expose snd_pipe_mut/rt_go snd_pipe_mut/enc_in_valid snd_pipe_mut/enc_in_line snd_pipe_mut/enc_in_poison snd_pipe_mut/enc_in_meta
opt_clean -purge
check -assert
select -assert-any snd_pipe/rt_ctx_q snd_pipe_mut/rt_ctx_q
stat

miter -equiv -flatten -make_outputs snd_pipe snd_pipe_mut m54_core
read_verilog -sv -formal m54_miter.sv
hierarchy -top m54_miter
proc
flatten -nocleanup
setundef -undriven -anyseq
opt -fast

[files]
{include}/snd_params.vh
{include}/snd_ops.vh
{include}/snd_pipe.vh
{include}/snd_ecc.vh
{include}/snd_gf.vh
{include}/snd_poison.vh
{include}/snd_regs.vh
{root}/rtl/common/snd_fifo.v
{root}/rtl/common/snd_rr_arbiter.v
{root}/rtl/common/snd_ram_1r1w.v
{root}/rtl/ecc/snd_gf_mul_const.v
{root}/rtl/ecc/snd_ecc_encoder.v
{root}/rtl/ecc/snd_ecc_decoder.v
{root}/rtl/ecc/snd_ecc_extract.v
{root}/rtl/amo/snd_amo_alu.v
{root}/rtl/amo/snd_fp_add.v
{root}/rtl/amo/snd_vec_fp_lzc.v
{root}/rtl/amo/snd_vec_fp_adder.v
{root}/rtl/amo/snd_vec_fp_lane.v
{root}/rtl/amo/snd_vec_fp_add.v
{root}/rtl/pipe/snd_sched_if.v
{root}/rtl/pipe/snd_retain_cache.v
{root}/rtl/pipe/snd_free_list.v
{root}/rtl/pipe/snd_rr_pick.v
{root}/rtl/pipe/snd_wr_pending.v
{root}/rtl/pipe/snd_merge.v
{root}/rtl/pipe/snd_op_pool.v
{root}/rtl/pipe/snd_line_buffer.v
{root}/rtl/pipe/snd_seq_context.v
{root}/rtl/pipe/snd_vec_operand.v
{root}/rtl/pipe/snd_replay_seq.v
{root}/rtl/pipe/snd_buf_ctrl.v
{root}/rtl/pipe/snd_entry_table.v
{root}/rtl/pipe/snd_context_load.v
{root}/rtl/pipe/snd_vec_count.v
{root}/rtl/pipe/snd_hazard_tracker.v
{root}/rtl/pipe/snd_class_intake.v
{root}/rtl/pipe/snd_source_arb.v
{root}/{rtl_file}
{work}/snd_pipe_mut.v
{root}/dv/mutants/proofs/m54_miter.sv
