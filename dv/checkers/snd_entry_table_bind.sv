// ============================================================================
// snd_entry_table_bind.sv : binds the entry table checker
// ============================================================================

bind snd_entry_table snd_entry_table_chk #(
    .ENTRIES(ENTRIES),
    .ENTRY_W(ENTRY_W),
    .LINE_W (SUB_LINE_W),
    .CLASSES(CLASSES),
    .CLASS_W(CLASS_W),
    .CNT_W  (ENT_CNT_W)
) u_snd_entry_table_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .ent_state  (ent_state_q),
    .ent_line   (ent_line_q),
    .ent_patrol (ent_patrol_q),
    .ent_rd_pend(ent_rd_pend_q),
    .ent_lone   (ent_lone_q),
    .ent_has_buf(ent_has_buf_q),
    .ent_held   (ent_held_q),
    .rd_valid   (rd_valid),
    .rd_ready   (rd_ready),
    .rd_id      (rd_id),
    .rd_line    (rd_line),
    .rd_patrol  (rd_patrol),
    .rd_held    (rd_held),
    .dec_valid  (dec_valid),
    .dec_entry  (dec_entry),
    .ent_classed(ent_classed_q),
    .ent_class  (ent_class_q),
    .class_count(class_count)
);
