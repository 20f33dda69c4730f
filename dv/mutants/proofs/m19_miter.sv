// ============================================================================
// m19_miter.sv : replay context against its M19 copy, yield reset value
// ============================================================================

module m19_miter (
    input logic         clk,
    input logic         rst_n,
    input logic         cfg_strict,
    input logic [  7:0] cfg_min_ops,
    input logic [  6:0] cfg_yield_ops,
    input logic         ready_any,
    input logic         ld_valid,
    input logic [  6:0] ld_entry,
    input logic [ 32:0] ld_line,
    input logic [  8:0] ld_head,
    input logic [  9:0] ld_len,
    input logic         ld_fetch,
    input logic [  8:0] ld_fetch_head,
    input logic         ln_valid,
    input logic [511:0] ln_data,
    input logic         ln_poison,
    input logic         ln_dirty,
    input logic         ln_corrected,
    input logic         ln_hot,
    input logic         enq_valid,
    input logic         enq_fwd,
    input logic [  8:0] enq_slot,
    input logic [296:0] enq_qop,
    input logic         fetch_grant,
    input logic [  8:0] fetch_next,
    input logic         fetch_land,
    input logic [296:0] fetch_qop,
    input logic         issue_pop,
    input logic         exec_busy,
    input logic         upd_valid,
    input logic [511:0] upd_line,
    input logic         upd_dirty,
    input logic         upd_clean_poison,
    input logic         end_grant,
    input logic [  1:0] end_action,
    input logic         enc_take
);

  localparam logic [1:0] CTX_WAIT = 2'd1;
  localparam logic [1:0] CTX_RUN = 2'd2;

  // --------------------------------------------------------------------------
  // Both copies on the same inputs
  // --------------------------------------------------------------------------

  logic [1:0] state[2];
  logic [6:0] entry[2];
  logic [32:0] line_addr[2];
  logic more[2];
  logic can_fwd[2];
  logic fetch_req[2];
  logic [8:0] fetch_ptr[2];
  logic [8:0] fetch_addr[2];
  logic [9:0] unfetched[2];
  logic head_valid[2];
  logic [296:0] head_qop[2];
  logic line_ready[2];
  logic end_req[2];
  logic strict[2];
  logic dirty[2];
  logic poison[2];
  logic corrected[2];
  logic hot[2];
  logic [511:0] data[2];

  snd_seq_context u_gold (
      .clk             (clk),
      .rst_n           (rst_n),
      .cfg_strict      (cfg_strict),
      .cfg_min_ops     (cfg_min_ops),
      .cfg_yield_ops   (cfg_yield_ops),
      .ready_any       (ready_any),
      .ld_valid        (ld_valid),
      .ld_entry        (ld_entry),
      .ld_line         (ld_line),
      .ld_head         (ld_head),
      .ld_len          (ld_len),
      .ld_fetch        (ld_fetch),
      .ld_fetch_head   (ld_fetch_head),
      .ln_valid        (ln_valid),
      .ln_data         (ln_data),
      .ln_poison       (ln_poison),
      .ln_dirty        (ln_dirty),
      .ln_corrected    (ln_corrected),
      .ln_hot          (ln_hot),
      .enq_valid       (enq_valid),
      .enq_fwd         (enq_fwd),
      .enq_slot        (enq_slot),
      .enq_qop         (enq_qop),
      .fetch_grant     (fetch_grant),
      .fetch_next      (fetch_next),
      .fetch_land      (fetch_land),
      .fetch_qop       (fetch_qop),
      .issue_pop       (issue_pop),
      .exec_busy       (exec_busy),
      .upd_valid       (upd_valid),
      .upd_line        (upd_line),
      .upd_dirty       (upd_dirty),
      .upd_clean_poison(upd_clean_poison),
      .end_grant       (end_grant),
      .end_action      (end_action),
      .enc_take        (enc_take),
      .state           (state[0]),
      .entry           (entry[0]),
      .line_addr       (line_addr[0]),
      .more            (more[0]),
      .can_fwd         (can_fwd[0]),
      .fetch_req       (fetch_req[0]),
      .fetch_ptr       (fetch_ptr[0]),
      .fetch_addr      (fetch_addr[0]),
      .unfetched       (unfetched[0]),
      .head_valid      (head_valid[0]),
      .head_qop        (head_qop[0]),
      .line_ready      (line_ready[0]),
      .end_req         (end_req[0]),
      .strict          (strict[0]),
      .dirty           (dirty[0]),
      .poison          (poison[0]),
      .corrected       (corrected[0]),
      .hot             (hot[0]),
      .data            (data[0])
  );

  snd_seq_context_mut u_mut (
      .clk             (clk),
      .rst_n           (rst_n),
      .cfg_strict      (cfg_strict),
      .cfg_min_ops     (cfg_min_ops),
      .cfg_yield_ops   (cfg_yield_ops),
      .ready_any       (ready_any),
      .ld_valid        (ld_valid),
      .ld_entry        (ld_entry),
      .ld_line         (ld_line),
      .ld_head         (ld_head),
      .ld_len          (ld_len),
      .ld_fetch        (ld_fetch),
      .ld_fetch_head   (ld_fetch_head),
      .ln_valid        (ln_valid),
      .ln_data         (ln_data),
      .ln_poison       (ln_poison),
      .ln_dirty        (ln_dirty),
      .ln_corrected    (ln_corrected),
      .ln_hot          (ln_hot),
      .enq_valid       (enq_valid),
      .enq_fwd         (enq_fwd),
      .enq_slot        (enq_slot),
      .enq_qop         (enq_qop),
      .fetch_grant     (fetch_grant),
      .fetch_next      (fetch_next),
      .fetch_land      (fetch_land),
      .fetch_qop       (fetch_qop),
      .issue_pop       (issue_pop),
      .exec_busy       (exec_busy),
      .upd_valid       (upd_valid),
      .upd_line        (upd_line),
      .upd_dirty       (upd_dirty),
      .upd_clean_poison(upd_clean_poison),
      .end_grant       (end_grant),
      .end_action      (end_action),
      .enc_take        (enc_take),
      .state           (state[1]),
      .entry           (entry[1]),
      .line_addr       (line_addr[1]),
      .more            (more[1]),
      .can_fwd         (can_fwd[1]),
      .fetch_req       (fetch_req[1]),
      .fetch_ptr       (fetch_ptr[1]),
      .fetch_addr      (fetch_addr[1]),
      .unfetched       (unfetched[1]),
      .head_valid      (head_valid[1]),
      .head_qop        (head_qop[1]),
      .line_ready      (line_ready[1]),
      .end_req         (end_req[1]),
      .strict          (strict[1]),
      .dirty           (dirty[1]),
      .poison          (poison[1]),
      .corrected       (corrected[1]),
      .hot             (hot[1]),
      .data            (data[1])
  );

  // --------------------------------------------------------------------------
  // Start in reset, with the registers that have no reset equal
  // --------------------------------------------------------------------------

  logic init = 1'b1;
  always_ff @(posedge clk) init <= 1'b0;

  wire same_data = (u_gold.cx_entry_q == u_mut.cx_entry_q) && (u_gold.cx_line_addr_q == u_mut.cx_line_addr_q) &&
      (u_gold.cx_fetch_ptr_q == u_mut.cx_fetch_ptr_q) && (u_gold.cx_line_q == u_mut.cx_line_q) &&
      (u_gold.cx_opq_q[0] == u_mut.cx_opq_q[0]) && (u_gold.cx_opq_q[1] == u_mut.cx_opq_q[1]) &&
      (u_gold.cx_opq_q[2] == u_mut.cx_opq_q[2]);

  wire same_control = (u_gold.cx_state_q == u_mut.cx_state_q) && (u_gold.cx_unfetched_q == u_mut.cx_unfetched_q) &&
      (u_gold.cx_taken_q == u_mut.cx_taken_q) && (u_gold.cx_strict_q == u_mut.cx_strict_q) &&
      (u_gold.cx_dirty_q == u_mut.cx_dirty_q) && (u_gold.cx_poison_q == u_mut.cx_poison_q) &&
      (u_gold.cx_corrected_q == u_mut.cx_corrected_q) && (u_gold.cx_opq_cnt_q == u_mut.cx_opq_cnt_q) &&
      (u_gold.cx_ops_q == u_mut.cx_ops_q) && (u_gold.cx_issued_q == u_mut.cx_issued_q) &&
      (u_gold.cx_hot_q == u_mut.cx_hot_q);

  // The yield flag may differ only while the context is not working a line
  wire active = (u_gold.cx_state_q == CTX_WAIT) || (u_gold.cx_state_q == CTX_RUN);
  wire same_yield = !active || (u_gold.cx_yield_q == u_mut.cx_yield_q);

  wire same_outputs = (state[0] == state[1]) && (entry[0] == entry[1]) && (line_addr[0] == line_addr[1]) &&
      (more[0] == more[1]) && (can_fwd[0] == can_fwd[1]) && (fetch_req[0] == fetch_req[1]) &&
      (fetch_ptr[0] == fetch_ptr[1]) && (fetch_addr[0] == fetch_addr[1]) && (unfetched[0] == unfetched[1]) &&
      (head_valid[0] == head_valid[1]) && (head_qop[0] == head_qop[1]) && (line_ready[0] == line_ready[1]) &&
      (end_req[0] == end_req[1]) && (strict[0] == strict[1]) && (dirty[0] == dirty[1]) && (poison[0] == poison[1]) &&
      (corrected[0] == corrected[1]) && (hot[0] == hot[1]) && (data[0] == data[1]);

  always_comb begin
    if (init) begin
      assume (!rst_n);
      assume (same_data);
    end
  end

  // --------------------------------------------------------------------------
  // Equal outputs at every cycle, with the relation that carries the step
  // --------------------------------------------------------------------------

  always_comb begin
    if (!init) begin
      assert (same_outputs);
      assert (same_control && same_data && same_yield);
    end
  end

  // The copies do differ, and the logic that reads the flag is reached
  always_comb begin
    if (!init) begin
      cover (u_gold.cx_yield_q != u_mut.cx_yield_q);
      cover ((u_gold.cx_state_q == CTX_RUN) && fetch_req[0] && (u_gold.cx_yield_q == 1'b0));
    end
  end

endmodule
