// ============================================================================
// snd_axi_read_fv_bind.sv : binds the read order checks of the proofs
// ============================================================================

bind snd_axi_read snd_axi_read_fv_chk #(
    .ID_W (AXI_ID_W),
    .SLOTS(ROB_SLOTS),
    .ROB_W(ROB_W)
) u_snd_axi_read_fv_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .gen_go     (axr_gen_go),
    .gen_id     (axr_gen_id_q),
    .gen_ref    (axr_gen_ref),
    .issue      (axr_issue),
    .issue_pipe (axr_sel_pipe),
    .issue_id   (axr_sel_pipe ? rob1_issue_id : rob0_issue_id),
    .issue_slot (axr_sel_pipe ? u_rob1.rob_rd_slot : u_rob0.rob_rd_slot),
    .fill0_valid(rob0_wr_valid),
    .fill0_slot (rob0_wr_slot),
    .busy0      (u_rob0.rob_busy_q),
    .filled0    (u_rob0.rob_filled_q),
    .fill1_valid(rob1_wr_valid),
    .fill1_slot (rob1_wr_slot),
    .busy1      (u_rob1.rob_busy_q),
    .filled1    (u_rob1.rob_filled_q)
);
