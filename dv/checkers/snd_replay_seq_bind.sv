// ============================================================================
// snd_replay_seq_bind.sv : binds the response field checker into the sequencer
// ============================================================================

bind snd_replay_seq snd_replay_seq_chk #(
    .TAG_W  (TAG_W),
    .SRC_W  (SRC_W),
    .CLASS_W(CLASS_W),
    .KIND_W (KIND_W)
) u_snd_replay_seq_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .s1_valid (sq_s1_valid_q),
    .s1_kind  (sq_s1_kind),
    .s1_amo   (sq_s1_amo),
    .s1_ref   (sq_s1_ref),
    .s1_src   (sq_s1_src),
    .s1_class (sq_s1_class),
    .rsp_valid(rsp_valid),
    .rsp_ready(rsp_ready),
    .rsp_tag  (rsp_tag),
    .rsp_src  (rsp_src),
    .rsp_class(rsp_class)
);
