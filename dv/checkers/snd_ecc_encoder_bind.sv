// ============================================================================
// snd_ecc_encoder_bind.sv : binds the encoder checker to every encoder
// ============================================================================

bind snd_ecc_encoder snd_ecc_encoder_chk #(
    .META_W(META_W)
) u_snd_ecc_encoder_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .in_valid    (in_valid),
    .in_line     (in_line),
    .in_poison   (in_poison),
    .in_meta     (in_meta),
    .out_valid   (out_valid),
    .out_codeword(out_codeword),
    .out_meta    (out_meta)
);
