// ============================================================================
// snd_free_list_bind.sv : binds the free list checker to every free list
// ============================================================================

bind snd_free_list snd_free_list_chk #(
    .N(N),
    .W(W)
) u_snd_free_list_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .out_valid     (out_valid),
    .out_next      (out_next),
    .out_index     (out_index),
    .take          (take),
    .free_valid    (free_valid),
    .free_index    (free_index),
    .fresh         (fl_fresh_q),
    .fresh_avail   (fl_fresh_avail_q),
    .ram_count     (fl_ram_cnt_q),
    .landing       (fl_land_q),
    .prefetch_count(fl_pf_cnt_q)
);
