// ============================================================================
// snd_ecc_decoder_bind.sv : binds the decoder checker to every decoder
// ============================================================================

bind snd_ecc_decoder snd_ecc_decoder_chk #(
    .META_W(META_W)
) u_snd_ecc_decoder_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .in_valid   (in_valid),
    .in_codeword(in_codeword),
    .in_meta    (in_meta),
    .mode_x8    (mode_x8),
    .mark_valid (mark_valid),
    .mark_device(mark_device),
    .out_valid  (out_valid),
    .out_line   (out_line),
    .out_status (out_status),
    .out_device (out_device),
    .out_marked (out_marked),
    .out_x8     (out_x8),
    .out_meta   (out_meta)
);
