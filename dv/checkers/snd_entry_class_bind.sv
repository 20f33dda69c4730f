// ============================================================================
// snd_entry_class_bind.sv : binds the class entry count checker
// ============================================================================

bind snd_entry_table snd_entry_class_chk #(
    .ENTRIES(ENTRIES),
    .ENTRY_W(ENTRY_W),
    .QLEN_W (QLEN_W),
    .CLASSES(CLASSES),
    .CLASS_W(CLASS_W),
    .CNT_W  (ENT_CNT_W)
) u_snd_entry_class_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .acc_go     (acc_go),
    .hit        (hit),
    .hit_entry  (hit_entry),
    .hit_state  (hit_state),
    .hit_len    (hit_len),
    .acc_entry  (acc_entry),
    .acc_amo    (acc_amo),
    .acc_class  (acc_class),
    .acc_wp     (acc_wp),
    .acc_read   (acc_read),
    .acc_fwrite (acc_fwrite),
    .acc_enq    (acc_enq),
    .fill_load  (fill_load),
    .fill_id    (fill_id),
    .dec_valid  (dec_valid),
    .dec_entry  (dec_entry),
    .ready_load (ready_load),
    .ready_entry(ready_entry),
    .end_valid  (end_valid),
    .end_entry  (end_entry),
    .end_state  (end_state),
    .end_len    (end_len),
    .reread_go  (reread_go),
    .reread_id  (reread_id),
    .done_hit   (et_done_hit_v),
    .ent_state  (ent_state_q),
    .ent_len    (ent_len_q),
    .ent_lone   (ent_lone_q),
    .ent_classed(ent_classed_q),
    .class_count(class_count)
);
