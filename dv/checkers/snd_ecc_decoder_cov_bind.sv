// ============================================================================
// snd_ecc_decoder_cov_bind.sv : binds the decoder cover points
// ============================================================================

bind snd_ecc_decoder snd_ecc_decoder_cov u_snd_ecc_decoder_cov (
    .clk        (clk),
    .rst_n      (rst_n),
    .valid      (dec_valid_s2),
    .x8         (dec_x8_s2),
    .mark_onehot(dec_mark_onehot_s2),
    .status     (dec_status_s2),
    .poison     (dec_poison_s2),
    .agree      (dec_agree_s2),
    .lone       (dec_lone_s2),
    .lone_dq    (dec_lone_dq_s2)
);
