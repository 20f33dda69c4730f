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
    cfg_admit_enable,
    cfg_limit_lines,
    req_valid,
    req_kind,
    req_line,
    req_rob,
    req_vec,
    req_class,
    trk_accept,
    trk_pre,
    trk_stall_entry,
    trk_stall_buf,
    trk_stall_lines,
    trk_lines_room,
    trk_entry_free,
    trk_buf_free,
    trk_buf_free_next,
    trk_vec_stall,
    trk_vec_room_next,
    vec_retire,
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
    served_valid,
    served_id,
    served_held,
    dec_valid,
    dec_entry,
    dec_status,
    dec_device,
    dec_marked,
    dec_x8,
    check_valid,
    check_line,
    held_valid,
    held_poison,
    repair_valid,
    done_valid,
    done_id,
    fm_mask,
    fm_bank,
    rob_valid,
    rob_slot,
    rob_poison,
    rob_error,
    rob_busy,
    rob_keep,
    back_valid,
    back_slot,
    back_take,
    err_valid,
    err_line,
    err_status,
    err_device,
    err_patrol,
    err_x8,
    lb_vmask,
    lb_poison,
    lb_dirty,
    lb_corrected,
    lb_hot,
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
    seq_hot,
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
    ln_hot,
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
    enc_hot,
    enc_id,
    enc_line,
    wr_sent,
    rd_valid,
    rd_line,
    rd_id,
    rd_patrol,
    rd_held,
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
  input wire cfg_admit_enable;
  input wire [CLASSES*LINES_LIM_W-1:0] cfg_limit_lines;

  // Presented request
  input wire req_valid;
  input wire [KIND_W-1:0] req_kind;
  input wire [SUB_LINE_W-1:0] req_line;
  input wire [ROB_W-1:0] req_rob;
  input wire req_vec;
  input wire [CLASS_W-1:0] req_class;
  output wire trk_accept;
  output wire trk_pre;
  output wire trk_stall_entry;
  output wire trk_stall_buf;
  output wire trk_stall_lines;
  output wire [CLASSES-1:0] trk_lines_room;
  output wire trk_entry_free;
  output wire trk_buf_free;
  output wire trk_buf_free_next;

  // Store entries held by vector ops
  output wire trk_vec_stall;
  output wire trk_vec_room_next;
  input wire vec_retire;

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
  input wire served_valid;
  input wire [ENTRY_W-1:0] served_id;
  input wire served_held;
  input wire dec_valid;
  input wire [ENTRY_W-1:0] dec_entry;
  input wire [DEC_W-1:0] dec_status;
  input wire [DEV_W-1:0] dec_device;
  input wire dec_marked;
  input wire dec_x8;

  // Repair of a patrol fill from the retained line cache: the check one
  // cycle before the fill leaves the decoder, the cache's answer as it
  // leaves, and the repair itself
  output wire check_valid;
  output wire [SUB_LINE_W-1:0] check_line;
  input wire held_valid;
  input wire held_poison;
  output wire repair_valid;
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
  output wire rob_keep;
  output wire back_valid;
  output wire [ROB_W-1:0] back_slot;
  output wire back_take;
  output wire err_valid;
  output wire [SUB_LINE_W-1:0] err_line;
  output wire [DEC_W-1:0] err_status;
  output wire [DEV_W-1:0] err_device;
  output wire err_patrol;
  output wire err_x8;

  // Line buffer
  input wire [STRB_W-1:0] lb_vmask;
  input wire [BUFFERS-1:0] lb_poison;
  input wire [BUFFERS-1:0] lb_dirty;
  input wire [BUFFERS-1:0] lb_corrected;
  input wire [BUFFERS-1:0] lb_hot;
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
  input wire [CONTEXTS-1:0] seq_hot;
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
  output wire [CONTEXTS-1:0] ln_hot;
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
  output wire enc_hot;
  output wire [WP_W-1:0] enc_id;
  output wire [SUB_LINE_W-1:0] enc_line;
  input wire wr_sent;

  // Read commands
  output wire rd_valid;
  output wire [SUB_LINE_W-1:0] rd_line;
  output wire [ENTRY_W-1:0] rd_id;
  output wire rd_patrol;
  output wire rd_held;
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
  wire [ENTRY_W-1:0] tk_hit_entry;
  wire [ENT_ST_W-1:0] tk_hit_state;
  wire tk_hit_lone;
  wire [BUF_W-1:0] tk_hit_buf;
  wire [QLEN_W-1:0] tk_hit_len;
  wire [CTX_W-1:0] tk_hit_ctx;
  wire [SLOT_W-1:0] tk_hit_head;
  wire [SLOT_W-1:0] tk_hit_tail;
  wire [ROB_W-1:0] tk_hit_rob;
  wire tk_hit_done;
  wire tk_hit_fill;
  wire tk_hit_dec;
  wire tk_free_any;
  wire [ENTRY_W-1:0] tk_free_idx;
  wire tk_low_entries;
  wire tk_ready_valid;
  wire [ENTRY_W-1:0] tk_ready_entry;
  wire [SUB_LINE_W-1:0] tk_ready_line;
  wire [BUF_W-1:0] tk_ready_buf;
  wire [SLOT_W-1:0] tk_ready_head;
  wire [QLEN_W-1:0] tk_ready_len;
  wire tk_reread_want;
  wire [ENTRY_W-1:0] tk_reread_id;
  wire tk_fill_lone_s0;
  wire tk_fill_has_buf_s0;
  wire [BUF_W-1:0] tk_fill_buf_s0;
  wire [SUB_LINE_W-1:0] tk_fill_line_s0;
  wire [SLOT_W-1:0] tk_fill_head_s0;
  wire [QLEN_W-1:0] tk_fill_len_s0;
  wire tk_fill_patrol_s0;
  wire tk_fill_lone_s2;
  wire tk_fill_lone_s3;
  wire [BUF_W-1:0] tk_fill_buf_s3;
  wire tk_fill_empty_s3;
  wire [SUB_LINE_W-1:0] tk_fill_line_s3;
  wire [ROB_W-1:0] tk_fill_rob_s3;
  wire tk_fill_patrol_s3;
  wire [ENTRY_W-1:0] tk_wb_entry;
  wire [SUB_LINE_W-1:0] tk_wb_line;

  wire tk_hit_empty = (tk_hit_len == {QLEN_W{1'b0}});

  // ==========================================================================
  // Buffers and the write-pending table
  // ==========================================================================

  wire [BANKS-1:0] tk_bank_has;
  wire [BANKS-1:0] tk_bank_has_next;
  wire [BUF_W-1:0] tk_bank_pick0;
  wire [BUF_W-1:0] tk_bank_pick1;
  wire tk_wb_now;
  wire wb_go;
  wire wb_rd_go;
  wire [BUF_W-1:0] wb_rd_buf;

  // A line leaves its entry once its write-back is decided and its queue is
  // empty. A request that finds the line there and not in the CAM takes a
  // new entry in WB_WAIT, which reads the line after the write completes.
  wire wp_hit;
  wire [WP_W-1:0] wp_hit_slot;
  wire wp_done;
  wire wp_end_ready;
  wire [WP_W-1:0] wp_end_slot;
  wire wp_end_take;
  wire wp_idle_ready;
  wire [WP_W-1:0] wp_idle_slot;
  wire [WP_SLOTS-1:0] wp_busy_unused;

  wire tk_wp = !tk_hit && wp_hit;

  // ==========================================================================
  // Fill pipeline, decoder in to decoder out
  // ==========================================================================

  // The decoder carries the entry, so only decisions made as the codeword
  // went in are kept here. Stage 2 looks one cycle ahead of the output. A
  // codeword served by the retained line cache enters in a cycle without a
  // read data return and takes no context on its way in, so the decisions
  // of that cycle stay with the return's port and its line goes to its
  // buffer or reorder slot at the decoder output. A held read's fill is a
  // served codeword of zeros. Its line is read back from the reorder slot
  // in stage 1, from a register, and arrives as the fill leaves the decoder.
  reg [DEC_STAGES-1:1] tk_fill_valid_q;
  reg [ENTRY_W-1:0] tk_fill_entry_q[1:DEC_STAGES-1];
  reg [DEC_STAGES:1] tk_fill_to_ctx_q;
  reg [CTX_W-1:0] tk_fill_ctx_q[1:DEC_STAGES];
  reg [DEC_STAGES:1] tk_fill_has_buf_q;
  reg [BUF_W-1:0] tk_fill_buf_q[1:DEC_STAGES];
  reg [DEC_STAGES-1:1] tk_fill_patrol_q;
  reg [SUB_LINE_W-1:0] tk_fill_line_q[1:DEC_STAGES-1];
  reg [DEC_STAGES:1] tk_fill_held_q;
  reg [ROB_W-1:0] tk_back_slot_q;
  wire [ROB_W-1:0] tk_served_rob;

  wire [ENTRY_W-1:0] tk_fill_entry_s3 = dec_entry;
  wire tk_fill_valid_s3 = dec_valid;
  wire tk_fill_corrected_s3 = (dec_status == DEC_CORRECTED) && !dec_marked;
  wire tk_fill_bad_s3 = (dec_status == DEC_UE) || (dec_status == DEC_POISON);
  wire tk_fill_scrub_s3 = tk_fill_corrected_s3 && cfg_demand_scrub;
  wire tk_fill_to_ctx_s3 = tk_fill_valid_s3 && tk_fill_to_ctx_q[3];
  wire tk_fill_to_buf_s3 = tk_fill_valid_s3 && !tk_fill_to_ctx_q[3] && !tk_fill_lone_s3;
  wire tk_fill_to_rob_s3 = tk_fill_valid_s3 && !tk_fill_to_ctx_q[3] && tk_fill_lone_s3;
  wire tk_fill_held_s3 = tk_fill_valid_s3 && tk_fill_held_q[3];

  // An uncorrectable patrol fill whose line the cache held at the check
  // takes the retained line in place of the raw data, poisoned only when
  // it was written poisoned, and dirty, so that it is written back. A held
  // fill decodes clean and takes its corrected line back, dirty as well.
  wire tk_fill_repair_s3 = held_valid && (dec_status == DEC_UE);
  wire tk_fill_poison_s3 = tk_fill_repair_s3 ? held_poison : tk_fill_bad_s3;
  wire tk_fill_make_dirty_s3 = tk_fill_scrub_s3 || tk_fill_repair_s3 || tk_fill_held_s3;
  wire tk_fill_fixed_s3 = tk_fill_corrected_s3 || tk_fill_held_s3;
  wire tk_fill_dirty_s3 = lb_dirty[tk_fill_buf_s3] || tk_fill_make_dirty_s3;

  assign check_valid  = tk_fill_patrol_q[2];
  assign check_line   = tk_fill_line_q[2];
  assign repair_valid = tk_fill_repair_s3;

  // Bank reads: fill merge first, it cannot wait
  wire [     BANKS-1:0] rd_fill = {BANKS{tk_fill_valid_q[2] && tk_fill_to_ctx_q[2] && tk_fill_has_buf_q[2]}} &
      {tk_fill_buf_q[2][0], !tk_fill_buf_q[2][0]};

  // ==========================================================================
  // Context loads
  // ==========================================================================

  reg [CONTEXTS-1:0] tk_ctx_free;
  integer c;
  always @(*) begin
    for (c = 0; c < CONTEXTS; c = c + 1) begin
      tk_ctx_free[c] = (seq_state[c*CTX_ST_W+:CTX_ST_W] == CTX_FREE) || enc_take[c];
    end
  end

  wire tk_ready_load;
  wire [CTX_W-1:0] tk_ready_load_ctx;
  wire tk_lone_load;
  wire [CTX_W-1:0] tk_lone_load_ctx;
  wire tk_fill_load;
  wire [CTX_W-1:0] tk_fill_load_ctx;
  wire tk_hit_load;
  wire [CTX_W-1:0] tk_hit_load_ctx;
  wire [BANKS-1:0] rd_accept;

  wire tk_ready_same = (req_line == tk_ready_line);
  wire [BANKS-1:0] tk_ready_bank = {tk_ready_buf[0], !tk_ready_buf[0]};

  // Lone read corrected with demand scrub on: a context, else a buffer,
  // else its reorder slot until a re-read takes the line back
  wire tk_lone_load_want = tk_fill_to_rob_s3 && tk_fill_scrub_s3;

  // ==========================================================================
  // Bank writes: fills first
  // ==========================================================================

  // A lone corrected line with no context takes a buffer
  wire tk_alloc_lone_want = tk_lone_load_want && !tk_lone_load;
  wire tk_alloc_lone_ok = tk_alloc_lone_want && (tk_bank_has != {BANKS{1'b0}});
  wire tk_alloc_lone_bank = !tk_bank_has[0];
  wire [BUF_W-1:0] tk_alloc_lone_buf = tk_alloc_lone_bank ? tk_bank_pick1 : tk_bank_pick0;
  wire [BANKS-1:0] tk_banks_after_lone = tk_alloc_lone_ok ? {tk_alloc_lone_bank, !tk_alloc_lone_bank} : {BANKS{1'b0}};

  // With neither, the line stays in its reorder slot
  assign rob_keep = tk_alloc_lone_want && !tk_alloc_lone_ok;

  wire [   BANKS-1:0] wr_fill = (tk_fill_to_buf_s3 ? {tk_fill_buf_s3[0], !tk_fill_buf_s3[0]} : {BANKS{1'b0}}) |
      tk_banks_after_lone;

  // ==========================================================================
  // Context ends
  // ==========================================================================

  reg [CONTEXTS-1:0] tk_end_eligible;
  always @(*) begin
    for (c = 0; c < CONTEXTS; c = c + 1) begin
      tk_end_eligible[c] = seq_end_req[c] && !(req_valid && (req_line == seq_line[c*SUB_LINE_W+:SUB_LINE_W])) &&
          (!seq_dirty[c] || wp_end_ready) && (!seq_land[c] || (!seq_more[c] && tk_wb_now));
    end
  end

  wire tk_end_any = (tk_end_eligible != {CONTEXTS{1'b0}});
  wire [CTX_W-1:0] tk_end_ctx = first_ctx(tk_end_eligible);
  wire [ENTRY_W-1:0] tk_end_entry = seq_entry[tk_end_ctx*ENTRY_W+:ENTRY_W];
  wire tk_end_more = seq_more[tk_end_ctx];
  wire tk_end_dirty = seq_dirty[tk_end_ctx];
  wire tk_end_strict = seq_strict[tk_end_ctx];
  wire tk_end_want_save = tk_end_any && (tk_end_more ? !tk_end_strict : (tk_end_dirty && !tk_wb_now));

  // Saves take a buffer in a bank whose write port the fill leaves free
  wire [BANKS-1:0] tk_alloc_save_avail = tk_bank_has & ~tk_banks_after_lone & ~wr_fill;
  wire tk_alloc_save_ok = tk_end_want_save && (tk_alloc_save_avail != {BANKS{1'b0}});
  wire tk_alloc_save_bank = !tk_alloc_save_avail[0];
  wire [BUF_W-1:0] tk_alloc_save_buf = tk_alloc_save_bank ? tk_bank_pick1 : tk_bank_pick0;
  wire [   BANKS-1:0] tk_banks_after_save = tk_banks_after_lone |
      (tk_alloc_save_ok ? {tk_alloc_save_bank, !tk_alloc_save_bank} : {BANKS{1'b0}});
  wire [BANKS-1:0] wr_save = wr_fill | (tk_alloc_save_ok ? {tk_alloc_save_bank, !tk_alloc_save_bank} : {BANKS{1'b0}});

  reg [END_W-1:0] tk_end_choice;
  reg [ENT_ST_W-1:0] tk_end_next_state;
  always @(*) begin
    if (tk_alloc_save_ok) begin
      tk_end_choice     = END_SAVE;
      tk_end_next_state = tk_end_more ? ENT_READY : ENT_IDLE;
    end else if (tk_end_dirty) begin
      tk_end_choice     = END_WB;
      tk_end_next_state = tk_end_more ? ENT_WB_WAIT : ENT_FREE;
    end else begin
      tk_end_choice     = END_RELEASE;
      tk_end_next_state = tk_end_more ? ENT_REREAD : ENT_FREE;
    end
  end

  assign wp_end_take = tk_end_any && !tk_alloc_save_ok && tk_end_dirty;

  always @(*) begin
    end_grant  = {CONTEXTS{1'b0}};
    end_action = {(CONTEXTS * END_W) {1'b0}};
    if (tk_end_any) begin
      end_grant[tk_end_ctx]               = 1'b1;
      end_action[tk_end_ctx*END_W+:END_W] = tk_end_choice;
    end
  end

  // ==========================================================================
  // Re-reads, served ahead of new misses
  // ==========================================================================

  wire [BANKS-1:0] tk_alloc_reread_avail = tk_bank_has & ~tk_banks_after_save;
  wire tk_alloc_reread_ok = tk_reread_want && (tk_alloc_reread_avail != {BANKS{1'b0}});
  wire tk_alloc_reread_bank = !tk_alloc_reread_avail[0];
  wire [BUF_W-1:0] tk_alloc_reread_buf = tk_alloc_reread_bank ? tk_bank_pick1 : tk_bank_pick0;
  wire [BANKS-1:0] tk_banks_after_reread = tk_banks_after_save |
      (tk_alloc_reread_ok ? {tk_alloc_reread_bank, !tk_alloc_reread_bank} : {BANKS{1'b0}});

  // ==========================================================================
  // Accept
  // ==========================================================================

  wire tk_req_read = (req_kind == KIND_READ);
  wire tk_req_pwrite = (req_kind == KIND_PWRITE);
  wire tk_req_fwrite = (req_kind == KIND_FWRITE);
  wire tk_req_write = tk_req_pwrite || tk_req_fwrite;

  // An entry changed by a return this cycle takes no request
  wire tk_collide = (tk_hit && ((fill_valid && tk_hit_fill) || tk_hit_dec || tk_hit_done)) || (tk_wp && wp_done) ||
      (tk_ready_load && tk_ready_same);

  // A request to a lone read in flight first queues that read, then joins
  wire tk_hit_pre = (tk_hit_state == ENT_FILL) && tk_hit_lone;
  wire tk_hit_merge = tk_req_write &&
      (((tk_hit_state == ENT_FILL) && !tk_hit_lone && tk_hit_empty) || (tk_hit_state == ENT_IDLE));
  wire tk_hit_run = (tk_hit_state == ENT_RUN);

  wire tk_need_buf = tk_hit ? tk_hit_pre : !tk_wp && !tk_req_read;
  wire tk_merge = tk_hit ? tk_hit_merge : !tk_wp && tk_req_write;
  wire tk_enq = tk_hit ? !tk_hit_merge : tk_wp || (!tk_req_read && !tk_req_write);
  wire tk_need_store = tk_enq && !(tk_hit && tk_hit_pre) && (tk_req_write || req_vec);

  // A vector op holds its store entry until it retires. Vector ops hold at
  // most VEC_STORE_MAX entries, so partial writes always find the rest.
  wire tk_vec_room;

  wire [BANKS-1:0] tk_alloc_req_avail = tk_bank_has & ~tk_banks_after_reread & (tk_merge ? ~wr_save : {BANKS{1'b1}});
  wire tk_alloc_req_ok = (tk_alloc_req_avail != {BANKS{1'b0}});
  wire tk_alloc_req_bank = !tk_alloc_req_avail[0];
  wire [BUF_W-1:0] tk_alloc_req_buf = tk_alloc_req_bank ? tk_bank_pick1 : tk_bank_pick0;
  wire tk_port_ok = !(tk_hit && tk_hit_merge) || !wr_save[tk_hit_buf[0]];

  // LINES limit: an atomic that would allocate while its class holds its
  // limit of entries is refused as if no entry were free
  wire [CLASSES*ENT_CNT_W-1:0] tk_class_count;
  reg [CLASSES-1:0] tk_lines_full;
  integer k;
  always @(*) begin
    for (k = 0; k < CLASSES; k = k + 1) begin
      tk_lines_full[k] = cfg_admit_enable &&
          (tk_class_count[k*ENT_CNT_W+:ENT_CNT_W] >= cfg_limit_lines[k*LINES_LIM_W+:LINES_LIM_W]);
    end
  end

  // The refusal is formed without the CAM hit, which then selects it like
  // the free entry flag, so the accept decision gains no depth
  wire tk_req_amo = (req_kind == KIND_AMO);
  wire tk_lines_block = tk_req_amo && tk_lines_full[req_class];
  wire tk_lines_stop = tk_lines_block && !tk_hit;

  wire tk_go = req_valid && !tk_collide && (tk_hit || (tk_free_any && !tk_lines_block)) &&
      (!tk_need_buf || tk_alloc_req_ok) && tk_port_ok && (!tk_enq || pool_slot_valid) &&
      (!tk_need_store || store_valid) && (!req_vec || tk_vec_room);
  wire tk_acc = tk_go && !(tk_hit && tk_hit_pre);
  wire tk_pre_go = tk_go && tk_hit && tk_hit_pre;
  wire tk_alloc_buf = tk_go && tk_need_buf;
  wire [ENTRY_W-1:0] tk_target = tk_hit ? tk_hit_entry : tk_free_idx;

  assign trk_accept        = tk_acc;
  assign trk_pre           = tk_pre_go;
  assign trk_stall_entry   = req_valid && !tk_hit && !tk_free_any;
  assign trk_stall_buf     = req_valid && tk_need_buf && (tk_bank_has == {BANKS{1'b0}});
  assign trk_stall_lines   = req_valid && tk_lines_stop;
  assign trk_lines_room    = ~tk_lines_full;
  assign trk_entry_free    = tk_free_any;
  assign trk_buf_free      = (tk_bank_has != {BANKS{1'b0}});
  assign trk_buf_free_next = (tk_bank_has_next != {BANKS{1'b0}});
  assign trk_vec_stall     = req_valid && req_vec && (!tk_vec_room || !store_valid);

  // ==========================================================================
  // Vector store count
  // ==========================================================================

  snd_vec_count #(
      .LIMIT(VEC_STORE_MAX),
      .W    (VEC_CNT_W)
  ) u_vec_count (
      .clk      (clk),
      .rst_n    (rst_n),
      .take     (tk_go && tk_need_store && req_vec),
      .retire   (vec_retire),
      .room     (tk_vec_room),
      .room_next(trk_vec_room_next)
  );

  // A hit on a buffered line loads it into a free context at once
  wire tk_hit_buffered = (tk_hit_state == ENT_READY) || ((tk_hit_state == ENT_IDLE) && !tk_hit_merge);
  wire [BANKS-1:0] tk_hit_bank = {tk_hit_buf[0], !tk_hit_buf[0]};

  // Queue linking: a RUN line's queue is empty once its context has taken
  // every op, and the tail slot may then already be recycled.
  wire tk_queue_busy = tk_hit_run ? seq_more[tk_hit_ctx] : !tk_hit_empty;
  wire tk_enq_go = tk_go && tk_enq;

  assign pool_enq         = tk_enq_go;
  assign pool_pre_ref     = {{(TAG_W - ROB_W) {1'b0}}, tk_hit_rob};
  assign pool_link_valid  = tk_enq_go && tk_hit && !tk_hit_pre && tk_queue_busy;
  assign pool_link_slot   = tk_hit_tail;
  assign pool_store_take  = tk_go && tk_need_store;
  assign pool_mark_entry  = tk_target;
  assign pool_mark_open   = tk_enq_go && !tk_pre_go && tk_req_pwrite;
  assign pool_mark_cancel = tk_enq_go && !tk_pre_go && tk_req_fwrite;
  assign pool_mark_close  = tk_enq_go && (tk_pre_go || !tk_req_write);

  // Ops of a line in a context, or loaded into one this cycle, go to it
  assign enq_valid        = tk_enq_go && tk_hit && !tk_hit_pre && (tk_hit_run || tk_hit_load);
  assign enq_ctx          = tk_hit_run ? tk_hit_ctx : tk_hit_load_ctx;
  assign enq_fwd          = tk_hit_run ? seq_can_fwd[tk_hit_ctx] : tk_hit_empty;

  // ==========================================================================
  // Fill routing and error events
  // ==========================================================================

  assign fm_mask          = (tk_fill_to_ctx_s3 && tk_fill_has_buf_q[3]) ? lb_vmask : {STRB_W{1'b0}};
  assign fm_bank          = tk_fill_buf_q[3][0];
  assign lb_vmask_buf     = tk_fill_buf_q[3];

  assign rob_valid        = tk_fill_to_rob_s3;
  assign rob_slot         = tk_fill_rob_s3;
  assign rob_poison       = tk_fill_poison_s3 && !cfg_ue_error;
  assign rob_error        = tk_fill_poison_s3 && cfg_ue_error;
  assign rob_busy         = tk_fill_valid_q[2] && tk_fill_lone_s2;
  assign back_valid       = tk_fill_held_q[1];
  assign back_slot        = tk_back_slot_q;
  assign back_take        = tk_fill_held_s3;

  reg                  tk_error_valid_q;
  reg [SUB_LINE_W-1:0] tk_error_line_q;
  reg [     DEC_W-1:0] tk_error_status_q;
  reg [     DEV_W-1:0] tk_error_device_q;
  reg                  tk_error_patrol_q;
  reg                  tk_error_x8_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tk_error_valid_q <= 1'b0;
    end else begin
      tk_error_valid_q <= tk_fill_valid_s3 && (tk_fill_corrected_s3 || (dec_status == DEC_UE));
    end
  end

  always @(posedge clk) begin
    tk_error_line_q   <= tk_fill_line_s3;
    tk_error_status_q <= dec_status;
    tk_error_device_q <= dec_device;
    tk_error_patrol_q <= tk_fill_patrol_s3;
    tk_error_x8_q     <= dec_x8;
  end

  assign err_valid  = tk_error_valid_q;
  assign err_line   = tk_error_line_q;
  assign err_status = tk_error_status_q;
  assign err_device = tk_error_device_q;
  assign err_patrol = tk_error_patrol_q;
  assign err_x8     = tk_error_x8_q;

  // ==========================================================================
  // Line buffer commands
  // ==========================================================================

  reg [BUFFERS-1:0] tk_alloc_mask;
  reg [BUFFERS-1:0] rel_mask;
  reg [BUFFERS-1:0] idle_set;
  reg [BUFFERS-1:0] idle_clr;
  reg [BUFFERS-1:0] idle_restart;

  wire [BUF_W-1:0] tk_new_buf = tk_alloc_req_buf;
  wire [  BANKS-1:0] tk_alloc_banks = tk_banks_after_reread |
      (tk_alloc_buf ? {tk_alloc_req_bank, !tk_alloc_req_bank} : {BANKS{1'b0}});

  always @(*) begin
    tk_alloc_mask = {BUFFERS{1'b0}};
    rel_mask      = {BUFFERS{1'b0}};
    idle_set      = {BUFFERS{1'b0}};
    idle_clr      = {BUFFERS{1'b0}};
    idle_restart  = {BUFFERS{1'b0}};

    // Allocations, at most one per bank
    if (tk_alloc_lone_ok) begin
      tk_alloc_mask[tk_alloc_lone_buf] = 1'b1;
      idle_set[tk_alloc_lone_buf]      = 1'b1;
    end
    if (tk_alloc_save_ok) begin
      tk_alloc_mask[tk_alloc_save_buf] = 1'b1;
      if (!tk_end_more) begin
        idle_set[tk_alloc_save_buf] = 1'b1;
      end
    end
    if (tk_alloc_reread_ok) begin
      tk_alloc_mask[tk_alloc_reread_buf] = 1'b1;
    end
    if (tk_alloc_buf) begin
      tk_alloc_mask[tk_new_buf] = 1'b1;
      if (!tk_hit && tk_req_fwrite) begin
        idle_set[tk_new_buf] = 1'b1;
      end
    end

    // Releases
    if (tk_fill_to_ctx_s3 && tk_fill_has_buf_q[3]) begin
      rel_mask[tk_fill_buf_q[3]] = 1'b1;
    end
    if (tk_fill_to_buf_s3 && tk_fill_empty_s3 && !tk_fill_dirty_s3) begin
      rel_mask[tk_fill_buf_s3] = 1'b1;
    end
    if (tk_fill_to_buf_s3 && tk_fill_empty_s3 && tk_fill_dirty_s3) begin
      idle_set[tk_fill_buf_s3] = 1'b1;
    end
    if (tk_ready_load) begin
      rel_mask[tk_ready_buf] = 1'b1;
      idle_clr[tk_ready_buf] = 1'b1;
    end
    if (tk_hit_load) begin
      rel_mask[tk_hit_buf] = 1'b1;
    end

    // Idle state of buffered lines
    if (tk_acc && tk_hit && (tk_hit_state == ENT_IDLE)) begin
      if (tk_hit_merge) begin
        idle_restart[tk_hit_buf] = 1'b1;
      end else begin
        idle_clr[tk_hit_buf] = 1'b1;
      end
    end
  end

  assign lb_alloc_mask     = tk_alloc_mask;
  assign lb_fill_valid     = tk_fill_to_buf_s3 || tk_alloc_lone_ok;
  assign lb_fill_buf       = tk_alloc_lone_ok ? tk_alloc_lone_buf : tk_fill_buf_s3;
  assign lb_fill_all       = tk_alloc_lone_ok;
  assign lb_fill_poison    = tk_fill_poison_s3;
  assign lb_fill_dirty     = tk_fill_make_dirty_s3;
  assign lb_fill_corrected = tk_fill_fixed_s3;
  assign lb_merge_valid    = tk_acc && tk_merge;
  assign lb_merge_buf      = tk_hit ? tk_hit_buf : tk_new_buf;
  assign lb_merge_full     = tk_req_fwrite;
  assign lb_save_valid     = tk_alloc_save_ok;
  assign lb_save_buf       = tk_alloc_save_buf;
  assign lb_save_ctx       = tk_end_ctx;

  // Bank read ports
  wire [BANKS-1:0] rd_wb = wb_rd_go ? {wb_rd_buf[0], !wb_rd_buf[0]} : {BANKS{1'b0}};
  wire [ROW_W-1:0] rd_row0 = rd_fill[0] ? tk_fill_buf_q[2][BUF_W-1:1] :
      (tk_ready_load && tk_ready_bank[0]) ? tk_ready_buf[BUF_W-1:1] :
      (tk_hit_load && tk_hit_bank[0]) ? tk_hit_buf[BUF_W-1:1] : wb_rd_buf[BUF_W-1:1];
  wire [ROW_W-1:0] rd_row1 = rd_fill[1] ? tk_fill_buf_q[2][BUF_W-1:1] :
      (tk_ready_load && tk_ready_bank[1]) ? tk_ready_buf[BUF_W-1:1] :
      (tk_hit_load && tk_hit_bank[1]) ? tk_hit_buf[BUF_W-1:1] : wb_rd_buf[BUF_W-1:1];

  assign lb_rd0_valid = rd_accept[0] || rd_wb[0];
  assign lb_rd0_row   = rd_row0;
  assign lb_rd1_valid = rd_accept[1] || rd_wb[1];
  assign lb_rd1_row   = rd_row1;

  // Owner of each bank's allocation this cycle
  wire [ENTRY_W-1:0] tk_alloc_owner0 = (tk_alloc_lone_ok && !tk_alloc_lone_bank) ? tk_fill_entry_s3 :
      (tk_alloc_save_ok && !tk_alloc_save_bank) ? tk_end_entry :
      (tk_alloc_reread_ok && !tk_alloc_reread_bank) ? tk_reread_id : tk_target;
  wire [ENTRY_W-1:0] tk_alloc_owner1 = (tk_alloc_lone_ok && tk_alloc_lone_bank) ? tk_fill_entry_s3 :
      (tk_alloc_save_ok && tk_alloc_save_bank) ? tk_end_entry :
      (tk_alloc_reread_ok && tk_alloc_reread_bank) ? tk_reread_id : tk_target;

  // ==========================================================================
  // Units
  // ==========================================================================

  snd_entry_table u_table (
      .clk        (clk),
      .rst_n      (rst_n),
      .req_valid  (req_valid),
      .req_line   (req_line),
      .hit        (tk_hit),
      .hit_entry  (tk_hit_entry),
      .hit_state  (tk_hit_state),
      .hit_lone   (tk_hit_lone),
      .hit_buf    (tk_hit_buf),
      .hit_len    (tk_hit_len),
      .hit_ctx    (tk_hit_ctx),
      .hit_head   (tk_hit_head),
      .hit_tail   (tk_hit_tail),
      .hit_rob    (tk_hit_rob),
      .hit_done   (tk_hit_done),
      .hit_fill   (tk_hit_fill),
      .hit_dec    (tk_hit_dec),
      .free_any   (tk_free_any),
      .free_entry (tk_free_idx),
      .low_entries(tk_low_entries),
      .ready_any  (ready_any),
      .ready_valid(tk_ready_valid),
      .ready_entry(tk_ready_entry),
      .ready_line (tk_ready_line),
      .ready_buf  (tk_ready_buf),
      .ready_head (tk_ready_head),
      .ready_len  (tk_ready_len),
      .reread_want(tk_reread_want),
      .reread_id  (tk_reread_id),
      .fill_id    (fill_id),
      .lone_s0    (tk_fill_lone_s0),
      .has_buf_s0 (tk_fill_has_buf_s0),
      .buf_s0     (tk_fill_buf_s0),
      .line_s0    (tk_fill_line_s0),
      .head_s0    (tk_fill_head_s0),
      .len_s0     (tk_fill_len_s0),
      .patrol_s0  (tk_fill_patrol_s0),
      .entry_s2   (tk_fill_entry_q[2]),
      .lone_s2    (tk_fill_lone_s2),
      .served_id  (served_id),
      .rob_served (tk_served_rob),
      .dec_valid  (dec_valid),
      .dec_entry  (dec_entry),
      .lone_s3    (tk_fill_lone_s3),
      .buf_s3     (tk_fill_buf_s3),
      .empty_s3   (tk_fill_empty_s3),
      .line_s3    (tk_fill_line_s3),
      .rob_s3     (tk_fill_rob_s3),
      .patrol_s3  (tk_fill_patrol_s3),
      .wb_entry   (tk_wb_entry),
      .wb_line    (tk_wb_line),
      .acc_go     (tk_go),
      .acc_entry  (tk_target),
      .acc_amo    (tk_req_amo),
      .acc_class  (req_class),
      .acc_wp     (tk_wp),
      .acc_read   (tk_req_read),
      .acc_fwrite (tk_req_fwrite),
      .acc_patrol (req_kind == KIND_SCRUB),
      .acc_enq    (tk_enq),
      .acc_pre    (tk_hit_pre),
      .acc_load   (tk_hit_load),
      .acc_ctx    (tk_hit_load_ctx),
      .acc_buf    (tk_new_buf),
      .acc_rob    (req_rob),
      .acc_slot   (pool_slot),
      .acc_wp_slot(wp_hit_slot),
      .fill_load  (tk_fill_load),
      .fill_ctx   (tk_fill_load_ctx),
      .to_ctx_s3  (tk_fill_to_ctx_q[3]),
      .lone_load  (tk_lone_load),
      .lone_ctx   (tk_lone_load_ctx),
      .lone_save  (tk_alloc_lone_ok),
      .lone_buf   (tk_alloc_lone_buf),
      .lone_want  (tk_lone_load_want),
      .dirty_s3   (tk_fill_dirty_s3),
      .ready_load (tk_ready_load),
      .ready_ctx  (tk_ready_load_ctx),
      .end_valid  (tk_end_any),
      .end_entry  (tk_end_entry),
      .end_state  (tk_end_next_state),
      .end_len    (seq_len[tk_end_ctx*QLEN_W+:QLEN_W]),
      .end_head   (seq_head[tk_end_ctx*SLOT_W+:SLOT_W]),
      .end_save   (tk_alloc_save_ok),
      .end_buf    (tk_alloc_save_buf),
      .end_wp_slot(wp_end_slot),
      .wb_go      (wb_go),
      .done_valid (done_valid),
      .done_id    (done_id),
      .reread_go  (tk_alloc_reread_ok),
      .reread_buf (tk_alloc_reread_buf),
      .rd_valid   (rd_valid),
      .rd_line    (rd_line),
      .rd_id      (rd_id),
      .rd_patrol  (rd_patrol),
      .rd_held    (rd_held),
      .rd_ready   (rd_ready),
      .class_count(tk_class_count)
  );

  snd_context_load u_ctx_load (
      .clk         (clk),
      .rst_n       (rst_n),
      .ctx_free    (tk_ctx_free),
      .rd_fill     (rd_fill),
      .ready_valid (tk_ready_valid),
      .ready_entry (tk_ready_entry),
      .ready_line  (tk_ready_line),
      .ready_buf   (tk_ready_buf),
      .ready_head  (tk_ready_head),
      .ready_len   (tk_ready_len),
      .ready_load  (tk_ready_load),
      .ready_ctx   (tk_ready_load_ctx),
      .lone_want   (tk_lone_load_want),
      .dec_entry   (tk_fill_entry_s3),
      .line_s3     (tk_fill_line_s3),
      .lone_load   (tk_lone_load),
      .lone_ctx    (tk_lone_load_ctx),
      .fill_valid  (fill_valid),
      .fill_id     (fill_id),
      .lone_s0     (tk_fill_lone_s0),
      .has_buf_s0  (tk_fill_has_buf_s0),
      .line_s0     (tk_fill_line_s0),
      .head_s0     (tk_fill_head_s0),
      .len_s0      (tk_fill_len_s0),
      .ready_any   (ready_any),
      .fill_load   (tk_fill_load),
      .fill_ctx    (tk_fill_load_ctx),
      .hit_want    (tk_acc && tk_hit && tk_hit_buffered),
      .hit_entry   (tk_hit_entry),
      .req_line    (req_line),
      .hit_buf     (tk_hit_buf),
      .hit_head    (tk_hit_head),
      .hit_len     (tk_hit_len),
      .hit_load    (tk_hit_load),
      .hit_ctx     (tk_hit_load_ctx),
      .rd_accept   (rd_accept),
      .to_ctx_s3   (tk_fill_to_ctx_s3),
      .ctx_s3      (tk_fill_ctx_q[3]),
      .poison_s3   (tk_fill_poison_s3 && !(tk_fill_has_buf_q[3] && lb_full[tk_fill_buf_q[3]])),
      .dirty_s3    ((tk_fill_has_buf_q[3] && lb_dirty[tk_fill_buf_q[3]]) || tk_fill_make_dirty_s3),
      .corrected_s3(tk_fill_fixed_s3),
      .lb_poison   (lb_poison),
      .lb_dirty    (lb_dirty),
      .lb_corrected(lb_corrected),
      .lb_hot      (lb_hot),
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
      .ln_corrected(ln_corrected),
      .ln_hot      (ln_hot)
  );

  assign ld_fetch_head = tk_ready_head;

  snd_wr_pending u_wr_pending (
      .clk       (clk),
      .rst_n     (rst_n),
      .req_line  (req_line),
      .hit       (wp_hit),
      .hit_index (wp_hit_slot),
      .hit_done  (wp_done),
      .a_want    ((seq_end_req & seq_dirty) != {CONTEXTS{1'b0}}),
      .a_ready   (wp_end_ready),
      .a_index   (wp_end_slot),
      .a_take    (wp_end_take),
      .a_line    (seq_line[tk_end_ctx*SUB_LINE_W+:SUB_LINE_W]),
      .b_ready   (wp_idle_ready),
      .b_index   (wp_idle_slot),
      .b_take    (wb_go),
      .b_line    (tk_wb_line),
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
      .alloc_mask   (tk_alloc_mask),
      .alloc_bank   (tk_alloc_banks),
      .alloc_owner0 (tk_alloc_owner0),
      .alloc_owner1 (tk_alloc_owner1),
      .rel_mask     (rel_mask),
      .idle_set     (idle_set),
      .idle_clr     (idle_clr),
      .idle_restart (idle_restart),
      .bank_has     (tk_bank_has),
      .bank_has_next(tk_bank_has_next),
      .pick0        (tk_bank_pick0),
      .pick1        (tk_bank_pick1),
      .wb_now       (tk_wb_now),
      .req_valid    (req_valid),
      .req_line     (req_line),
      .wb_cand_entry(tk_wb_entry),
      .wb_cand_line (tk_wb_line),
      .rd_busy      (rd_accept),
      .wp_ready     (wp_idle_ready),
      .wp_index     (wp_idle_slot),
      .wb_go        (wb_go),
      .wb_rd_go     (wb_rd_go),
      .wb_rd_buf    (wb_rd_buf),
      .seq_state    (seq_state),
      .seq_line     (seq_line),
      .seq_poison   (seq_poison),
      .seq_hot      (seq_hot),
      .end_wb       ({CONTEXTS{wp_end_take}} & end_grant),
      .end_wb_id    (wp_end_slot),
      .lb_poison    (lb_poison),
      .lb_hot       (lb_hot),
      .wb_cap_valid (wb_cap_valid),
      .wb_cap_bank  (wb_cap_bank),
      .enc_valid    (enc_valid),
      .enc_from_bank(enc_from_bank),
      .enc_ctx      (enc_ctx),
      .enc_poison   (enc_poison),
      .enc_hot      (enc_hot),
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
      tk_fill_valid_q   <= {(DEC_STAGES - 1) {1'b0}};
      tk_fill_to_ctx_q  <= {DEC_STAGES{1'b0}};
      tk_fill_has_buf_q <= {DEC_STAGES{1'b0}};
      tk_fill_patrol_q  <= {(DEC_STAGES - 1) {1'b0}};
      tk_fill_held_q    <= {DEC_STAGES{1'b0}};
    end else begin
      tk_fill_valid_q   <= {tk_fill_valid_q[1], fill_valid || served_valid};
      tk_fill_to_ctx_q  <= {tk_fill_to_ctx_q[2:1], tk_fill_load};
      tk_fill_has_buf_q <= {tk_fill_has_buf_q[2:1], tk_fill_has_buf_s0};
      tk_fill_patrol_q  <= {tk_fill_patrol_q[1], fill_valid && tk_fill_patrol_s0};
      tk_fill_held_q    <= {tk_fill_held_q[2:1], served_valid && served_held};
    end
  end

  integer s;
  always @(posedge clk) begin
    tk_fill_entry_q[1] <= served_valid ? served_id : fill_id;
    tk_fill_entry_q[2] <= tk_fill_entry_q[1];
    tk_fill_line_q[1]  <= tk_fill_line_s0;
    tk_fill_line_q[2]  <= tk_fill_line_q[1];
    tk_fill_ctx_q[1]   <= tk_fill_load_ctx;
    tk_fill_buf_q[1]   <= tk_fill_buf_s0;
    tk_back_slot_q     <= tk_served_rob;
    for (s = 2; s <= DEC_STAGES; s = s + 1) begin
      tk_fill_ctx_q[s] <= tk_fill_ctx_q[s-1];
      tk_fill_buf_q[s] <= tk_fill_buf_q[s-1];
    end
  end

endmodule
