// ============================================================================
// snd_scrubber_bind.sv : binds the patrol scrubber checker
// ============================================================================

bind snd_scrubber snd_scrubber_chk u_snd_scrubber_chk (
    .clk                (clk),
    .rst_n              (rst_n),
    .cfg_patrol_enable  (cfg_patrol_enable),
    .cfg_patrol_interval(cfg_patrol_interval),
    .cfg_patrol_base    (cfg_patrol_base),
    .cfg_patrol_limit   (cfg_patrol_limit),
    .cmd_patrol_restart (cmd_patrol_restart),
    .cmd_passes_clear   (cmd_passes_clear),
    .scrub0_valid       (scrub0_valid),
    .scrub0_ready       (scrub0_ready),
    .scrub0_line        (scrub0_line),
    .scrub1_valid       (scrub1_valid),
    .scrub1_ready       (scrub1_ready),
    .scrub1_line        (scrub1_line),
    .scr_pos            (scr_pos),
    .scr_passes         (scr_passes)
);
