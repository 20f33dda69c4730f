// ============================================================================
// snd_tracker_alloc_bind.sv : binds the allocation checker to the tracker
// ============================================================================

bind snd_hazard_tracker snd_tracker_alloc_chk #(
    .ENTRIES (ENTRIES),
    .ENTRY_W (ENTRY_W),
    .BUFFERS (BUFFERS),
    .BUF_W   (BUF_W),
    .CONTEXTS(CONTEXTS)
) u_snd_tracker_alloc_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .bank_has   (bk_has),
    .pick0      (bk_pick0),
    .pick1      (bk_pick1),
    .a1_ok      (a1_ok),
    .a1_bank    (a1_bank),
    .a1_buf     (a1_buf),
    .a2_ok      (a2_ok),
    .a2_bank    (a2_bank),
    .a2_buf     (a2_buf),
    .a3_ok      (a3_ok),
    .a3_bank    (a3_bank),
    .a3_buf     (a3_buf),
    .a4_ok      (tk_alloc_buf),
    .a4_bank    (a4_bank),
    .a4_buf     (tk_new_buf),
    .alloc_mask (al_mask),
    .ent_state  (u_table.ent_state_q),
    .fill_valid (fill_valid),
    .fill_id    (fill_id),
    .dec_valid  (dec_valid),
    .dec_entry  (dec_entry),
    .seq_end_req(seq_end_req),
    .seq_entry  (seq_entry),
    .wb_go      (wb_go),
    .wb_entry   (wc_entry)
);
