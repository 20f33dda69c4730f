// ============================================================================
// snd_rr_arbiter_bind.sv : binds the arbiter checker to every arbiter
// ============================================================================

bind snd_rr_arbiter snd_rr_arbiter_chk #(
    .N(N)
) u_snd_rr_arbiter_chk (
    .clk    (clk),
    .rst_n  (rst_n),
    .req    (req),
    .advance(advance),
    .grant  (grant)
);
