// ============================================================================
// snd_seq_context_bind.sv : binds the context checker into every context
// ============================================================================

bind snd_seq_context snd_seq_context_chk #(
    .TAKEN_W (TAKEN_W),
    .YIELD_W (YIELD_W),
    .CTX_ST_W(CTX_ST_W)
) u_snd_seq_context_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .cfg_yield_ops(cfg_yield_ops),
    .ready_any    (ready_any),
    .ld_valid     (ld_valid),
    .fetch_req    (fetch_req),
    .fetch_grant  (fetch_grant),
    .can_fwd      (can_fwd),
    .enq_valid    (enq_valid),
    .enq_fwd      (enq_fwd),
    .exec_busy    (exec_busy),
    .more         (more),
    .end_grant    (end_grant),
    .state        (cx_state_q),
    .taken        (cx_taken_q),
    .yield        (cx_yield_q),
    .strict       (cx_strict_q)
);
