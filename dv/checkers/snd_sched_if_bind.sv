// ============================================================================
// snd_sched_if_bind.sv : binds the scheduler interface checker
// ============================================================================

bind snd_sched_if snd_sched_if_chk #(
    .LINE_W  (SUB_LINE_W),
    .ID_W    (SCH_ID_W),
    .DATA_W  (CW_W),
    .CREDIT_W  (CREDIT_W),
    .SRVQ_DEPTH(SRVQ_DEPTH),
    .SRVQ_CNT_W(SRVQ_CNT_W)
) u_snd_sched_if_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .rd_valid        (rd_valid),
    .rd_ready        (rd_ready),
    .rd_line         (rd_line),
    .rd_id           (rd_id),
    .rd_patrol       (rd_patrol),
    .wr_valid        (wr_valid),
    .wr_ready        (wr_ready),
    .wr_line         (wr_line),
    .wr_id           (wr_id),
    .wr_codeword     (wr_codeword),
    .sch_rd_cmd_valid(sch_rd_cmd_valid),
    .sch_rd_cmd_addr (sch_rd_cmd_addr),
    .sch_rd_cmd_id   (sch_rd_cmd_id),
    .sch_rd_credit   (sch_rd_credit),
    .sch_wr_cmd_valid(sch_wr_cmd_valid),
    .sch_wr_cmd_addr (sch_wr_cmd_addr),
    .sch_wr_cmd_id   (sch_wr_cmd_id),
    .sch_wr_cmd_data (sch_wr_cmd_data),
    .sch_wr_credit   (sch_wr_credit),
    .rd_credit_count (sif_rd_credit_q),
    .wr_credit_count (sif_wr_credit_q),
    .rd_issue        (sif_rd_issue),
    .wr_issue        (sif_wr_issue),
    .rd_load         (sif_rd_load),
    .rd_load_patrol  (sif_rd_head_patrol),
    .lk_hold         (lk_hold),
    .lk_take         (lk_take),
    .lk_id           (lk_id),
    .srv_push        (sif_srv_push),
    .srvq_ready      (sif_srvq_ready),
    .srvq_count      (sif_srvq_count)
);
