// ============================================================================
// snd_admit_bind.sv : binds the admission checker into the admission unit
// ============================================================================

bind snd_admit snd_admit_chk #(
    .N_REQ  (N_REQ),
    .N_SRC_W(N_SRC_W),
    .N_CNT_W(N_CNT_W),
    .N_DEPTH(N_DEPTH),
    .CLASSES(CLASSES),
    .CLASS_W(CLASS_W),
    .HELD_W (HELD_W)
) u_snd_admit_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .cfg_enable     (cfg_enable),
    .cfg_limit_req  (cfg_limit_req),
    .cfg_limit_class(cfg_limit_class),
    .cfg_class      (cfg_class),
    .look_src       (look_src),
    .look_admit     (look_admit),
    .look_class     (look_class),
    .look_fenced    (look_fenced),
    .hold_valid     (hold_valid),
    .hold_src       (hold_src),
    .hold_admit     (hold_admit),
    .hold_class     (hold_class),
    .hold_fenced    (hold_fenced),
    .adm_valid      (adm_valid),
    .adm_src        (adm_src),
    .adm_class      (adm_class),
    .adm_counted    (adm_counted),
    .adm_legal      (adm_legal),
    .adm_pipe       (adm_pipe),
    .pop0           (pop0),
    .pop1           (pop1),
    .done_valid     (done_valid),
    .done_src       (done_src),
    .done_class     (done_class),
    .admit          (admit),
    .room           (room),
    .class_count    (class_count),
    .held_count     (held_count),
    .held_clear     (held_clear),
    .query_src      (query_src),
    .query_count    (query_count),
    .query_class    (query_class)
);
