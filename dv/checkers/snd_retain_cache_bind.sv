// ============================================================================
// snd_retain_cache_bind.sv : binds the retained line cache checker
// ============================================================================

bind snd_retain_cache snd_retain_cache_chk #(
    .LINES  (RETAIN_LINES),
    .INDEX_W(RETAIN_W),
    .LINE_W (SUB_LINE_W),
    .DATA_W (CW_W)
) u_snd_retain_cache_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .cfg_enable   (cfg_enable),
    .lk_valid     (lk_valid),
    .lk_line      (lk_line),
    .lk_hit       (lk_hit),
    .lk_take      (lk_take),
    .rd_valid     (rd_valid),
    .rd_codeword  (rd_codeword),
    .patrol_valid (patrol_valid),
    .patrol_line  (patrol_line),
    .held_valid   (held_valid),
    .held_poison  (held_poison),
    .wr_valid     (wr_valid),
    .wr_line      (wr_line),
    .wr_alloc     (wr_alloc),
    .wr_poison    (wr_poison),
    .wr_codeword  (wr_codeword),
    .valid        (ret_valid_q),
    .tag_line     (ret_line_q),
    .ranks        (ret_rank_q),
    .store_wr_en  (ret_store_wr_en),
    .store_wr_addr(ret_store_wr_addr),
    .store_rd_en  (ret_store_rd_en),
    .store_rd_addr(ret_store_rd_addr)
);
