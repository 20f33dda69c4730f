// ============================================================================
// snd_resp_return_bind.sv : binds the response merge checker
// ============================================================================

bind snd_resp_return snd_resp_return_chk #(
    .TAG_W   (TAG_W),
    .OPND_W  (OPND_W),
    .STATUS_W(STATUS_W),
    .SRC_W   (SRC_W),
    .CLASS_W (CLASS_W)
) u_snd_resp_return_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .rsp0_valid    (rsp0_valid),
    .rsp0_ready    (rsp0_ready),
    .rsp1_valid    (rsp1_valid),
    .rsp1_ready    (rsp1_ready),
    .decerr_valid  (decerr_valid),
    .decerr_ready  (decerr_ready),
    .decerr_tag    (decerr_tag),
    .decerr_src    (decerr_src),
    .decerr_class  (decerr_class),
    .decerr_counted(decerr_counted),
    .amo_rsp_valid (amo_rsp_valid),
    .amo_rsp_ready (amo_rsp_ready),
    .amo_rsp_tag   (amo_rsp_tag),
    .amo_rsp_data  (amo_rsp_data),
    .amo_rsp_status(amo_rsp_status),
    .done_valid    (done_valid),
    .done_src      (done_src),
    .done_class    (done_class)
);
