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
    .bank_has   (tk_bank_has),
    .pick0      (tk_bank_pick0),
    .pick1      (tk_bank_pick1),
    .lone_ok    (tk_alloc_lone_ok),
    .lone_bank  (tk_alloc_lone_bank),
    .lone_buf   (tk_alloc_lone_buf),
    .save_ok    (tk_alloc_save_ok),
    .save_bank  (tk_alloc_save_bank),
    .save_buf   (tk_alloc_save_buf),
    .reread_ok  (tk_alloc_reread_ok),
    .reread_bank(tk_alloc_reread_bank),
    .reread_buf (tk_alloc_reread_buf),
    .req_ok     (tk_alloc_buf),
    .req_bank   (tk_alloc_req_bank),
    .req_buf    (tk_new_buf),
    .alloc_mask (tk_alloc_mask),
    .ent_state  (u_table.ent_state_q),
    .fill_valid (fill_valid),
    .fill_id    (fill_id),
    .dec_valid  (dec_valid),
    .dec_entry  (dec_entry),
    .seq_end_req(seq_end_req),
    .seq_entry  (seq_entry),
    .wb_go      (wb_go),
    .wb_entry   (tk_wb_entry)
);
