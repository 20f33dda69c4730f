// ============================================================================
// snd_wr_pending_fv_bind.sv : binds the write-pending checks of the proofs
// ============================================================================

bind snd_wr_pending snd_wr_pending_fv_chk #(
    .SLOTS (WP_SLOTS),
    .SLOT_W(WP_W),
    .LINE_W(SUB_LINE_W)
) u_snd_wr_pending_fv_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .req_line  (req_line),
    .hit       (hit),
    .hit_index (hit_index),
    .a_want    (a_want),
    .a_ready   (a_ready),
    .a_index   (a_index),
    .a_take    (a_take),
    .a_line    (a_line),
    .b_ready   (b_ready),
    .b_index   (b_index),
    .b_take    (b_take),
    .b_line    (b_line),
    .done_valid(done_valid),
    .done_id   (done_id),
    .hit_done  (hit_done),
    .busy      (busy)
);
