// ============================================================================
// snd_op_pool_fv_bind.sv : binds the op pool checks of the proofs
// ============================================================================

bind snd_op_pool snd_op_pool_fv_chk #(
    .SLOTS  (SLOTS),
    .SLOT_W (SLOT_W),
    .STORES (STORE_ENTRIES),
    .STORE_W(STORE_W),
    .PAY_W  (PAY_W)
) u_snd_op_pool_fv_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .pool_slot_valid (pool_slot_valid),
    .pool_slot       (pool_slot),
    .enq_valid       (enq_valid),
    .enq_payload     (enq_payload),
    .link_valid      (link_valid),
    .link_slot       (link_slot),
    .store_valid     (store_valid),
    .store_idx       (store_idx),
    .store_take      (store_take),
    .fetch_valid     (fetch_valid),
    .fetch_slot      (fetch_slot),
    .fetch_next      (fetch_next),
    .fetch_payload   (fetch_payload),
    .slot_free_valid (slot_free_valid),
    .slot_free       (slot_free),
    .store_free_valid(store_free_valid),
    .store_free      (store_free)
);
