// ============================================================================
// snd_admit_cov_bind.sv : binds the admission cover points
// ============================================================================

bind snd_admit snd_admit_cov #(
    .N_REQ  (N_REQ),
    .N_SRC_W(N_SRC_W),
    .N_CNT_W(N_CNT_W),
    .CLASSES(CLASSES),
    .CLASS_W(CLASS_W)
) u_snd_admit_cov (
    .clk            (clk),
    .rst_n          (rst_n),
    .cfg_enable     (cfg_enable),
    .cfg_limit_req  (cfg_limit_req),
    .cfg_limit_class(cfg_limit_class),
    .cfg_class      (cfg_class),
    .hold_valid     (hold_valid),
    .hold_class     (hold_class),
    .adm_valid      (adm_valid),
    .adm_src        (adm_src),
    .adm_class      (adm_class),
    .adm_counted    (adm_counted),
    .done_valid     (done_valid),
    .done_src       (done_src),
    .done_class     (done_class),
    .room           (room),
    .class_count    (class_count)
);
