// ============================================================================
// snd_hazard_tracker.v : line CAM, entry states and every line decision
// ============================================================================

module snd_hazard_tracker (
    input wire        clk,
    input wire        rst_n,
    input wire        cfg_strict,
    input wire        cfg_ue_error,
    input wire        cfg_demand_scrub,
    input wire [15:0] cfg_wb_delay,

    // Presented request
    input  wire        req_valid,
    input  wire [ 2:0] req_kind,
    input  wire [32:0] req_line,
    input  wire [ 6:0] req_rob,
    output wire        trk_accept,
    output wire        trk_pre,
    output wire        trk_stall_entry,
    output wire        trk_stall_buf,
    output wire        trk_entry_free,
    output wire        trk_buf_free,

    // Op pool
    input  wire       pool_slot_valid,
    input  wire [8:0] pool_slot,
    input  wire       store_valid,
    output wire       pool_enq,
    output wire [9:0] pool_pre_ref,
    output wire       pool_link_valid,
    output wire [8:0] pool_link_slot,
    output wire       pool_store_take,
    output wire [6:0] pool_mark_entry,
    output wire       pool_mark_open,
    output wire       pool_mark_cancel,
    output wire       pool_mark_close,

    // Returns from the scheduler and the decoder
    input wire       fill_valid,
    input wire [6:0] fill_id,
    input wire       dec_valid,
    input wire [6:0] dec_entry,
    input wire [1:0] dec_status,
    input wire [3:0] dec_device,
    input wire       dec_marked,
    input wire       done_valid,
    input wire [6:0] done_id,

    // Fill routing
    output wire [63:0] fm_mask,
    output wire        fm_bank,
    output wire        rob_valid,
    output wire [ 6:0] rob_slot,
    output wire        rob_poison,
    output wire        rob_error,
    output wire        rob_busy,
    output wire        err_valid,
    output wire [32:0] err_line,
    output wire [ 1:0] err_status,
    output wire [ 3:0] err_device,
    output wire        err_patrol,

    // Line buffer
    input  wire [63:0] lb_vmask,
    input  wire [63:0] lb_poison,
    input  wire [63:0] lb_dirty,
    input  wire [63:0] lb_corrected,
    input  wire [63:0] lb_full,
    output wire [63:0] lb_alloc_mask,
    output wire        lb_fill_valid,
    output wire [ 5:0] lb_fill_buf,
    output wire        lb_fill_all,
    output wire        lb_fill_poison,
    output wire        lb_fill_dirty,
    output wire        lb_fill_corrected,
    output wire        lb_merge_valid,
    output wire [ 5:0] lb_merge_buf,
    output wire        lb_merge_full,
    output wire        lb_save_valid,
    output wire [ 5:0] lb_save_buf,
    output wire [ 1:0] lb_save_ctx,
    output wire        lb_rd0_valid,
    output wire [ 4:0] lb_rd0_row,
    output wire        lb_rd1_valid,
    output wire [ 4:0] lb_rd1_row,
    output wire [ 5:0] lb_vmask_buf,

    // Sequencer
    input  wire [  7:0] seq_state,
    input  wire [ 27:0] seq_entry,
    input  wire [131:0] seq_line,
    input  wire [  3:0] seq_more,
    input  wire [  3:0] seq_can_fwd,
    input  wire [  3:0] seq_end_req,
    input  wire [  3:0] seq_strict,
    input  wire [  3:0] seq_dirty,
    input  wire [  3:0] seq_poison,
    input  wire [ 35:0] seq_head,
    input  wire [ 39:0] seq_len,
    output reg  [  3:0] ld_valid,
    output reg  [ 27:0] ld_entry,
    output reg  [131:0] ld_line,
    output reg  [ 35:0] ld_head,
    output reg  [ 39:0] ld_len,
    output reg  [  3:0] ln_valid,
    output reg  [  7:0] ln_src,
    output reg  [  3:0] ln_poison,
    output reg  [  3:0] ln_dirty,
    output reg  [  3:0] ln_corrected,
    output wire         enq_valid,
    output wire [  1:0] enq_ctx,
    output wire         enq_fwd,
    output reg  [  3:0] end_grant,
    output reg  [  7:0] end_action,
    output wire [  3:0] enc_take,
    output wire         ready_any,

    // Encoder
    output wire        wb_cap_valid,
    output wire        wb_cap_bank,
    output wire        enc_valid,
    output wire        enc_from_bank,
    output wire [ 1:0] enc_ctx,
    output wire        enc_poison,
    output wire [ 6:0] enc_entry,
    output wire [32:0] enc_line,
    input  wire        wr_sent,

    // Read commands
    output wire        rd_valid,
    output wire [32:0] rd_line,
    output wire [ 6:0] rd_id,
    input  wire        rd_ready
);

  `include "snd_params.vh"
  `include "snd_ops.vh"
  `include "snd_ecc.vh"
  `include "snd_pipe.vh"

  localparam ROW_W = BUF_W - 1;
  localparam [ENT_CNT_W-1:0] LOW_ENTRIES = BUF_LOW_MARK;

  // Lowest set index of an entry or context vector
  function [ENTRY_W-1:0] first_entry;
    input [ENTRIES-1:0] vec;
    integer i;
    begin
      first_entry = {ENTRY_W{1'b0}};
      for (i = ENTRIES - 1; i >= 0; i = i - 1) begin
        if (vec[i]) begin
          first_entry = i[ENTRY_W-1:0];
        end
      end
    end
  endfunction

  function [CTX_W-1:0] first_ctx;
    input [CONTEXTS-1:0] vec;
    integer i;
    begin
      first_ctx = {CTX_W{1'b0}};
      for (i = CONTEXTS - 1; i >= 0; i = i - 1) begin
        if (vec[i]) begin
          first_ctx = i[CTX_W-1:0];
        end
      end
    end
  endfunction

  // ==========================================================================
  // Entries
  // ==========================================================================

  reg     [  ENT_ST_W-1:0] ent_state_q   [0:ENTRIES-1];
  reg     [SUB_LINE_W-1:0] ent_line_q    [0:ENTRIES-1];
  reg     [     BUF_W-1:0] ent_buf_q     [0:ENTRIES-1];
  reg     [     ROB_W-1:0] ent_rob_q     [0:ENTRIES-1];
  reg     [     CTX_W-1:0] ent_ctx_q     [0:ENTRIES-1];
  reg     [    SLOT_W-1:0] ent_head_q    [0:ENTRIES-1];
  reg     [    SLOT_W-1:0] ent_tail_q    [0:ENTRIES-1];
  reg     [    QLEN_W-1:0] ent_len_q     [0:ENTRIES-1];
  reg     [   ENTRIES-1:0] ent_has_buf_q;
  reg     [   ENTRIES-1:0] ent_lone_q;
  reg     [   ENTRIES-1:0] ent_patrol_q;
  reg     [   ENTRIES-1:0] ent_rd_pend_q;

  reg     [   ENTRIES-1:0] ent_free_v;
  reg     [   ENTRIES-1:0] ent_ready_v;
  reg     [   ENTRIES-1:0] ent_reread_v;

  integer                  v;
  always @(*) begin
    for (v = 0; v < ENTRIES; v = v + 1) begin
      ent_free_v[v]   = (ent_state_q[v] == ENT_FREE);
      ent_ready_v[v]  = (ent_state_q[v] == ENT_READY);
      ent_reread_v[v] = (ent_state_q[v] == ENT_REREAD);
    end
  end

  assign ready_any = (ent_ready_v != {ENTRIES{1'b0}});

  wire                 tk_free_any = (ent_free_v != {ENTRIES{1'b0}});
  wire [  ENTRY_W-1:0] tk_free_idx = first_entry(ent_free_v);

  // Dirty lines are written back at once while entries run short too, so
  // that lines waiting out WB_DELAY do not hold off new misses. The count
  // is registered, a watermark one cycle late is harmless.
  reg  [ENT_CNT_W-1:0] tk_free_cnt;
  reg                  tk_low_entries_q;

  always @(*) begin
    tk_free_cnt = {ENT_CNT_W{1'b0}};
    for (v = 0; v < ENTRIES; v = v + 1) begin
      tk_free_cnt = tk_free_cnt + {{(ENT_CNT_W - 1) {1'b0}}, ent_free_v[v]};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tk_low_entries_q <= 1'b0;
    end else begin
      tk_low_entries_q <= (tk_free_cnt < LOW_ENTRIES);
    end
  end

  // ==========================================================================
  // Buffers
  // ==========================================================================

  wire [        1:0] bk_has;
  wire [  BUF_W-1:0] bk_pick0;
  wire [  BUF_W-1:0] bk_pick1;
  wire               tk_wb_now;
  wire               wb_go;
  wire               wb_rd_go;
  wire [  BUF_W-1:0] wb_rd_buf;
  wire [ENTRY_W-1:0] wc_entry;

  // ==========================================================================
  // Line CAM
  // ==========================================================================

  reg  [ENTRIES-1:0] tk_hit_v;
  reg  [ENTRY_W-1:0] tk_e;
  always @(*) begin
    tk_e = {ENTRY_W{1'b0}};
    for (v = 0; v < ENTRIES; v = v + 1) begin
      tk_hit_v[v] = !ent_free_v[v] && (ent_line_q[v] == req_line);
      if (tk_hit_v[v]) begin
        tk_e = tk_e | v[ENTRY_W-1:0];
      end
    end
  end

  wire                   tk_hit = (tk_hit_v != {ENTRIES{1'b0}});
  wire    [ENT_ST_W-1:0] h_state = ent_state_q[tk_e];
  wire                   h_lone = ent_lone_q[tk_e];
  wire    [   BUF_W-1:0] h_buf = ent_buf_q[tk_e];
  wire    [  QLEN_W-1:0] h_len = ent_len_q[tk_e];
  wire    [   CTX_W-1:0] h_ctx = ent_ctx_q[tk_e];
  wire                   h_empty = (h_len == {QLEN_W{1'b0}});


  // ==========================================================================
  // Fill pipeline, decoder in to decoder out
  // ==========================================================================

  // The decoder carries the entry, so only decisions made as the codeword
  // went in are kept here. Stage 2 looks one cycle ahead of the output.
  reg     [         2:1] fs_valid_q;
  reg     [ ENTRY_W-1:0] fs_entry_q                                                    [1:2];
  reg     [         3:1] fs_to_ctx_q;
  reg     [   CTX_W-1:0] fs_ctx_q                                                      [1:3];
  reg     [         3:1] fs_has_buf_q;
  reg     [   BUF_W-1:0] fs_buf_q                                                      [1:3];

  wire    [ ENTRY_W-1:0] e3 = dec_entry;
  wire                   f3_valid = dec_valid;
  wire                   f3_lone = ent_lone_q[e3];
  wire    [   BUF_W-1:0] f3_buf = ent_buf_q[e3];
  wire                   f3_corr = (dec_status == DEC_CORRECTED) && !dec_marked;
  wire                   f3_bad = (dec_status == DEC_UE) || (dec_status == DEC_POISON);
  wire                   f3_scrub = f3_corr && cfg_demand_scrub;
  wire                   f3_to_ctx = f3_valid && fs_to_ctx_q[3];
  wire                   f3_to_buf = f3_valid && !fs_to_ctx_q[3] && !f3_lone;
  wire                   f3_lone_fill = f3_valid && !fs_to_ctx_q[3] && f3_lone;
  wire                   f3_buf_dirty = lb_dirty[f3_buf] || f3_scrub;
  wire                   f3_buf_empty = (ent_len_q[e3] == {QLEN_W{1'b0}});

  // ==========================================================================
  // Contexts: lone scrub, READY load, fill, accept load, in that order
  // ==========================================================================

  reg     [CONTEXTS-1:0] cx_free;
  integer                c;
  always @(*) begin
    for (c = 0; c < CONTEXTS; c = c + 1) begin
      cx_free[c] = (seq_state[c*CTX_ST_W+:CTX_ST_W] == CTX_FREE);
    end
  end

  // Lone read corrected with demand scrub on: the data went to its reorder
  // slot, and the corrected line goes to a context, else a buffer, else the
  // entry reads it again, so that it is written back.
  wire ca_want = f3_lone_fill && f3_scrub;
  wire ca_ok = ca_want && (cx_free != {CONTEXTS{1'b0}});
  wire [CTX_W-1:0] ca_ctx = first_ctx(cx_free);
  wire [CONTEXTS-1:0] cx_free_a = cx_free & ~({{(CONTEXTS - 1) {1'b0}}, ca_ok} << ca_ctx);

  // Bank reads: fill merge first, it cannot wait
  wire [1:0] rd_fill = {2{fs_valid_q[2] && fs_to_ctx_q[2] && fs_has_buf_q[2]}} & {fs_buf_q[2][0], !fs_buf_q[2][0]};

  // READY picker, candidate chosen last cycle
  wire rp_valid;
  wire [ENTRY_W-1:0] rp_index;
  reg rc_valid_q;
  reg [ENTRY_W-1:0] rc_entry_q;

  // Same-line checks for the internal requests compare line addresses, so
  // they do not wait for the CAM.
  wire rc_blocked = req_valid && (req_line == ent_line_q[rc_entry_q]);
  wire [BUF_W-1:0] rc_buf = ent_buf_q[rc_entry_q];
  wire [1:0] rc_bank = {rc_buf[0], !rc_buf[0]};
  wire cb_ok = rc_valid_q && ent_ready_v[rc_entry_q] && !rc_blocked && (cx_free_a != {CONTEXTS{1'b0}}) &&
      ((rd_fill & rc_bank) == 2'b00);
  wire [CTX_W-1:0] cb_ctx = first_ctx(cx_free_a);
  wire [CONTEXTS-1:0] cx_free_b = cx_free_a & ~({{(CONTEXTS - 1) {1'b0}}, cb_ok} << cb_ctx);
  wire [1:0] rd_load = rd_fill | (cb_ok ? rc_bank : 2'b00);

  snd_rr_pick #(
      .N(ENTRIES),
      .W(ENTRY_W)
  ) u_ready_pick (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (ent_ready_v),
      .advance(1'b1),
      .valid  (rp_valid),
      .index  (rp_index)
  );

  // A fill takes a context when no READY line is waiting for one
  wire                f0_lone = ent_lone_q[fill_id];
  wire                f0_has_buf = ent_has_buf_q[fill_id];
  wire                cc_ok = fill_valid && !f0_lone && f0_has_buf && !ready_any && (cx_free_b != {CONTEXTS{1'b0}});
  wire [   CTX_W-1:0] cc_ctx = first_ctx(cx_free_b);
  wire [CONTEXTS-1:0] cx_free_c = cx_free_b & ~({{(CONTEXTS - 1) {1'b0}}, cc_ok} << cc_ctx);
  wire [   CTX_W-1:0] cd_ctx = first_ctx(cx_free_c);
  wire                cd_any = (cx_free_c != {CONTEXTS{1'b0}});

  // ==========================================================================
  // Bank writes: fills first
  // ==========================================================================

  // A lone corrected line with no context takes a buffer
  wire                a1_want = ca_want && !ca_ok;
  wire                a1_ok = a1_want && (bk_has != 2'b00);
  wire                a1_bank = !bk_has[0];
  wire [   BUF_W-1:0] a1_buf = a1_bank ? bk_pick1 : bk_pick0;
  wire [         1:0] al_taken1 = a1_ok ? {a1_bank, !a1_bank} : 2'b00;
  wire [         1:0] wr_fill = (f3_to_buf ? {f3_buf[0], !f3_buf[0]} : 2'b00) | al_taken1;

  // ==========================================================================
  // Context ends
  // ==========================================================================

  reg  [CONTEXTS-1:0] ce_elig;
  always @(*) begin
    for (c = 0; c < CONTEXTS; c = c + 1) begin
      ce_elig[c] = seq_end_req[c] && !(req_valid && (req_line == seq_line[c*SUB_LINE_W+:SUB_LINE_W]));
    end
  end

  wire                ce_any = (ce_elig != {CONTEXTS{1'b0}});
  wire [   CTX_W-1:0] ce_ctx = first_ctx(ce_elig);
  wire [ ENTRY_W-1:0] ce_entry = seq_entry[ce_ctx*ENTRY_W+:ENTRY_W];
  wire                ce_more = seq_more[ce_ctx];
  wire                ce_dirty = seq_dirty[ce_ctx];
  wire                ce_strict = seq_strict[ce_ctx];
  wire                ce_want_save = ce_any && (ce_more ? !ce_strict : (ce_dirty && !tk_wb_now));

  // Saves take a buffer in a bank whose write port the fill leaves free
  wire [         1:0] a2_avail = bk_has & ~al_taken1 & ~wr_fill;
  wire                a2_ok = ce_want_save && (a2_avail != 2'b00);
  wire                a2_bank = !a2_avail[0];
  wire [   BUF_W-1:0] a2_buf = a2_bank ? bk_pick1 : bk_pick0;
  wire [         1:0] al_taken2 = al_taken1 | (a2_ok ? {a2_bank, !a2_bank} : 2'b00);
  wire [         1:0] wr_save = wr_fill | (a2_ok ? {a2_bank, !a2_bank} : 2'b00);

  reg  [   END_W-1:0] ce_action;
  reg  [ENT_ST_W-1:0] ce_next;
  always @(*) begin
    if (a2_ok) begin
      ce_action = END_SAVE;
      ce_next   = ce_more ? ENT_READY : ENT_IDLE;
    end else if (ce_dirty) begin
      ce_action = END_WB;
      ce_next   = ENT_WB_WAIT;
    end else begin
      ce_action = END_RELEASE;
      ce_next   = ce_more ? ENT_REREAD : ENT_FREE;
    end
  end

  // ==========================================================================
  // Re-reads, served ahead of new misses
  // ==========================================================================

  wire               qp_valid;
  wire [ENTRY_W-1:0] qp_index;
  reg                qc_valid_q;
  reg  [ENTRY_W-1:0] qc_entry_q;
  wire               qc_blocked = req_valid && (req_line == ent_line_q[qc_entry_q]);

  snd_rr_pick #(
      .N(ENTRIES),
      .W(ENTRY_W)
  ) u_reread_pick (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (ent_reread_v),
      .advance(1'b1),
      .valid  (qp_valid),
      .index  (qp_index)
  );

  wire a3_want = qc_valid_q && ent_reread_v[qc_entry_q] && !qc_blocked;
  wire [1:0] a3_avail = bk_has & ~al_taken2;
  wire a3_ok = a3_want && (a3_avail != 2'b00);
  wire a3_bank = !a3_avail[0];
  wire [BUF_W-1:0] a3_buf = a3_bank ? bk_pick1 : bk_pick0;
  wire [1:0] al_taken3 = al_taken2 | (a3_ok ? {a3_bank, !a3_bank} : 2'b00);

  // ==========================================================================
  // Accept
  // ==========================================================================

  wire r_read = (req_kind == KIND_READ);
  wire r_pw = (req_kind == KIND_PWRITE);
  wire r_fw = (req_kind == KIND_FWRITE);
  wire r_write = r_pw || r_fw;

  // An entry changed by a return this cycle takes no request
  wire tk_collide = tk_hit && ((fill_valid && (fill_id == tk_e)) || (f3_valid && (e3 == tk_e)) ||
      (done_valid && (done_id == tk_e)));

  // A request to a lone read in flight first queues that read, then joins
  wire h_pre = (h_state == ENT_FILL) && h_lone;
  wire h_merge = r_write && (((h_state == ENT_FILL) && !h_lone && h_empty) || (h_state == ENT_IDLE));
  wire h_run = (h_state == ENT_RUN);

  wire tk_need_buf = tk_hit ? h_pre : !r_read;
  wire tk_merge = tk_hit ? h_merge : r_write;
  wire tk_enq = tk_hit ? !h_merge : !r_read && !r_write;
  wire tk_need_store = tk_enq && !h_pre && r_write;

  wire [1:0] a4_avail = bk_has & ~al_taken3 & (tk_merge ? ~wr_save : 2'b11);
  wire a4_ok = (a4_avail != 2'b00);
  wire a4_bank = !a4_avail[0];
  wire [BUF_W-1:0] a4_buf = a4_bank ? bk_pick1 : bk_pick0;
  wire tk_port_ok = !(tk_hit && h_merge) || !wr_save[h_buf[0]];

  wire tk_go = req_valid && !tk_collide && (tk_hit || tk_free_any) && (!tk_need_buf || a4_ok) && tk_port_ok &&
      (!tk_enq || pool_slot_valid) && (!tk_need_store || store_valid);
  wire tk_acc = tk_go && !(tk_hit && h_pre);
  wire tk_pre_go = tk_go && tk_hit && h_pre;
  wire tk_alloc_buf = tk_go && tk_need_buf;
  wire [ENTRY_W-1:0] tk_target = tk_hit ? tk_e : tk_free_idx;

  assign trk_accept      = tk_acc;
  assign trk_pre         = tk_pre_go;
  assign trk_stall_entry = req_valid && !tk_hit && !tk_free_any;
  assign trk_stall_buf   = req_valid && tk_need_buf && (bk_has == 2'b00);
  assign trk_entry_free  = tk_free_any;
  assign trk_buf_free    = (bk_has != 2'b00);

  // A hit on a buffered line loads it into a free context at once
  wire       h_buffered = (h_state == ENT_READY) || ((h_state == ENT_IDLE) && !h_merge);
  wire [1:0] h_bank = {h_buf[0], !h_buf[0]};
  wire       cd_ok = tk_acc && tk_hit && h_buffered && cd_any && ((rd_load & h_bank) == 2'b00);
  wire [1:0] rd_accept = rd_load | (cd_ok ? h_bank : 2'b00);

  // Queue linking: a RUN line's queue is empty once its context has taken
  // every op, and the tail slot may then already be recycled.
  wire       tk_queue_busy = h_run ? seq_more[h_ctx] : !h_empty;
  wire       tk_enq_go = tk_go && tk_enq;

  assign pool_enq         = tk_enq_go;
  assign pool_pre_ref     = {{(TAG_W - ROB_W) {1'b0}}, ent_rob_q[tk_e]};
  assign pool_link_valid  = tk_enq_go && tk_hit && !h_pre && tk_queue_busy;
  assign pool_link_slot   = ent_tail_q[tk_e];
  assign pool_store_take  = tk_go && tk_need_store;
  assign pool_mark_entry  = tk_target;
  assign pool_mark_open   = tk_enq_go && !tk_pre_go && r_pw;
  assign pool_mark_cancel = tk_enq_go && !tk_pre_go && r_fw;
  assign pool_mark_close  = tk_enq_go && (tk_pre_go || !r_write);

  // Ops of a line in a context, or loaded into one this cycle, go to it
  assign enq_valid        = tk_enq_go && tk_hit && !h_pre && (h_run || cd_ok);
  assign enq_ctx          = h_run ? h_ctx : cd_ctx;
  assign enq_fwd          = h_run ? seq_can_fwd[h_ctx] : h_empty;

  // ==========================================================================
  // Read commands
  // ==========================================================================

  snd_rr_pick #(
      .N(ENTRIES),
      .W(ENTRY_W)
  ) u_read_pick (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (ent_rd_pend_q),
      .advance(rd_ready),
      .valid  (rd_valid),
      .index  (rd_id)
  );

  assign rd_line = ent_line_q[rd_id];
  wire rd_take = rd_valid && rd_ready;

  // ==========================================================================
  // Fill routing and error events
  // ==========================================================================

  assign fm_mask      = (f3_to_ctx && fs_has_buf_q[3]) ? lb_vmask : {STRB_W{1'b0}};
  assign fm_bank      = fs_buf_q[3][0];
  assign lb_vmask_buf = fs_buf_q[3];

  assign rob_valid    = f3_lone_fill;
  assign rob_slot     = ent_rob_q[e3];
  assign rob_poison   = f3_bad && !cfg_ue_error;
  assign rob_error    = f3_bad && cfg_ue_error;
  assign rob_busy     = fs_valid_q[2] && ent_lone_q[fs_entry_q[2]];

  reg                  ev_valid_q;
  reg [SUB_LINE_W-1:0] ev_line_q;
  reg [     DEC_W-1:0] ev_status_q;
  reg [     DEV_W-1:0] ev_device_q;
  reg                  ev_patrol_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ev_valid_q <= 1'b0;
    end else begin
      ev_valid_q <= f3_valid && (f3_corr || (dec_status == DEC_UE));
    end
  end

  always @(posedge clk) begin
    ev_line_q   <= ent_line_q[e3];
    ev_status_q <= dec_status;
    ev_device_q <= dec_device;
    ev_patrol_q <= ent_patrol_q[e3];
  end

  assign err_valid  = ev_valid_q;
  assign err_line   = ev_line_q;
  assign err_status = ev_status_q;
  assign err_device = ev_device_q;
  assign err_patrol = ev_patrol_q;

  // ==========================================================================
  // Line buffer commands
  // ==========================================================================

  reg  [BUFFERS-1:0] al_mask;
  reg  [BUFFERS-1:0] rel_mask;
  reg  [BUFFERS-1:0] idle_set;
  reg  [BUFFERS-1:0] idle_clr;
  reg  [BUFFERS-1:0] idle_restart;

  wire [  BUF_W-1:0] tk_new_buf = a4_buf;

  always @(*) begin
    al_mask      = {BUFFERS{1'b0}};
    rel_mask     = {BUFFERS{1'b0}};
    idle_set     = {BUFFERS{1'b0}};
    idle_clr     = {BUFFERS{1'b0}};
    idle_restart = {BUFFERS{1'b0}};

    // Allocations, at most one per bank
    if (a1_ok) begin
      al_mask[a1_buf]  = 1'b1;
      idle_set[a1_buf] = 1'b1;
    end
    if (a2_ok) begin
      al_mask[a2_buf] = 1'b1;
      if (!ce_more) begin
        idle_set[a2_buf] = 1'b1;
      end
    end
    if (a3_ok) begin
      al_mask[a3_buf] = 1'b1;
    end
    if (tk_alloc_buf) begin
      al_mask[tk_new_buf] = 1'b1;
      if (!tk_hit && r_fw) begin
        idle_set[tk_new_buf] = 1'b1;
      end
    end

    // Releases
    if (f3_to_ctx && fs_has_buf_q[3]) begin
      rel_mask[fs_buf_q[3]] = 1'b1;
    end
    if (f3_to_buf && f3_buf_empty && !f3_buf_dirty) begin
      rel_mask[f3_buf] = 1'b1;
    end
    if (f3_to_buf && f3_buf_empty && f3_buf_dirty) begin
      idle_set[f3_buf] = 1'b1;
    end
    if (cb_ok) begin
      rel_mask[rc_buf] = 1'b1;
      idle_clr[rc_buf] = 1'b1;
    end
    if (cd_ok) begin
      rel_mask[h_buf] = 1'b1;
    end

    // Idle state of buffered lines
    if (tk_acc && tk_hit && (h_state == ENT_IDLE)) begin
      if (h_merge) begin
        idle_restart[h_buf] = 1'b1;
      end else begin
        idle_clr[h_buf] = 1'b1;
      end
    end
  end

  assign lb_alloc_mask     = al_mask;
  assign lb_fill_valid     = f3_to_buf || a1_ok;
  assign lb_fill_buf       = a1_ok ? a1_buf : f3_buf;
  assign lb_fill_all       = a1_ok;
  assign lb_fill_poison    = f3_bad;
  assign lb_fill_dirty     = f3_scrub;
  assign lb_fill_corrected = f3_corr;
  assign lb_merge_valid    = tk_acc && tk_merge;
  assign lb_merge_buf      = tk_hit ? h_buf : tk_new_buf;
  assign lb_merge_full     = r_fw;
  assign lb_save_valid     = a2_ok;
  assign lb_save_buf       = a2_buf;
  assign lb_save_ctx       = ce_ctx;

  // Bank read ports
  wire [1:0] rd_wb = wb_rd_go ? {wb_rd_buf[0], !wb_rd_buf[0]} : 2'b00;
  wire [ROW_W-1:0] rd_row0 = rd_fill[0] ? fs_buf_q[2][BUF_W-1:1] : (cb_ok && rc_bank[0]) ? rc_buf[BUF_W-1:1] :
      (cd_ok && h_bank[0]) ? h_buf[BUF_W-1:1] : wb_rd_buf[BUF_W-1:1];
  wire [ROW_W-1:0] rd_row1 = rd_fill[1] ? fs_buf_q[2][BUF_W-1:1] : (cb_ok && rc_bank[1]) ? rc_buf[BUF_W-1:1] :
      (cd_ok && h_bank[1]) ? h_buf[BUF_W-1:1] : wb_rd_buf[BUF_W-1:1];

  assign lb_rd0_valid = rd_accept[0] || rd_wb[0];
  assign lb_rd0_row   = rd_row0;
  assign lb_rd1_valid = rd_accept[1] || rd_wb[1];
  assign lb_rd1_row   = rd_row1;

  // Owner of each bank's allocation this cycle
  wire [ENTRY_W-1:0] al_owner0 = (a1_ok && !a1_bank) ? e3 : (a2_ok && !a2_bank) ? ce_entry :
      (a3_ok && !a3_bank) ? qc_entry_q : tk_target;
  wire [ENTRY_W-1:0] al_owner1 = (a1_ok && a1_bank) ? e3 : (a2_ok && a2_bank) ? ce_entry :
      (a3_ok && a3_bank) ? qc_entry_q : tk_target;

  snd_buf_ctrl u_buf_ctrl (
      .clk          (clk),
      .rst_n        (rst_n),
      .cfg_strict   (cfg_strict),
      .cfg_wb_delay (cfg_wb_delay),
      .low_entries  (tk_low_entries_q),
      .alloc_mask   (al_mask),
      .alloc_owner0 (al_owner0),
      .alloc_owner1 (al_owner1),
      .rel_mask     (rel_mask),
      .idle_set     (idle_set),
      .idle_clr     (idle_clr),
      .idle_restart (idle_restart),
      .bank_has     (bk_has),
      .pick0        (bk_pick0),
      .pick1        (bk_pick1),
      .wb_now       (tk_wb_now),
      .req_valid    (req_valid),
      .req_line     (req_line),
      .wb_cand_entry(wc_entry),
      .wb_cand_line (ent_line_q[wc_entry]),
      .rd_busy      (rd_accept),
      .wb_go        (wb_go),
      .wb_rd_go     (wb_rd_go),
      .wb_rd_buf    (wb_rd_buf),
      .seq_state    (seq_state),
      .seq_entry    (seq_entry),
      .seq_line     (seq_line),
      .seq_poison   (seq_poison),
      .lb_poison    (lb_poison),
      .wb_cap_valid (wb_cap_valid),
      .wb_cap_bank  (wb_cap_bank),
      .enc_valid    (enc_valid),
      .enc_from_bank(enc_from_bank),
      .enc_ctx      (enc_ctx),
      .enc_poison   (enc_poison),
      .enc_entry    (enc_entry),
      .enc_line     (enc_line),
      .enc_take     (enc_take),
      .wr_sent      (wr_sent)
  );

  // ==========================================================================
  // Sequencer commands
  // ==========================================================================

  reg [CONTEXTS-1:0] lp_valid_q;
  reg [CONTEXTS-1:0] lp_bank_q;
  reg [CONTEXTS-1:0] lp_poison_q;
  reg [CONTEXTS-1:0] lp_dirty_q;
  reg [CONTEXTS-1:0] lp_corrected_q;

  always @(*) begin
    ld_valid     = {CONTEXTS{1'b0}};
    ld_entry     = {(CONTEXTS * ENTRY_W) {1'b0}};
    ld_line      = {(CONTEXTS * SUB_LINE_W) {1'b0}};
    ld_head      = {(CONTEXTS * SLOT_W) {1'b0}};
    ld_len       = {(CONTEXTS * QLEN_W) {1'b0}};
    ln_valid     = {CONTEXTS{1'b0}};
    ln_src       = {(CONTEXTS * LN_SRC_W) {1'b0}};
    ln_poison    = {CONTEXTS{1'b0}};
    ln_dirty     = {CONTEXTS{1'b0}};
    ln_corrected = {CONTEXTS{1'b0}};
    end_grant    = {CONTEXTS{1'b0}};
    end_action   = {(CONTEXTS * END_W) {1'b0}};

    // Lines read from a buffer last cycle
    for (c = 0; c < CONTEXTS; c = c + 1) begin
      if (lp_valid_q[c]) begin
        ln_valid[c]                  = 1'b1;
        ln_src[c*LN_SRC_W+:LN_SRC_W] = lp_bank_q[c] ? LN_BANK1 : LN_BANK0;
        ln_poison[c]                 = lp_poison_q[c];
        ln_dirty[c]                  = lp_dirty_q[c];
        ln_corrected[c]              = lp_corrected_q[c];
      end
    end

    // Fill into its reserved context
    if (f3_to_ctx) begin
      ln_valid[fs_ctx_q[3]]                  = 1'b1;
      ln_src[fs_ctx_q[3]*LN_SRC_W+:LN_SRC_W] = LN_FILL;
      ln_poison[fs_ctx_q[3]]                 = f3_bad && !(fs_has_buf_q[3] && lb_full[fs_buf_q[3]]);
      ln_dirty[fs_ctx_q[3]]                  = (fs_has_buf_q[3] && lb_dirty[fs_buf_q[3]]) || f3_scrub;
      ln_corrected[fs_ctx_q[3]]              = f3_corr;
    end

    // Corrected lone read, loaded with its line and no ops
    if (ca_ok) begin
      ld_valid[ca_ctx]                       = 1'b1;
      ld_entry[ca_ctx*ENTRY_W+:ENTRY_W]      = e3;
      ld_line[ca_ctx*SUB_LINE_W+:SUB_LINE_W] = ent_line_q[e3];
      ln_valid[ca_ctx]                       = 1'b1;
      ln_src[ca_ctx*LN_SRC_W+:LN_SRC_W]      = LN_FILL;
      ln_dirty[ca_ctx]                       = 1'b1;
      ln_corrected[ca_ctx]                   = 1'b1;
    end

    // READY line from its buffer
    if (cb_ok) begin
      ld_valid[cb_ctx]                       = 1'b1;
      ld_entry[cb_ctx*ENTRY_W+:ENTRY_W]      = rc_entry_q;
      ld_line[cb_ctx*SUB_LINE_W+:SUB_LINE_W] = ent_line_q[rc_entry_q];
      ld_head[cb_ctx*SLOT_W+:SLOT_W]         = ent_head_q[rc_entry_q];
      ld_len[cb_ctx*QLEN_W+:QLEN_W]          = ent_len_q[rc_entry_q];
    end

    // Fill entering the decoder
    if (cc_ok) begin
      ld_valid[cc_ctx]                       = 1'b1;
      ld_entry[cc_ctx*ENTRY_W+:ENTRY_W]      = fill_id;
      ld_line[cc_ctx*SUB_LINE_W+:SUB_LINE_W] = ent_line_q[fill_id];
      ld_head[cc_ctx*SLOT_W+:SLOT_W]         = ent_head_q[fill_id];
      ld_len[cc_ctx*QLEN_W+:QLEN_W]          = ent_len_q[fill_id];
    end

    // Hit on a buffered line
    if (cd_ok) begin
      ld_valid[cd_ctx]                       = 1'b1;
      ld_entry[cd_ctx*ENTRY_W+:ENTRY_W]      = tk_e;
      ld_line[cd_ctx*SUB_LINE_W+:SUB_LINE_W] = req_line;
      ld_head[cd_ctx*SLOT_W+:SLOT_W]         = ent_head_q[tk_e];
      ld_len[cd_ctx*QLEN_W+:QLEN_W]          = h_len;
    end

    if (ce_any) begin
      end_grant[ce_ctx]               = 1'b1;
      end_action[ce_ctx*END_W+:END_W] = ce_action;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lp_valid_q <= {CONTEXTS{1'b0}};
    end else begin
      lp_valid_q <= ({CONTEXTS{cb_ok}} & ({{(CONTEXTS - 1) {1'b0}}, 1'b1} << cb_ctx)) |
          ({CONTEXTS{cd_ok}} & ({{(CONTEXTS - 1) {1'b0}}, 1'b1} << cd_ctx));
    end
  end

  always @(posedge clk) begin
    if (cb_ok) begin
      lp_bank_q[cb_ctx]      <= rc_buf[0];
      lp_poison_q[cb_ctx]    <= lb_poison[rc_buf];
      lp_dirty_q[cb_ctx]     <= lb_dirty[rc_buf];
      lp_corrected_q[cb_ctx] <= lb_corrected[rc_buf];
    end
    if (cd_ok) begin
      lp_bank_q[cd_ctx]      <= h_buf[0];
      lp_poison_q[cd_ctx]    <= lb_poison[h_buf];
      lp_dirty_q[cd_ctx]     <= lb_dirty[h_buf];
      lp_corrected_q[cd_ctx] <= lb_corrected[h_buf];
    end
  end

  // ==========================================================================
  // Control registers
  // ==========================================================================

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fs_valid_q   <= 2'b00;
      fs_to_ctx_q  <= 3'b000;
      fs_has_buf_q <= 3'b000;
      rc_valid_q   <= 1'b0;
      qc_valid_q   <= 1'b0;
    end else begin
      fs_valid_q   <= {fs_valid_q[1], fill_valid};
      fs_to_ctx_q  <= {fs_to_ctx_q[2:1], cc_ok};
      fs_has_buf_q <= {fs_has_buf_q[2:1], f0_has_buf};
      rc_valid_q   <= rp_valid;
      qc_valid_q   <= qp_valid;
    end
  end

  integer s;
  always @(posedge clk) begin
    fs_entry_q[1] <= fill_id;
    fs_entry_q[2] <= fs_entry_q[1];
    fs_ctx_q[1]   <= cc_ctx;
    fs_buf_q[1]   <= ent_buf_q[fill_id];
    for (s = 2; s <= 3; s = s + 1) begin
      fs_ctx_q[s] <= fs_ctx_q[s-1];
      fs_buf_q[s] <= fs_buf_q[s-1];
    end
    rc_entry_q <= rp_index;
    qc_entry_q <= qp_index;
  end

  // ==========================================================================
  // Entry state
  // ==========================================================================

  // Every event below touches its own entry: the same-cycle accept is held
  // off by the collision and same-line checks above.
  integer e;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (e = 0; e < ENTRIES; e = e + 1) begin
        ent_state_q[e] <= ENT_FREE;
        ent_len_q[e]   <= {QLEN_W{1'b0}};
      end
      ent_has_buf_q <= {ENTRIES{1'b0}};
      ent_lone_q    <= {ENTRIES{1'b0}};
      ent_patrol_q  <= {ENTRIES{1'b0}};
      ent_rd_pend_q <= {ENTRIES{1'b0}};
    end else begin
      for (e = 0; e < ENTRIES; e = e + 1) begin

        // Accept and the lone-read join
        if (tk_go && (tk_target == e[ENTRY_W-1:0])) begin
          if (!tk_hit) begin
            ent_state_q[e]   <= r_fw ? ENT_IDLE : ENT_FILL;
            ent_has_buf_q[e] <= !r_read;
            ent_lone_q[e]    <= r_read;
            ent_patrol_q[e]  <= (req_kind == KIND_SCRUB);
            ent_rd_pend_q[e] <= !r_fw;
            ent_len_q[e]     <= {{(QLEN_W - 1) {1'b0}}, tk_enq};
          end else if (h_pre) begin
            ent_has_buf_q[e] <= 1'b1;
            ent_lone_q[e]    <= 1'b0;
            ent_len_q[e]     <= {{(QLEN_W - 1) {1'b0}}, 1'b1};
          end else if (tk_enq) begin
            if (cd_ok) begin
              ent_state_q[e]   <= ENT_RUN;
              ent_has_buf_q[e] <= 1'b0;
            end else if (h_state == ENT_IDLE) begin
              ent_state_q[e] <= ENT_READY;
            end
            if (!h_run) begin
              ent_len_q[e] <= h_len + 1'b1;
            end
          end
        end

        // Fill entering the decoder with a context
        if (cc_ok && (fill_id == e[ENTRY_W-1:0])) begin
          ent_state_q[e] <= ENT_RUN;
        end

        // Fill leaving the decoder
        if (f3_valid && (e3 == e[ENTRY_W-1:0])) begin
          ent_patrol_q[e] <= 1'b0;
          if (fs_to_ctx_q[3]) begin
            ent_has_buf_q[e] <= 1'b0;
          end else if (f3_lone) begin
            ent_lone_q[e] <= 1'b0;
            if (ca_ok) begin
              ent_state_q[e] <= ENT_RUN;
            end else if (a1_ok) begin
              ent_state_q[e]   <= ENT_IDLE;
              ent_has_buf_q[e] <= 1'b1;
            end else if (ca_want) begin
              ent_state_q[e] <= ENT_REREAD;
            end else begin
              ent_state_q[e] <= ENT_FREE;
            end
          end else if (!f3_buf_empty) begin
            ent_state_q[e] <= ENT_READY;
          end else if (f3_buf_dirty) begin
            ent_state_q[e] <= ENT_IDLE;
          end else begin
            ent_state_q[e]   <= ENT_FREE;
            ent_has_buf_q[e] <= 1'b0;
          end
        end

        // READY line loaded by the picker
        if (cb_ok && (rc_entry_q == e[ENTRY_W-1:0])) begin
          ent_state_q[e]   <= ENT_RUN;
          ent_has_buf_q[e] <= 1'b0;
        end

        // Context end
        if (ce_any && (ce_entry == e[ENTRY_W-1:0])) begin
          ent_state_q[e]   <= ce_next;
          ent_has_buf_q[e] <= a2_ok;
          ent_len_q[e]     <= seq_len[ce_ctx*QLEN_W+:QLEN_W];
        end

        // IDLE write-back decided
        if (wb_go && (wc_entry == e[ENTRY_W-1:0])) begin
          ent_state_q[e]   <= ENT_WB_WAIT;
          ent_has_buf_q[e] <= 1'b0;
        end

        // Write completion
        if (done_valid && (done_id == e[ENTRY_W-1:0])) begin
          ent_state_q[e] <= (ent_len_q[e] == {QLEN_W{1'b0}}) ? ENT_FREE : ENT_REREAD;
        end

        // Re-read with a fresh buffer
        if (a3_ok && (qc_entry_q == e[ENTRY_W-1:0])) begin
          ent_state_q[e]   <= ENT_FILL;
          ent_has_buf_q[e] <= 1'b1;
          ent_rd_pend_q[e] <= 1'b1;
        end

        // Read command sent
        if (rd_take && (rd_id == e[ENTRY_W-1:0])) begin
          ent_rd_pend_q[e] <= 1'b0;
        end
      end
    end
  end

  // Entry fields without reset, valid only with the state
  always @(posedge clk) begin
    for (e = 0; e < ENTRIES; e = e + 1) begin
      if (tk_go && (tk_target == e[ENTRY_W-1:0])) begin
        if (!tk_hit) begin
          ent_line_q[e] <= req_line;
          ent_buf_q[e]  <= tk_new_buf;
          ent_rob_q[e]  <= req_rob;
          ent_head_q[e] <= pool_slot;
          ent_tail_q[e] <= pool_slot;
        end else begin
          if (h_pre) begin
            ent_buf_q[e] <= tk_new_buf;
          end
          if (tk_enq) begin
            ent_tail_q[e] <= pool_slot;
            if (!h_run && h_empty) begin
              ent_head_q[e] <= pool_slot;
            end
            if (cd_ok) begin
              ent_ctx_q[e] <= cd_ctx;
            end
          end
        end
      end
      if (cc_ok && (fill_id == e[ENTRY_W-1:0])) begin
        ent_ctx_q[e] <= cc_ctx;
      end
      if (f3_valid && (e3 == e[ENTRY_W-1:0]) && f3_lone) begin
        if (ca_ok) begin
          ent_ctx_q[e] <= ca_ctx;
        end else if (a1_ok) begin
          ent_buf_q[e] <= a1_buf;
        end
      end
      if (cb_ok && (rc_entry_q == e[ENTRY_W-1:0])) begin
        ent_ctx_q[e] <= cb_ctx;
      end
      if (ce_any && (ce_entry == e[ENTRY_W-1:0])) begin
        ent_head_q[e] <= seq_head[ce_ctx*SLOT_W+:SLOT_W];
        if (a2_ok) begin
          ent_buf_q[e] <= a2_buf;
        end
      end
      if (a3_ok && (qc_entry_q == e[ENTRY_W-1:0])) begin
        ent_buf_q[e] <= a3_buf;
      end
    end
  end

endmodule
