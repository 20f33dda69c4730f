// ============================================================================
// snd_hazard_tracker_bind.sv : binds the tracker checker
// ============================================================================

bind snd_hazard_tracker snd_hazard_tracker_chk u_snd_hazard_tracker_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .req_valid   (req_valid),
    .hit_v       (u_table.tk_hit_v),
    .ent_state   (u_table.ent_state_q),
    .ent_ctx     (u_table.ent_ctx_q),
    .ent_has_buf (u_table.ent_has_buf_q),
    .ent_buf     (u_table.ent_buf_q),
    .buf_free    (u_buf_ctrl.bc_free_q),
    .buf_free_cnt(u_buf_ctrl.bc_free_cnt_q),
    .alloc_mask  (al_mask),
    .rel_mask    (u_buf_ctrl.bc_rel_all),
    .seq_state   (seq_state),
    .seq_entry   (seq_entry),
    .ld_valid    (ld_valid),
    .ln_valid    (ln_valid),
    .end_grant   (end_grant),
    .enc_take    (enc_take),
    .ent_line    (u_table.ent_line_q),
    .ent_wp      (u_table.ent_wp_q),
    .wp_busy     (u_wr_pending.wp_busy_q),
    .wp_line     (u_wr_pending.wp_line_q),
    .wp_a_take   (wp_a_take),
    .wp_a_idx    (wp_a_idx),
    .wp_b_take   (wb_go),
    .wp_b_idx    (wp_b_idx),
    .done_valid  (done_valid),
    .done_id     (done_id)
);
