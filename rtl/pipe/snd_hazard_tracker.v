// ============================================================================
// snd_hazard_tracker.v : accept decision, context ends and buffer commands
// ============================================================================

module snd_hazard_tracker (
    clk,
    rst_n,
    cfg_strict,
    cfg_ue_error,
    cfg_demand_scrub,
    cfg_wb_delay,
    req_valid,
    req_kind,
    req_line,
    req_rob,
    trk_accept,
    trk_pre,
    trk_stall_entry,
    trk_stall_buf,
    trk_entry_free,
    trk_buf_free,
    trk_buf_free_next,
    pool_slot_valid,
    pool_slot,
    store_valid,
    pool_enq,
    pool_pre_ref,
    pool_link_valid,
    pool_link_slot,
    pool_store_take,
    pool_mark_entry,
    pool_mark_open,
    pool_mark_cancel,
    pool_mark_close,
    fill_valid,
    fill_id,
    dec_valid,
    dec_entry,
    dec_status,
    dec_device,
    dec_marked,
    done_valid,
    done_id,
    fm_mask,
    fm_bank,
    rob_valid,
    rob_slot,
    rob_poison,
    rob_error,
    rob_busy,
    err_valid,
    err_line,
    err_status,
    err_device,
    err_patrol,
    lb_vmask,
    lb_poison,
    lb_dirty,
    lb_corrected,
    lb_full,
    lb_alloc_mask,
    lb_fill_valid,
    lb_fill_buf,
    lb_fill_all,
    lb_fill_poison,
    lb_fill_dirty,
    lb_fill_corrected,
    lb_merge_valid,
    lb_merge_buf,
    lb_merge_full,
    lb_save_valid,
    lb_save_buf,
    lb_save_ctx,
    lb_rd0_valid,
    lb_rd0_row,
    lb_rd1_valid,
    lb_rd1_row,
    lb_vmask_buf,
    seq_state,
    seq_entry,
    seq_line,
    seq_more,
    seq_can_fwd,
    seq_end_req,
    seq_strict,
    seq_dirty,
    seq_land,
    seq_poison,
    seq_head,
    seq_len,
    ld_valid,
    ld_entry,
    ld_line,
    ld_head,
    ld_len,
    ld_fetch,
    ld_fetch_head,
    ln_valid,
    ln_src,
    ln_poison,
    ln_dirty,
    ln_corrected,
    enq_valid,
    enq_ctx,
    enq_fwd,
    end_grant,
    end_action,
    enc_take,
    ready_any,
    wb_cap_valid,
    wb_cap_bank,
    enc_valid,
    enc_from_bank,
    enc_ctx,
    enc_poison,
    enc_id,
    enc_line,
    wr_sent,
    rd_valid,
    rd_line,
    rd_id,
    rd_patrol,
    rd_ready
);

  `include "snd_params.vh"
  `include "snd_ops.vh"
  `include "snd_ecc.vh"
  `include "snd_pipe.vh"

  input wire clk;
  input wire rst_n;
  input wire cfg_strict;
  input wire cfg_ue_error;
  input wire cfg_demand_scrub;
  input wire [WB_DELAY_W-1:0] cfg_wb_delay;

  // Presented request
  input wire req_valid;
  input wire [KIND_W-1:0] req_kind;
  input wire [SUB_LINE_W-1:0] req_line;
  input wire [ROB_W-1:0] req_rob;
  output wire trk_accept;
  output wire trk_pre;
  output wire trk_stall_entry;
  output wire trk_stall_buf;
  output wire trk_entry_free;
  output wire trk_buf_free;
  output wire trk_buf_free_next;

  // Op pool
  input wire pool_slot_valid;
  input wire [SLOT_W-1:0] pool_slot;
  input wire store_valid;
  output wire pool_enq;
  output wire [TAG_W-1:0] pool_pre_ref;
  output wire pool_link_valid;
  output wire [SLOT_W-1:0] pool_link_slot;
  output wire pool_store_take;
  output wire [ENTRY_W-1:0] pool_mark_entry;
  output wire pool_mark_open;
  output wire pool_mark_cancel;
  output wire pool_mark_close;

  // Returns from the scheduler and the decoder
  input wire fill_valid;
  input wire [ENTRY_W-1:0] fill_id;
  input wire dec_valid;
  input wire [ENTRY_W-1:0] dec_entry;
  input wire [DEC_W-1:0] dec_status;
  input wire [DEV_W-1:0] dec_device;
  input wire dec_marked;
  input wire done_valid;
  input wire [WP_W-1:0] done_id;

  // Fill routing
  output wire [STRB_W-1:0] fm_mask;
  output wire fm_bank;
  output wire rob_valid;
  output wire [ROB_W-1:0] rob_slot;
  output wire rob_poison;
  output wire rob_error;
  output wire rob_busy;
  output wire err_valid;
  output wire [SUB_LINE_W-1:0] err_line;
  output wire [DEC_W-1:0] err_status;
  output wire [DEV_W-1:0] err_device;
  output wire err_patrol;

  // Line buffer
  input wire [STRB_W-1:0] lb_vmask;
  input wire [BUFFERS-1:0] lb_poison;
  input wire [BUFFERS-1:0] lb_dirty;
  input wire [BUFFERS-1:0] lb_corrected;
  input wire [BUFFERS-1:0] lb_full;
  output wire [BUFFERS-1:0] lb_alloc_mask;
  output wire lb_fill_valid;
  output wire [BUF_W-1:0] lb_fill_buf;
  output wire lb_fill_all;
  output wire lb_fill_poison;
  output wire lb_fill_dirty;
  output wire lb_fill_corrected;
  output wire lb_merge_valid;
  output wire [BUF_W-1:0] lb_merge_buf;
  output wire lb_merge_full;
  output wire lb_save_valid;
  output wire [BUF_W-1:0] lb_save_buf;
  output wire [CTX_W-1:0] lb_save_ctx;
  output wire lb_rd0_valid;
  output wire [ROW_W-1:0] lb_rd0_row;
  output wire lb_rd1_valid;
  output wire [ROW_W-1:0] lb_rd1_row;
  output wire [BUF_W-1:0] lb_vmask_buf;

  // Sequencer
  input wire [CONTEXTS*CTX_ST_W-1:0] seq_state;
  input wire [CONTEXTS*ENTRY_W-1:0] seq_entry;
  input wire [CONTEXTS*SUB_LINE_W-1:0] seq_line;
  input wire [CONTEXTS-1:0] seq_more;
  input wire [CONTEXTS-1:0] seq_can_fwd;
  input wire [CONTEXTS-1:0] seq_end_req;
  input wire [CONTEXTS-1:0] seq_strict;
  input wire [CONTEXTS-1:0] seq_dirty;
  input wire [CONTEXTS-1:0] seq_land;
  input wire [CONTEXTS-1:0] seq_poison;
  input wire [CONTEXTS*SLOT_W-1:0] seq_head;
  input wire [CONTEXTS*QLEN_W-1:0] seq_len;
  output wire [CONTEXTS-1:0] ld_valid;
  output wire [CONTEXTS*ENTRY_W-1:0] ld_entry;
  output wire [CONTEXTS*SUB_LINE_W-1:0] ld_line;
  output wire [CONTEXTS*SLOT_W-1:0] ld_head;
  output wire [CONTEXTS*QLEN_W-1:0] ld_len;
  output wire [CONTEXTS-1:0] ld_fetch;
  output wire [SLOT_W-1:0] ld_fetch_head;
  output wire [CONTEXTS-1:0] ln_valid;
  output wire [CONTEXTS*LN_SRC_W-1:0] ln_src;
  output wire [CONTEXTS-1:0] ln_poison;
  output wire [CONTEXTS-1:0] ln_dirty;
  output wire [CONTEXTS-1:0] ln_corrected;
  output wire enq_valid;
  output wire [CTX_W-1:0] enq_ctx;
  output wire enq_fwd;
  output reg [CONTEXTS-1:0] end_grant;
  output reg [CONTEXTS*END_W-1:0] end_action;
  output wire [CONTEXTS-1:0] enc_take;
  output wire ready_any;

  // Encoder
  output wire wb_cap_valid;
  output wire wb_cap_bank;
  output wire enc_valid;
  output wire enc_from_bank;
  output wire [CTX_W-1:0] enc_ctx;
  output wire enc_poison;
  output wire [WP_W-1:0] enc_id;
  output wire [SUB_LINE_W-1:0] enc_line;
  input wire wr_sent;

  // Read commands
  output wire rd_valid;
  output wire [SUB_LINE_W-1:0] rd_line;
  output wire [ENTRY_W-1:0] rd_id;
  output wire rd_patrol;
  input wire rd_ready;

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
  // Entry table
  // ==========================================================================

  wire tk_hit;
  wire [ENTRY_W-1:0] tk_e;
  wire [ENT_ST_W-1:0] h_state;
  wire h_lone;
  wire [BUF_W-1:0] h_buf;
  wire [QLEN_W-1:0] h_len;
  wire [CTX_W-1:0] h_ctx;
  wire [SLOT_W-1:0] h_head;
  wire [SLOT_W-1:0] h_tail;
  wire [ROB_W-1:0] h_rob;
  wire h_done;
  wire h_fill;
  wire h_dec;
  wire tk_free_any;
  wire [ENTRY_W-1:0] tk_free_idx;
  wire tk_low_entries;
  wire rc_ready;
  wire [ENTRY_W-1:0] rc_entry;
  wire [SUB_LINE_W-1:0] rc_line;
  wire [BUF_W-1:0] rc_buf;
  wire [SLOT_W-1:0] rc_head;
  wire [QLEN_W-1:0] rc_len;
  wire a3_want;
  wire [ENTRY_W-1:0] qc_entry;
  wire f0_lone;
  wire f0_has_buf;
  wire [BUF_W-1:0] f0_buf;
  wire [SUB_LINE_W-1:0] f0_line;
  wire [SLOT_W-1:0] f0_head;
  wire [QLEN_W-1:0] f0_len;
  wire f2_lone;
  wire f3_lone;
  wire [BUF_W-1:0] f3_buf;
  wire f3_buf_empty;
  wire [SUB_LINE_W-1:0] f3_line;
  wire [ROB_W-1:0] f3_rob;
  wire f3_patrol;
  wire [ENTRY_W-1:0] wc_entry;
  wire [SUB_LINE_W-1:0] wc_line;

  wire h_empty = (h_len == {QLEN_W{1'b0}});

  // ==========================================================================
  // Buffers and the write-pending table
  // ==========================================================================

  wire [BANKS-1:0] bk_has;
  wire [BANKS-1:0] bk_has_next;
  wire [BUF_W-1:0] bk_pick0;
  wire [BUF_W-1:0] bk_pick1;
  wire tk_wb_now;
  wire wb_go;
  wire wb_rd_go;
  wire [BUF_W-1:0] wb_rd_buf;

  // A line leaves its entry once its write-back is decided and its queue is
  // empty. A request that finds the line there and not in the CAM takes a
  // new entry in WB_WAIT, which reads the line after the write completes.
  wire wp_hit;
  wire [WP_W-1:0] wp_idx;
  wire wp_done;
  wire wp_a_ready;
  wire [WP_W-1:0] wp_a_idx;
  wire wp_a_take;
  wire wp_b_ready;
  wire [WP_W-1:0] wp_b_idx;
  wire [WP_SLOTS-1:0] wp_busy_unused;

  wire tk_wp = !tk_hit && wp_hit;

  // ==========================================================================
  // Fill pipeline, decoder in to decoder out
  // ==========================================================================

  // The decoder carries the entry, so only decisions made as the codeword
  // went in are kept here. Stage 2 looks one cycle ahead of the output.
  reg [DEC_STAGES-1:1] fs_valid_q;
  reg [ENTRY_W-1:0] fs_entry_q[1:DEC_STAGES-1];
  reg [DEC_STAGES:1] fs_to_ctx_q;
  reg [CTX_W-1:0] fs_ctx_q[1:DEC_STAGES];
  reg [DEC_STAGES:1] fs_has_buf_q;
  reg [BUF_W-1:0] fs_buf_q[1:DEC_STAGES];

  wire [ENTRY_W-1:0] e3 = dec_entry;
  wire f3_valid = dec_valid;
  wire f3_corr = (dec_status == DEC_CORRECTED) && !dec_marked;
  wire f3_bad = (dec_status == DEC_UE) || (dec_status == DEC_POISON);
  wire f3_scrub = f3_corr && cfg_demand_scrub;
  wire f3_to_ctx = f3_valid && fs_to_ctx_q[3];
  wire f3_to_buf = f3_valid && !fs_to_ctx_q[3] && !f3_lone;
  wire f3_lone_fill = f3_valid && !fs_to_ctx_q[3] && f3_lone;
  wire f3_buf_dirty = lb_dirty[f3_buf] || f3_scrub;

  // Bank reads: fill merge first, it cannot wait
  wire [     BANKS-1:0] rd_fill = {BANKS{fs_valid_q[2] && fs_to_ctx_q[2] && fs_has_buf_q[2]}} &
      {fs_buf_q[2][0], !fs_buf_q[2][0]};

  // ==========================================================================
  // Context loads
  // ==========================================================================

  reg [CONTEXTS-1:0] cx_free;
  integer c;
  always @(*) begin
    for (c = 0; c < CONTEXTS; c = c + 1) begin
      cx_free[c] = (seq_state[c*CTX_ST_W+:CTX_ST_W] == CTX_FREE) || enc_take[c];
    end
  end

  wire                cb_ok;
  wire [   CTX_W-1:0] cb_ctx;
  wire                ca_ok;
  wire [   CTX_W-1:0] ca_ctx;
  wire                cc_ok;
  wire [   CTX_W-1:0] cc_ctx;
  wire                cd_ok;
  wire [   CTX_W-1:0] cd_ctx;
  wire [   BANKS-1:0] rd_accept;

  wire                rc_same = (req_line == rc_line);
  wire [   BANKS-1:0] rc_bank = {rc_buf[0], !rc_buf[0]};

  // Lone read corrected with demand scrub on: a context, else a buffer,
  // else a fresh read
  wire                ca_want = f3_lone_fill && f3_scrub;

  // ==========================================================================
  // Bank writes: fills first
  // ==========================================================================

  // A lone corrected line with no context takes a buffer
  wire                a1_want = ca_want && !ca_ok;
  wire                a1_ok = a1_want && (bk_has != {BANKS{1'b0}});
  wire                a1_bank = !bk_has[0];
  wire [   BUF_W-1:0] a1_buf = a1_bank ? bk_pick1 : bk_pick0;
  wire [   BANKS-1:0] al_taken1 = a1_ok ? {a1_bank, !a1_bank} : {BANKS{1'b0}};
  wire [   BANKS-1:0] wr_fill = (f3_to_buf ? {f3_buf[0], !f3_buf[0]} : {BANKS{1'b0}}) | al_taken1;

  // ==========================================================================
  // Context ends
  // ==========================================================================

  reg  [CONTEXTS-1:0] ce_elig;
  always @(*) begin
    for (c = 0; c < CONTEXTS; c = c + 1) begin
      ce_elig[c] = seq_end_req[c] && !(req_valid && (req_line == seq_line[c*SUB_LINE_W+:SUB_LINE_W])) &&
          (!seq_dirty[c] || wp_a_ready) && (!seq_land[c] || (!seq_more[c] && tk_wb_now));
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
  wire [   BANKS-1:0] a2_avail = bk_has & ~al_taken1 & ~wr_fill;
  wire                a2_ok = ce_want_save && (a2_avail != {BANKS{1'b0}});
  wire                a2_bank = !a2_avail[0];
  wire [   BUF_W-1:0] a2_buf = a2_bank ? bk_pick1 : bk_pick0;
  wire [   BANKS-1:0] al_taken2 = al_taken1 | (a2_ok ? {a2_bank, !a2_bank} : {BANKS{1'b0}});
  wire [   BANKS-1:0] wr_save = wr_fill | (a2_ok ? {a2_bank, !a2_bank} : {BANKS{1'b0}});

  reg  [   END_W-1:0] ce_action;
  reg  [ENT_ST_W-1:0] ce_next;
  always @(*) begin
    if (a2_ok) begin
      ce_action = END_SAVE;
      ce_next   = ce_more ? ENT_READY : ENT_IDLE;
    end else if (ce_dirty) begin
      ce_action = END_WB;
      ce_next   = ce_more ? ENT_WB_WAIT : ENT_FREE;
    end else begin
      ce_action = END_RELEASE;
      ce_next   = ce_more ? ENT_REREAD : ENT_FREE;
    end
  end

  assign wp_a_take = ce_any && !a2_ok && ce_dirty;

  always @(*) begin
    end_grant  = {CONTEXTS{1'b0}};
    end_action = {(CONTEXTS * END_W) {1'b0}};
    if (ce_any) begin
      end_grant[ce_ctx]               = 1'b1;
      end_action[ce_ctx*END_W+:END_W] = ce_action;
    end
  end

  // ==========================================================================
  // Re-reads, served ahead of new misses
  // ==========================================================================

  wire [BANKS-1:0] a3_avail = bk_has & ~al_taken2;
  wire a3_ok = a3_want && (a3_avail != {BANKS{1'b0}});
  wire a3_bank = !a3_avail[0];
  wire [BUF_W-1:0] a3_buf = a3_bank ? bk_pick1 : bk_pick0;
  wire [BANKS-1:0] al_taken3 = al_taken2 | (a3_ok ? {a3_bank, !a3_bank} : {BANKS{1'b0}});

  // ==========================================================================
  // Accept
  // ==========================================================================

  wire r_read = (req_kind == KIND_READ);
  wire r_pw = (req_kind == KIND_PWRITE);
  wire r_fw = (req_kind == KIND_FWRITE);
  wire r_write = r_pw || r_fw;

  // An entry changed by a return this cycle takes no request
  wire tk_collide = (tk_hit && ((fill_valid && h_fill) || h_dec || h_done)) || (tk_wp && wp_done) || (cb_ok && rc_same);

  // A request to a lone read in flight first queues that read, then joins
  wire h_pre = (h_state == ENT_FILL) && h_lone;
  wire h_merge = r_write && (((h_state == ENT_FILL) && !h_lone && h_empty) || (h_state == ENT_IDLE));
  wire h_run = (h_state == ENT_RUN);

  wire tk_need_buf = tk_hit ? h_pre : !tk_wp && !r_read;
  wire tk_merge = tk_hit ? h_merge : !tk_wp && r_write;
  wire tk_enq = tk_hit ? !h_merge : tk_wp || (!r_read && !r_write);
  wire tk_need_store = tk_enq && !(tk_hit && h_pre) && r_write;

  wire [BANKS-1:0] a4_avail = bk_has & ~al_taken3 & (tk_merge ? ~wr_save : {BANKS{1'b1}});
  wire a4_ok = (a4_avail != {BANKS{1'b0}});
  wire a4_bank = !a4_avail[0];
  wire [BUF_W-1:0] a4_buf = a4_bank ? bk_pick1 : bk_pick0;
  wire tk_port_ok = !(tk_hit && h_merge) || !wr_save[h_buf[0]];

  wire tk_go = req_valid && !tk_collide && (tk_hit || tk_free_any) && (!tk_need_buf || a4_ok) && tk_port_ok &&
      (!tk_enq || pool_slot_valid) && (!tk_need_store || store_valid);
  wire tk_acc = tk_go && !(tk_hit && h_pre);
  wire tk_pre_go = tk_go && tk_hit && h_pre;
  wire tk_alloc_buf = tk_go && tk_need_buf;
  wire [ENTRY_W-1:0] tk_target = tk_hit ? tk_e : tk_free_idx;

  assign trk_accept        = tk_acc;
  assign trk_pre           = tk_pre_go;
  assign trk_stall_entry   = req_valid && !tk_hit && !tk_free_any;
  assign trk_stall_buf     = req_valid && tk_need_buf && (bk_has == {BANKS{1'b0}});
  assign trk_entry_free    = tk_free_any;
  assign trk_buf_free      = (bk_has != {BANKS{1'b0}});
  assign trk_buf_free_next = (bk_has_next != {BANKS{1'b0}});

  // A hit on a buffered line loads it into a free context at once
  wire h_buffered = (h_state == ENT_READY) || ((h_state == ENT_IDLE) && !h_merge);
  wire [BANKS-1:0] h_bank = {h_buf[0], !h_buf[0]};

  // Queue linking: a RUN line's queue is empty once its context has taken
  // every op, and the tail slot may then already be recycled.
  wire tk_queue_busy = h_run ? seq_more[h_ctx] : !h_empty;
  wire tk_enq_go = tk_go && tk_enq;

  assign pool_enq         = tk_enq_go;
  assign pool_pre_ref     = {{(TAG_W - ROB_W) {1'b0}}, h_rob};
  assign pool_link_valid  = tk_enq_go && tk_hit && !h_pre && tk_queue_busy;
  assign pool_link_slot   = h_tail;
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
  // Fill routing and error events
  // ==========================================================================

  assign fm_mask          = (f3_to_ctx && fs_has_buf_q[3]) ? lb_vmask : {STRB_W{1'b0}};
  assign fm_bank          = fs_buf_q[3][0];
  assign lb_vmask_buf     = fs_buf_q[3];

  assign rob_valid        = f3_lone_fill;
  assign rob_slot         = f3_rob;
  assign rob_poison       = f3_bad && !cfg_ue_error;
  assign rob_error        = f3_bad && cfg_ue_error;
  assign rob_busy         = fs_valid_q[2] && f2_lone;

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
    ev_line_q   <= f3_line;
    ev_status_q <= dec_status;
    ev_device_q <= dec_device;
    ev_patrol_q <= f3_patrol;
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
  wire [  BANKS-1:0] al_bank = al_taken3 | (tk_alloc_buf ? {a4_bank, !a4_bank} : {BANKS{1'b0}});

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
  wire [BANKS-1:0] rd_wb = wb_rd_go ? {wb_rd_buf[0], !wb_rd_buf[0]} : {BANKS{1'b0}};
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
      (a3_ok && !a3_bank) ? qc_entry : tk_target;
  wire [ENTRY_W-1:0] al_owner1 = (a1_ok && a1_bank) ? e3 : (a2_ok && a2_bank) ? ce_entry :
      (a3_ok && a3_bank) ? qc_entry : tk_target;

  // ==========================================================================
  // Units
  // ==========================================================================

  snd_entry_table u_table (
      .clk        (clk),
      .rst_n      (rst_n),
      .req_valid  (req_valid),
      .req_line   (req_line),
      .hit        (tk_hit),
      .hit_entry  (tk_e),
      .hit_state  (h_state),
      .hit_lone   (h_lone),
      .hit_buf    (h_buf),
      .hit_len    (h_len),
      .hit_ctx    (h_ctx),
      .hit_head   (h_head),
      .hit_tail   (h_tail),
      .hit_rob    (h_rob),
      .hit_done   (h_done),
      .hit_fill   (h_fill),
      .hit_dec    (h_dec),
      .free_any   (tk_free_any),
      .free_entry (tk_free_idx),
      .low_entries(tk_low_entries),
      .ready_any  (ready_any),
      .rc_ready   (rc_ready),
      .rc_entry   (rc_entry),
      .rc_line    (rc_line),
      .rc_buf     (rc_buf),
      .rc_head    (rc_head),
      .rc_len     (rc_len),
      .qc_want    (a3_want),
      .qc_entry   (qc_entry),
      .fill_id    (fill_id),
      .f0_lone    (f0_lone),
      .f0_has_buf (f0_has_buf),
      .f0_buf     (f0_buf),
      .f0_line    (f0_line),
      .f0_head    (f0_head),
      .f0_len     (f0_len),
      .f2_entry   (fs_entry_q[2]),
      .f2_lone    (f2_lone),
      .dec_valid  (dec_valid),
      .dec_entry  (dec_entry),
      .f3_lone    (f3_lone),
      .f3_buf     (f3_buf),
      .f3_empty   (f3_buf_empty),
      .f3_line    (f3_line),
      .f3_rob     (f3_rob),
      .f3_patrol  (f3_patrol),
      .wc_entry   (wc_entry),
      .wc_line    (wc_line),
      .acc_go     (tk_go),
      .acc_entry  (tk_target),
      .acc_wp     (tk_wp),
      .acc_read   (r_read),
      .acc_fwrite (r_fw),
      .acc_patrol (req_kind == KIND_SCRUB),
      .acc_enq    (tk_enq),
      .acc_pre    (h_pre),
      .acc_load   (cd_ok),
      .acc_ctx    (cd_ctx),
      .acc_buf    (tk_new_buf),
      .acc_rob    (req_rob),
      .acc_slot   (pool_slot),
      .acc_wp_slot(wp_idx),
      .fill_load  (cc_ok),
      .fill_ctx   (cc_ctx),
      .f3_to_ctx  (fs_to_ctx_q[3]),
      .lone_load  (ca_ok),
      .lone_ctx   (ca_ctx),
      .lone_save  (a1_ok),
      .lone_buf   (a1_buf),
      .lone_want  (ca_want),
      .f3_dirty   (f3_buf_dirty),
      .ready_load (cb_ok),
      .ready_ctx  (cb_ctx),
      .end_valid  (ce_any),
      .end_entry  (ce_entry),
      .end_state  (ce_next),
      .end_len    (seq_len[ce_ctx*QLEN_W+:QLEN_W]),
      .end_head   (seq_head[ce_ctx*SLOT_W+:SLOT_W]),
      .end_save   (a2_ok),
      .end_buf    (a2_buf),
      .end_wp_slot(wp_a_idx),
      .wb_go      (wb_go),
      .done_valid (done_valid),
      .done_id    (done_id),
      .reread_go  (a3_ok),
      .reread_buf (a3_buf),
      .rd_valid   (rd_valid),
      .rd_line    (rd_line),
      .rd_id      (rd_id),
      .rd_patrol  (rd_patrol),
      .rd_ready   (rd_ready)
  );

  snd_context_load u_ctx_load (
      .clk         (clk),
      .rst_n       (rst_n),
      .cx_free     (cx_free),
      .rd_fill     (rd_fill),
      .rc_ready    (rc_ready),
      .rc_entry    (rc_entry),
      .rc_line     (rc_line),
      .rc_buf      (rc_buf),
      .rc_head     (rc_head),
      .rc_len      (rc_len),
      .ready_load  (cb_ok),
      .ready_ctx   (cb_ctx),
      .lone_want   (ca_want),
      .dec_entry   (e3),
      .f3_line     (f3_line),
      .lone_load   (ca_ok),
      .lone_ctx    (ca_ctx),
      .fill_valid  (fill_valid),
      .fill_id     (fill_id),
      .f0_lone     (f0_lone),
      .f0_has_buf  (f0_has_buf),
      .f0_line     (f0_line),
      .f0_head     (f0_head),
      .f0_len      (f0_len),
      .ready_any   (ready_any),
      .fill_load   (cc_ok),
      .fill_ctx    (cc_ctx),
      .hit_want    (tk_acc && tk_hit && h_buffered),
      .hit_entry   (tk_e),
      .req_line    (req_line),
      .hit_buf     (h_buf),
      .hit_head    (h_head),
      .hit_len     (h_len),
      .hit_load    (cd_ok),
      .hit_ctx     (cd_ctx),
      .rd_accept   (rd_accept),
      .f3_to_ctx   (f3_to_ctx),
      .f3_ctx      (fs_ctx_q[3]),
      .f3_poison   (f3_bad && !(fs_has_buf_q[3] && lb_full[fs_buf_q[3]])),
      .f3_dirty    ((fs_has_buf_q[3] && lb_dirty[fs_buf_q[3]]) || f3_scrub),
      .f3_corrected(f3_corr),
      .lb_poison   (lb_poison),
      .lb_dirty    (lb_dirty),
      .lb_corrected(lb_corrected),
      .ld_valid    (ld_valid),
      .ld_entry    (ld_entry),
      .ld_line     (ld_line),
      .ld_head     (ld_head),
      .ld_len      (ld_len),
      .ld_fetch    (ld_fetch),
      .ln_valid    (ln_valid),
      .ln_src      (ln_src),
      .ln_poison   (ln_poison),
      .ln_dirty    (ln_dirty),
      .ln_corrected(ln_corrected)
  );

  assign ld_fetch_head = rc_head;

  snd_wr_pending u_wr_pending (
      .clk       (clk),
      .rst_n     (rst_n),
      .req_line  (req_line),
      .hit       (wp_hit),
      .hit_index (wp_idx),
      .hit_done  (wp_done),
      .a_want    ((seq_end_req & seq_dirty) != {CONTEXTS{1'b0}}),
      .a_ready   (wp_a_ready),
      .a_index   (wp_a_idx),
      .a_take    (wp_a_take),
      .a_line    (seq_line[ce_ctx*SUB_LINE_W+:SUB_LINE_W]),
      .b_ready   (wp_b_ready),
      .b_index   (wp_b_idx),
      .b_take    (wb_go),
      .b_line    (wc_line),
      .done_valid(done_valid),
      .done_id   (done_id),
      .busy      (wp_busy_unused)
  );

  snd_buf_ctrl u_buf_ctrl (
      .clk          (clk),
      .rst_n        (rst_n),
      .cfg_strict   (cfg_strict),
      .cfg_wb_delay (cfg_wb_delay),
      .low_entries  (tk_low_entries),
      .alloc_mask   (al_mask),
      .alloc_bank   (al_bank),
      .alloc_owner0 (al_owner0),
      .alloc_owner1 (al_owner1),
      .rel_mask     (rel_mask),
      .idle_set     (idle_set),
      .idle_clr     (idle_clr),
      .idle_restart (idle_restart),
      .bank_has     (bk_has),
      .bank_has_next(bk_has_next),
      .pick0        (bk_pick0),
      .pick1        (bk_pick1),
      .wb_now       (tk_wb_now),
      .req_valid    (req_valid),
      .req_line     (req_line),
      .wb_cand_entry(wc_entry),
      .wb_cand_line (wc_line),
      .rd_busy      (rd_accept),
      .wp_ready     (wp_b_ready),
      .wp_index     (wp_b_idx),
      .wb_go        (wb_go),
      .wb_rd_go     (wb_rd_go),
      .wb_rd_buf    (wb_rd_buf),
      .seq_state    (seq_state),
      .seq_line     (seq_line),
      .seq_poison   (seq_poison),
      .end_wb       ({CONTEXTS{wp_a_take}} & end_grant),
      .end_wb_id    (wp_a_idx),
      .lb_poison    (lb_poison),
      .wb_cap_valid (wb_cap_valid),
      .wb_cap_bank  (wb_cap_bank),
      .enc_valid    (enc_valid),
      .enc_from_bank(enc_from_bank),
      .enc_ctx      (enc_ctx),
      .enc_poison   (enc_poison),
      .enc_id       (enc_id),
      .enc_line     (enc_line),
      .enc_take     (enc_take),
      .wr_sent      (wr_sent)
  );

  // ==========================================================================
  // Control registers
  // ==========================================================================

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fs_valid_q   <= {(DEC_STAGES - 1) {1'b0}};
      fs_to_ctx_q  <= {DEC_STAGES{1'b0}};
      fs_has_buf_q <= {DEC_STAGES{1'b0}};
    end else begin
      fs_valid_q   <= {fs_valid_q[1], fill_valid};
      fs_to_ctx_q  <= {fs_to_ctx_q[2:1], cc_ok};
      fs_has_buf_q <= {fs_has_buf_q[2:1], f0_has_buf};
    end
  end

  integer s;
  always @(posedge clk) begin
    fs_entry_q[1] <= fill_id;
    fs_entry_q[2] <= fs_entry_q[1];
    fs_ctx_q[1]   <= cc_ctx;
    fs_buf_q[1]   <= f0_buf;
    for (s = 2; s <= DEC_STAGES; s = s + 1) begin
      fs_ctx_q[s] <= fs_ctx_q[s-1];
      fs_buf_q[s] <= fs_buf_q[s-1];
    end
  end

endmodule
