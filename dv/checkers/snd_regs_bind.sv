// ============================================================================
// snd_regs_bind.sv : binds the APB checker to the register file
// ============================================================================

bind snd_regs snd_regs_chk u_snd_regs_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .apb_psel   (apb_psel),
    .apb_penable(apb_penable),
    .apb_pwrite (apb_pwrite),
    .apb_paddr  (apb_paddr),
    .apb_pwdata (apb_pwdata),
    .apb_pstrb  (apb_pstrb),
    .apb_pready (apb_pready),
    .apb_prdata (apb_prdata),
    .apb_pslverr(apb_pslverr),
    .cfg_ecc_x8 (cfg_ecc_x8),
    .cfg_admit_enable(cfg_admit_enable),
    .cfg_yield_ops   (cfg_yield_ops),
    .cfg_limit_req   (cfg_limit_req),
    .cfg_limit_class (cfg_limit_class),
    .cfg_limit_lines (cfg_limit_lines),
    .cfg_class       (cfg_class),
    .admit_held_clear(admit_held_clear),
    .admit_query_src (admit_query_src)
);
