// ============================================================================
// snd_error_log_bind.sv : binds the error log checker
// ============================================================================

bind snd_error_log snd_error_log_chk u_snd_error_log_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .err0_valid        (err0_valid),
    .err0_status       (err0_status),
    .err0_device       (err0_device),
    .err0_x8           (err0_x8),
    .err1_valid        (err1_valid),
    .err1_status       (err1_status),
    .err1_device       (err1_device),
    .err1_x8           (err1_x8),
    .cfg_ecc_x8        (cfg_ecc_x8),
    .cfg_ce_threshold  (cfg_ce_threshold),
    .cfg_irq_enable    (cfg_irq_enable),
    .cmd_irq_clear     (cmd_irq_clear),
    .cmd_ce_clear      (cmd_ce_clear),
    .cmd_ue_clear      (cmd_ue_clear),
    .cmd_log_pop       (cmd_log_pop),
    .cmd_overflow_clear(cmd_overflow_clear),
    .log_irq_status    (log_irq_status),
    .log_ce_count      (log_ce_count),
    .log_ue_count      (log_ue_count),
    .log_count         (log_count),
    .log_overflow      (log_overflow),
    .log_head_valid    (log_head_valid),
    .log_head_x8       (log_head_x8),
    .log_rd_q          (log_rd_q),
    .log_wr_q          (log_wr_q),
    .log_level_q       (log_level_q),
    .irq               (irq)
);
