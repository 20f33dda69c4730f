// ============================================================================
// snd_vec_store_bind.sv : binds the vector store checker into each pipeline
// ============================================================================

bind snd_pipe snd_vec_store_chk #(
    .STORE_ENTRIES(STORE_ENTRIES),
    .STORE_W      (STORE_W),
    .VEC_STORE_MAX(VEC_STORE_MAX),
    .VEC_CNT_W    (VEC_CNT_W),
    .ENTRY_W      (ENTRY_W),
    .CONTEXTS     (CONTEXTS)
) u_snd_vec_store_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .take       (pool_store_take),
    .take_idx   (store_idx),
    .take_vec   (rq_vec),
    .free       (seq_store_free_valid),
    .free_idx   (seq_store_free),
    .free_vec   (seq_vec_retire),
    .vec_count  (u_tracker.u_vec_count.vc_count_q),
    .vec_in     (u_seq.sq_s1_vec),
    .vec_in_ctx (u_seq.sq_s1_ctx_q),
    .vec_out    (u_seq.sq_vec_out_valid),
    .vec_out_ctx(u_seq.sq_va3_ctx),
    .ctx_entry  (seq_entry)
);
