// ============================================================================
// snd_rr_pick_bind.sv : binds the pick checker to every wide pick
// ============================================================================

bind snd_rr_pick snd_rr_pick_chk #(
    .N(N),
    .W(W)
) u_snd_rr_pick_chk (
    .clk    (clk),
    .rst_n  (rst_n),
    .req    (req),
    .advance(advance),
    .valid  (valid),
    .index  (index)
);
