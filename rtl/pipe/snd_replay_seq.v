// ============================================================================
// snd_replay_seq.v : replay sequencer, four contexts and the op pipeline
// ============================================================================

module snd_replay_seq (
    clk,
    rst_n,
    cfg_strict,
    cfg_ue_error,
    cfg_min_ops,
    cfg_yield_ops,
    ready_any,
    rob_busy,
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
    fill_line,
    bank0_data,
    bank1_data,
    enq_valid,
    enq_ctx,
    enq_fwd,
    enq_slot,
    enq_payload,
    end_grant,
    end_action,
    enc_take,
    ctx_state,
    ctx_entry,
    ctx_line,
    ctx_more,
    ctx_can_fwd,
    ctx_end_req,
    ctx_strict,
    ctx_dirty,
    ctx_land,
    ctx_poison,
    ctx_corrected,
    ctx_hot,
    ctx_head,
    ctx_len,
    ctx_data,
    fetch_valid,
    fetch_slot,
    fetch_next,
    fetch_payload,
    st_rd_valid,
    st_rd_idx,
    st_rd_data,
    st_rd_strb,
    st_rd_cancel,
    slot_free_valid,
    slot_free,
    store_free_valid,
    store_free,
    vec_retire,
    rob_valid,
    rob_slot,
    rob_data,
    rob_poison,
    rob_error,
    rsp_valid,
    rsp_ready,
    rsp_tag,
    rsp_data,
    rsp_status,
    rsp_src,
    rsp_class
);

  `include "snd_params.vh"
  `include "snd_ops.vh"
  `include "snd_pipe.vh"

  input wire clk;
  input wire rst_n;
  input wire cfg_strict;
  input wire cfg_ue_error;
  input wire [RETAIN_OPS_W-1:0] cfg_min_ops;
  input wire [YIELD_W-1:0] cfg_yield_ops;
  input wire ready_any;
  input wire rob_busy;

  // Loads and line arrivals
  input wire [CONTEXTS-1:0] ld_valid;
  input wire [CONTEXTS*ENTRY_W-1:0] ld_entry;
  input wire [CONTEXTS*SUB_LINE_W-1:0] ld_line;
  input wire [CONTEXTS*SLOT_W-1:0] ld_head;
  input wire [CONTEXTS*QLEN_W-1:0] ld_len;
  input wire [CONTEXTS-1:0] ld_fetch;
  input wire [SLOT_W-1:0] ld_fetch_head;
  input wire [CONTEXTS-1:0] ln_valid;
  input wire [CONTEXTS*LN_SRC_W-1:0] ln_src;
  input wire [CONTEXTS-1:0] ln_poison;
  input wire [CONTEXTS-1:0] ln_dirty;
  input wire [CONTEXTS-1:0] ln_corrected;
  input wire [CONTEXTS-1:0] ln_hot;
  input wire [LINE_W-1:0] fill_line;
  input wire [LINE_W-1:0] bank0_data;
  input wire [LINE_W-1:0] bank1_data;

  // Enqueue from the tracker
  input wire enq_valid;
  input wire [CTX_W-1:0] enq_ctx;
  input wire enq_fwd;
  input wire [SLOT_W-1:0] enq_slot;
  input wire [PAY_W-1:0] enq_payload;

  // End of a turn
  input wire [CONTEXTS-1:0] end_grant;
  input wire [CONTEXTS*END_W-1:0] end_action;
  input wire [CONTEXTS-1:0] enc_take;

  // Context status
  output wire [CONTEXTS*CTX_ST_W-1:0] ctx_state;
  output wire [CONTEXTS*ENTRY_W-1:0] ctx_entry;
  output wire [CONTEXTS*SUB_LINE_W-1:0] ctx_line;
  output wire [CONTEXTS-1:0] ctx_more;
  output wire [CONTEXTS-1:0] ctx_can_fwd;
  output wire [CONTEXTS-1:0] ctx_end_req;
  output wire [CONTEXTS-1:0] ctx_strict;
  output wire [CONTEXTS-1:0] ctx_dirty;
  output wire [CONTEXTS-1:0] ctx_land;
  output wire [CONTEXTS-1:0] ctx_poison;
  output wire [CONTEXTS-1:0] ctx_corrected;
  output wire [CONTEXTS-1:0] ctx_hot;
  output wire [CONTEXTS*SLOT_W-1:0] ctx_head;
  output wire [CONTEXTS*QLEN_W-1:0] ctx_len;
  output wire [CONTEXTS*LINE_W-1:0] ctx_data;

  // Pool
  output wire fetch_valid;
  output wire [SLOT_W-1:0] fetch_slot;
  input wire [SLOT_W-1:0] fetch_next;
  input wire [PAY_W-1:0] fetch_payload;
  output wire st_rd_valid;
  output wire [STORE_W-1:0] st_rd_idx;
  input wire [LINE_W-1:0] st_rd_data;
  input wire [STRB_W-1:0] st_rd_strb;
  input wire st_rd_cancel;
  output wire slot_free_valid;
  output wire [SLOT_W-1:0] slot_free;
  output wire store_free_valid;
  output wire [STORE_W-1:0] store_free;
  output wire vec_retire;

  // Read lines to the reorder buffer
  output wire rob_valid;
  output wire [ROB_W-1:0] rob_slot;
  output wire [LINE_W-1:0] rob_data;
  output wire rob_poison;
  output wire rob_error;

  // Atomic responses
  output wire rsp_valid;
  input wire rsp_ready;
  output wire [TAG_W-1:0] rsp_tag;
  output wire [OPND_W-1:0] rsp_data;
  output wire [STATUS_W-1:0] rsp_status;
  output wire [SRC_W-1:0] rsp_src;
  output wire [CLASS_W-1:0] rsp_class;

  localparam FP_META_W = CTX_W;
  localparam VEC_META_W = CTX_W + 1;
  localparam [RSPQ_CNT_W:0] RSPQ_LIMIT = RSPQ_DEPTH;

  // Response queue word
  localparam RSP_STATUS_LSB = 0;
  localparam RSP_DATA_LSB = RSP_STATUS_LSB + STATUS_W;
  localparam RSP_TAG_LSB = RSP_DATA_LSB + OPND_W;
  localparam RSP_CLASS_LSB = RSP_TAG_LSB + TAG_W;
  localparam RSP_SRC_LSB = RSP_CLASS_LSB + CLASS_W;

  // Byte mask of an op, for overlap with FP adds in flight. Scrubs touch no
  // data, and reads and writes are taken as the whole line.
  function [STRB_W-1:0] op_bytes;
    input [KIND_W-1:0] kind;
    input [OFFSET_W-1:0] offset;
    input [SIZE_W-1:0] size;
    begin
      case (kind)
        KIND_AMO: begin
          case (size)
            SIZE_4:  op_bytes = {{(STRB_W - 4) {1'b0}}, 4'hf} << offset;
            SIZE_8:  op_bytes = {{(STRB_W - 8) {1'b0}}, 8'hff} << offset;
            SIZE_64: op_bytes = {STRB_W{1'b1}};
            default: op_bytes = {{(STRB_W - 16) {1'b0}}, 16'hffff} << offset;
          endcase
        end
        KIND_SCRUB: op_bytes = {STRB_W{1'b0}};
        default:    op_bytes = {STRB_W{1'b1}};
      endcase
    end
  endfunction

  // ==========================================================================
  // Contexts
  // ==========================================================================

  wire [CONTEXTS-1:0] sq_fetch_grant;
  wire [CONTEXTS-1:0] sq_fetch_land;
  wire [CONTEXTS-1:0] sq_fetch_req;
  wire [CONTEXTS-1:0] sq_issue_pop;
  wire [CONTEXTS-1:0] sq_exec_busy;
  wire [CONTEXTS-1:0] sq_upd_valid;
  wire [CONTEXTS-1:0] sq_upd_dirty;
  wire [CONTEXTS-1:0] sq_upd_clean;
  wire [CONTEXTS-1:0] sq_head_valid;
  wire [CONTEXTS-1:0] sq_line_ready;
  wire [  LINE_W-1:0] sq_upd_line                               [0:CONTEXTS-1];
  wire [   QOP_W-1:0] sq_head_qop                               [0:CONTEXTS-1];
  wire [  LINE_W-1:0] sq_line                                   [0:CONTEXTS-1];
  wire [  SLOT_W-1:0] sq_fetch_ptr                              [0:CONTEXTS-1];
  wire [  SLOT_W-1:0] sq_fetch_addr                             [0:CONTEXTS-1];
  wire [CONTEXTS-1:0] sq_dirty;

  reg                 sq_f1_valid_q;
  reg  [   CTX_W-1:0] sq_f1_ctx_q;
  reg  [  SLOT_W-1:0] sq_f1_slot_q;
  wire [   QOP_W-1:0] sq_f1_qop = {sq_f1_slot_q, fetch_payload};
  wire [   QOP_W-1:0] sq_enq_qop = {enq_slot, enq_payload};

  genvar c;
  generate
    for (c = 0; c < CONTEXTS; c = c + 1) begin : g_ctx
      wire [LN_SRC_W-1:0] src = ln_src[c*LN_SRC_W+:LN_SRC_W];
      wire [  LINE_W-1:0] ln_data = (src == LN_BANK0) ? bank0_data : (src == LN_BANK1) ? bank1_data : fill_line;

      snd_seq_context u_ctx (
          .clk             (clk),
          .rst_n           (rst_n),
          .cfg_strict      (cfg_strict),
          .cfg_min_ops     (cfg_min_ops),
          .cfg_yield_ops   (cfg_yield_ops),
          .ready_any       (ready_any),
          .ld_valid        (ld_valid[c]),
          .ld_entry        (ld_entry[c*ENTRY_W+:ENTRY_W]),
          .ld_line         (ld_line[c*SUB_LINE_W+:SUB_LINE_W]),
          .ld_head         (ld_head[c*SLOT_W+:SLOT_W]),
          .ld_len          (ld_len[c*QLEN_W+:QLEN_W]),
          .ld_fetch        (ld_fetch[c]),
          .ld_fetch_head   (ld_fetch_head),
          .ln_valid        (ln_valid[c]),
          .ln_data         (ln_data),
          .ln_poison       (ln_poison[c]),
          .ln_dirty        (ln_dirty[c]),
          .ln_corrected    (ln_corrected[c]),
          .ln_hot          (ln_hot[c]),
          .enq_valid       (enq_valid && (enq_ctx == c)),
          .enq_fwd         (enq_fwd),
          .enq_slot        (enq_slot),
          .enq_qop         (sq_enq_qop),
          .fetch_grant     (sq_fetch_grant[c]),
          .fetch_next      (fetch_next),
          .fetch_land      (sq_fetch_land[c]),
          .fetch_qop       (sq_f1_qop),
          .issue_pop       (sq_issue_pop[c]),
          .exec_busy       (sq_exec_busy[c]),
          .upd_valid       (sq_upd_valid[c]),
          .upd_line        (sq_upd_line[c]),
          .upd_dirty       (sq_upd_dirty[c]),
          .upd_clean_poison(sq_upd_clean[c]),
          .end_grant       (end_grant[c]),
          .end_action      (end_action[c*END_W+:END_W]),
          .enc_take        (enc_take[c]),
          .state           (ctx_state[c*CTX_ST_W+:CTX_ST_W]),
          .entry           (ctx_entry[c*ENTRY_W+:ENTRY_W]),
          .line_addr       (ctx_line[c*SUB_LINE_W+:SUB_LINE_W]),
          .more            (ctx_more[c]),
          .can_fwd         (ctx_can_fwd[c]),
          .fetch_req       (sq_fetch_req[c]),
          .fetch_ptr       (sq_fetch_ptr[c]),
          .fetch_addr      (sq_fetch_addr[c]),
          .unfetched       (ctx_len[c*QLEN_W+:QLEN_W]),
          .head_valid      (sq_head_valid[c]),
          .head_qop        (sq_head_qop[c]),
          .line_ready      (sq_line_ready[c]),
          .end_req         (ctx_end_req[c]),
          .strict          (ctx_strict[c]),
          .dirty           (sq_dirty[c]),
          .poison          (ctx_poison[c]),
          .corrected       (ctx_corrected[c]),
          .hot             (ctx_hot[c]),
          .data            (sq_line[c])
      );

      assign ctx_head[c*SLOT_W+:SLOT_W] = sq_fetch_ptr[c];
      assign sq_fetch_land[c]           = sq_f1_valid_q && (sq_f1_ctx_q == c);
    end
  endgenerate

  // ==========================================================================
  // Queue walk: one pool read per cycle
  // ==========================================================================

  wire [CONTEXTS-1:0] sq_fetch_pick;
  reg  [   CTX_W-1:0] sq_fetch_ctx;

  snd_rr_arbiter #(
      .N(CONTEXTS)
  ) u_fetch_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (sq_fetch_req),
      .advance(1'b1),
      .grant  (sq_fetch_pick)
  );

  integer f;
  always @(*) begin
    sq_fetch_ctx = {CTX_W{1'b0}};
    for (f = 0; f < CONTEXTS; f = f + 1) begin
      if (sq_fetch_pick[f]) begin
        sq_fetch_ctx = f[CTX_W-1:0];
      end
    end
  end

  assign sq_fetch_grant = sq_fetch_pick;
  assign fetch_valid    = |sq_fetch_req;
  assign fetch_slot     = sq_fetch_addr[sq_fetch_ctx];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sq_f1_valid_q <= 1'b0;
    end else begin
      sq_f1_valid_q <= fetch_valid;
    end
  end

  always @(posedge clk) begin
    sq_f1_ctx_q  <= sq_fetch_ctx;
    sq_f1_slot_q <= fetch_slot;
  end

  // ==========================================================================
  // Execute stage registers and FP shadow, declared ahead of issue
  // ==========================================================================

  reg sq_s1_valid_q;
  reg [CTX_W-1:0] sq_s1_ctx_q;
  reg [QOP_W-1:0] sq_s1_qop_q;
  reg [STRB_W-1:0] sq_s1_bytes_q;

  // FP shadow: the adder itself carries the valid and the context to its
  // output, the rest rides here.
  reg [FP_STAGES-1:1] sq_fa_valid_q;
  reg [CTX_W-1:0] sq_fa_ctx_q[1:FP_STAGES-1];
  reg [STRB_W-1:0] sq_fa1_bytes_q;
  reg [OFFSET_W-1:0] sq_fa_offset_q[1:FP_STAGES];
  reg [SIZE_W-1:0] sq_fa_size_q[1:FP_STAGES];
  reg sq_fa_write_q[1:FP_STAGES];

  wire sq_fp_out_valid;
  wire [FP_META_W-1:0] sq_fp_out_meta;
  wire [CTX_W-1:0] sq_fa3_ctx = sq_fp_out_meta;
  wire sq_fa3_valid = sq_fp_out_valid;

  // Vector shadow, as for FP adds. A vector result replaces the whole line.
  reg [FP_STAGES-1:1] sq_va_valid_q;
  reg [CTX_W-1:0] sq_va_ctx_q[1:FP_STAGES-1];
  reg sq_va_write_q[1:FP_STAGES-1];

  wire sq_vec_out_valid;
  wire [VEC_META_W-1:0] sq_vec_out_meta;
  wire [LINE_W-1:0] sq_vec_out_line;
  wire [CTX_W-1:0] sq_va3_ctx = sq_vec_out_meta[CTX_W-1:0];
  wire sq_va3_write = sq_vec_out_valid && sq_vec_out_meta[CTX_W];

  wire [KIND_W-1:0] sq_s1_kind = sq_s1_qop_q[PAY_KIND_LSB+:KIND_W];
  wire [OP_W-1:0] sq_s1_op = sq_s1_qop_q[PAY_OP_LSB+:OP_W];
  wire sq_s1_amo = sq_s1_valid_q && (sq_s1_kind == KIND_AMO);
  wire sq_s1_fadd = sq_s1_amo && (sq_s1_op == OP_FADD);
  wire sq_s1_vec = sq_s1_amo && ((sq_s1_op == OP_VFADD32) || (sq_s1_op == OP_VFADDBF16));

  // ==========================================================================
  // Issue: one op per cycle, round-robin among contexts with one ready
  // ==========================================================================

  wire [RSPQ_CNT_W-1:0] sq_rspq_count;
  wire sq_rsp_room = ({1'b0, sq_rspq_count} + {{RSPQ_CNT_W{1'b0}}, sq_s1_amo}) < RSPQ_LIMIT;

  wire [CONTEXTS-1:0] sq_cand;
  wire [STRB_W-1:0] sq_head_bytes[0:CONTEXTS-1];
  wire [CONTEXTS-1:0] sq_head_vec;
  wire [CONTEXTS-1:0] sq_head_write;
  wire [CONTEXTS*STORE_W-1:0] sq_head_store;
  wire [CONTEXTS-1:0] sq_vec_ready;

  generate
    for (c = 0; c < CONTEXTS; c = c + 1) begin : g_cand
      wire [KIND_W-1:0] kind = sq_head_qop[c][PAY_KIND_LSB+:KIND_W];
      wire [OFFSET_W-1:0] offset = sq_head_qop[c][PAY_OFFSET_LSB+:OFFSET_W];
      wire [SIZE_W-1:0] size = sq_head_qop[c][PAY_SIZE_LSB+:SIZE_W];

      // An op overlapping an FP add waits until the add is one stage from
      // its result, which then reaches it by the bypass below.
      wire fp_wait = (sq_s1_fadd && (sq_s1_ctx_q == c) && ((sq_s1_bytes_q & sq_head_bytes[c]) != {STRB_W{1'b0}})) ||
          (sq_fa_valid_q[1] && (sq_fa_ctx_q[1] == c) && ((sq_fa1_bytes_q & sq_head_bytes[c]) != {STRB_W{1'b0}}));

      // A vector op covers the line. A vector op behind it takes the result
      // at the adder input as it leaves the adder, any other op once it is
      // in the working line. A scrub waits too, because its execute stage
      // writes the line back unchanged.
      wire vec_wait = (sq_s1_vec && (sq_s1_ctx_q == c)) || (sq_va_valid_q[1] && (sq_va_ctx_q[1] == c)) ||
          (!sq_head_vec[c] && sq_va_valid_q[2] && (sq_va_ctx_q[2] == c));

      assign sq_head_bytes[c] = op_bytes(kind, offset, size);
      assign sq_head_vec[c] = sq_head_valid[c] && (kind == KIND_AMO) && (size == SIZE_64);
      assign sq_head_write[c] = sq_head_valid[c] && sq_line_ready[c] && ((kind == KIND_PWRITE) || (kind == KIND_FWRITE));
      assign sq_head_store[c*STORE_W+:STORE_W] = sq_head_qop[c][PAY_STORE_LSB+:STORE_W];
      assign sq_cand[c] = sq_head_valid[c] && sq_line_ready[c] && !fp_wait && !vec_wait &&
          ((kind != KIND_AMO) || sq_rsp_room) && !((kind == KIND_READ) && rob_busy) &&
          (!sq_head_vec[c] || sq_vec_ready[c]);
    end
  endgenerate

  wire [CONTEXTS-1:0] sq_issue_pick;
  reg  [   CTX_W-1:0] sq_s0_ctx;

  snd_rr_arbiter #(
      .N(CONTEXTS)
  ) u_issue_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (sq_cand),
      .advance(1'b1),
      .grant  (sq_issue_pick)
  );

  integer g;
  always @(*) begin
    sq_s0_ctx = {CTX_W{1'b0}};
    for (g = 0; g < CONTEXTS; g = g + 1) begin
      if (sq_issue_pick[g]) begin
        sq_s0_ctx = g[CTX_W-1:0];
      end
    end
  end

  wire              sq_s0_valid = |sq_cand;
  wire [ QOP_W-1:0] sq_s0_qop = sq_head_qop[sq_s0_ctx];
  wire [KIND_W-1:0] sq_s0_kind = sq_s0_qop[PAY_KIND_LSB+:KIND_W];

  wire              sq_s0_vec = sq_s0_valid && sq_head_vec[sq_s0_ctx];
  wire              sq_s0_write = sq_s0_valid && ((sq_s0_kind == KIND_PWRITE) || (sq_s0_kind == KIND_FWRITE));

  assign sq_issue_pop = sq_issue_pick;

  // ==========================================================================
  // Vector operands, read ahead of issue
  // ==========================================================================

  // The store has one read port. A write reads it in its issue cycle, and
  // a vector op reads it ahead into a register of its context, so that the
  // adder takes its operand from a flop.
  wire sq_vo_rd_valid;
  wire [STORE_W-1:0] sq_vo_rd_idx;
  wire [LINE_W-1:0] sq_vec_operand;

  // Vector op landing into an empty op queue
  wire [KIND_W-1:0] sq_f1_kind = fetch_payload[PAY_KIND_LSB+:KIND_W];
  wire [SIZE_W-1:0] sq_f1_size = fetch_payload[PAY_SIZE_LSB+:SIZE_W];
  wire               sq_f1_first = sq_f1_valid_q && !sq_head_valid[sq_f1_ctx_q] && (sq_f1_kind == KIND_AMO) &&
      (sq_f1_size == SIZE_64);

  snd_vec_operand u_vec_operand (
      .clk        (clk),
      .rst_n      (rst_n),
      .head_want  (sq_head_vec),
      .head_store (sq_head_store),
      .write_head (sq_head_write != {CONTEXTS{1'b0}}),
      .first_valid(sq_f1_first),
      .first_ctx  (sq_f1_ctx_q),
      .first_store(fetch_payload[PAY_STORE_LSB+:STORE_W]),
      .issue_valid(sq_s0_vec),
      .issue_ctx  (sq_s0_ctx),
      .ready      (sq_vec_ready),
      .rd_valid   (sq_vo_rd_valid),
      .rd_idx     (sq_vo_rd_idx),
      .rd_data    (st_rd_data),
      .operand    (sq_vec_operand)
  );

  assign st_rd_valid = sq_s0_write || sq_vo_rd_valid;
  assign st_rd_idx   = sq_vo_rd_valid ? sq_vo_rd_idx : sq_s0_qop[PAY_STORE_LSB+:STORE_W];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sq_s1_valid_q <= 1'b0;
    end else begin
      sq_s1_valid_q <= sq_s0_valid;
    end
  end

  always @(posedge clk) begin
    sq_s1_ctx_q   <= sq_s0_ctx;
    sq_s1_qop_q   <= sq_s0_qop;
    sq_s1_bytes_q <= sq_head_bytes[sq_s0_ctx];
  end

  // ==========================================================================
  // Execute
  // ==========================================================================

  wire [OFFSET_W-1:0] sq_s1_offset = sq_s1_qop_q[PAY_OFFSET_LSB+:OFFSET_W];
  wire [  SIZE_W-1:0] sq_s1_size = sq_s1_qop_q[PAY_SIZE_LSB+:SIZE_W];
  wire [   TAG_W-1:0] sq_s1_ref = sq_s1_qop_q[PAY_REF_LSB+:TAG_W];
  wire [ STORE_W-1:0] sq_s1_store = sq_s1_qop_q[PAY_STORE_LSB+:STORE_W];
  wire [  OPND_W-1:0] sq_s1_opnd0 = sq_s1_qop_q[PAY_OPND0_LSB+:OPND_W];
  wire [  OPND_W-1:0] sq_s1_opnd1 = sq_s1_qop_q[PAY_OPND1_LSB+:OPND_W];
  wire [  SLOT_W-1:0] sq_s1_slot = sq_s1_qop_q[QOP_SLOT_LSB+:SLOT_W];
  wire [   SRC_W-1:0] sq_s1_src = sq_s1_qop_q[PAY_SRC_LSB+:SRC_W];
  wire [ CLASS_W-1:0] sq_s1_class = sq_s1_qop_q[PAY_CLASS_LSB+:CLASS_W];
  wire                sq_s1_pw = sq_s1_valid_q && (sq_s1_kind == KIND_PWRITE);
  wire                sq_s1_fw = sq_s1_valid_q && (sq_s1_kind == KIND_FWRITE);
  wire                sq_s1_read = sq_s1_valid_q && (sq_s1_kind == KIND_READ);
  wire                sq_s1_scrub = sq_s1_valid_q && (sq_s1_kind == KIND_SCRUB);
  wire                sq_s1_int = sq_s1_amo && !sq_s1_fadd && !sq_s1_vec;
  wire                sq_s1_poison = ctx_poison[sq_s1_ctx_q];
  wire [STATUS_W-1:0] sq_s1_status = !sq_s1_poison ? ST_OKAY : cfg_ue_error ? ST_SLVERR : ST_POISON;

  // FP result merged into its own context's line
  wire                sq_fa3_write = sq_fa3_valid && sq_fa_write_q[FP_STAGES];
  wire [    FP_W-1:0] sq_fp_result;
  wire [  LINE_W-1:0] sq_fp_line;
  wire [  OPND_W-1:0] sq_fp_unused_old;
  wire [  STRB_W-1:0] sq_fp_unused_mask;

  snd_merge u_fp_merge (
      .line      (sq_line[sq_fa3_ctx]),
      .offset    (sq_fa_offset_q[FP_STAGES]),
      .size      (sq_fa_size_q[FP_STAGES]),
      .enable    (sq_fa3_write),
      .result    ({{(OPND_W - FP_W) {1'b0}}, sq_fp_result}),
      .write_sel (1'b0),
      .write_data({LINE_W{1'b0}}),
      .write_strb({STRB_W{1'b0}}),
      .old_value (sq_fp_unused_old),
      .lane_mask (sq_fp_unused_mask),
      .new_line  (sq_fp_line)
  );

  // The execute stage sees an FP result landing in its context this cycle
  wire              sq_s1_bypass = sq_fa3_valid && (sq_fa3_ctx == sq_s1_ctx_q);
  wire [LINE_W-1:0] sq_s1_view = sq_s1_bypass ? sq_fp_line : sq_line[sq_s1_ctx_q];
  wire [OPND_W-1:0] sq_old_value;
  wire [OPND_W-1:0] sq_alu_result;
  wire              sq_alu_write;
  wire [LINE_W-1:0] sq_s1_line;
  wire [STRB_W-1:0] sq_s1_unused_mask;
  wire              sq_s1_merge_write = (sq_s1_pw || sq_s1_fw) && !st_rd_cancel;
  wire              sq_s1_amo_write = sq_s1_int && sq_alu_write && !sq_s1_poison;
  wire [STRB_W-1:0] sq_s1_strb = sq_s1_fw ? {STRB_W{1'b1}} : st_rd_strb;

  snd_merge u_s1_merge (
      .line      (sq_s1_view),
      .offset    (sq_s1_offset),
      .size      (sq_s1_size),
      .enable    (sq_s1_merge_write || sq_s1_amo_write),
      .result    (sq_alu_result),
      .write_sel (sq_s1_pw || sq_s1_fw),
      .write_data(st_rd_data),
      .write_strb(sq_s1_strb),
      .old_value (sq_old_value),
      .lane_mask (sq_s1_unused_mask),
      .new_line  (sq_s1_line)
  );

  snd_amo_alu u_alu (
      .op       (sq_s1_op),
      .size     (sq_s1_size),
      .old_value(sq_old_value),
      .operand0 (sq_s1_opnd0),
      .operand1 (sq_s1_opnd1),
      .result   (sq_alu_result),
      .write    (sq_alu_write)
  );

  wire sq_s1_dirty = (sq_s1_merge_write && (sq_s1_fw || (st_rd_strb != {STRB_W{1'b0}}))) || sq_s1_amo_write ||
      (sq_s1_scrub && ctx_corrected[sq_s1_ctx_q]);

  generate
    for (c = 0; c < CONTEXTS; c = c + 1) begin : g_upd
      wire s1_here = sq_s1_valid_q && (sq_s1_ctx_q == c);
      wire fa_here = sq_fa3_valid && (sq_fa3_ctx == c);

      wire va_here = sq_va3_write && (sq_va3_ctx == c);
      wire va_soon = sq_va_valid_q[2] && (sq_va_ctx_q[2] == c) && sq_va_write_q[2];
      wire va_busy = (sq_va_valid_q[1] && (sq_va_ctx_q[1] == c)) ||
          (sq_va_valid_q[2] && (sq_va_ctx_q[2] == c) && !sq_va_write_q[2]) ||
          (sq_vec_out_valid && (sq_va3_ctx == c) && !sq_va3_write);

      // A vector op changes its line only as it leaves the adder
      wire s1_upd = s1_here && !sq_s1_vec;

      assign sq_upd_valid[c] = s1_upd || fa_here || va_here;
      assign sq_upd_line[c] = s1_upd ? sq_s1_line : va_here ? sq_vec_out_line : sq_fp_line;
      assign sq_upd_dirty[c] = (s1_upd && sq_s1_dirty) || (fa_here && sq_fa3_write) || va_here;
      assign sq_upd_clean[c] = s1_upd && sq_s1_fw && !st_rd_cancel;
      // An FP or vector result landing this cycle, or a vector result
      // landing in the next, does not hold the end back. The tracker grants
      // such an end only as a write-back, which the encoder reads no earlier
      // than the landing cycle, and the line counts as dirty now.
      assign sq_exec_busy[c] = s1_here || (sq_fa_valid_q[1] && (sq_fa_ctx_q[1] == c)) ||
          (sq_fa_valid_q[2] && (sq_fa_ctx_q[2] == c)) || (fa_here && !sq_fa3_write) || va_busy;
      assign ctx_land[c] = (fa_here && sq_fa3_write) || va_here || va_soon;

      // A vector result is shown as it lands, so that a write-back granted
      // a cycle ahead of it reads the new line
      assign ctx_data[c*LINE_W+:LINE_W] = va_here ? sq_vec_out_line : sq_line[c];
      assign ctx_dirty[c] = sq_dirty[c] || ctx_land[c];
    end
  endgenerate

  // Returns to the pool
  assign slot_free_valid  = sq_s1_valid_q;
  assign slot_free        = sq_s1_slot;
  assign store_free_valid = sq_s1_pw || sq_s1_fw || sq_s1_vec;
  assign store_free       = sq_s1_store;
  assign vec_retire       = sq_s1_vec;

  // Reads
  assign rob_valid        = sq_s1_read;
  assign rob_slot         = sq_s1_ref[ROB_W-1:0];
  assign rob_data         = sq_s1_view;
  assign rob_poison       = sq_s1_poison && !cfg_ue_error;
  assign rob_error        = sq_s1_poison && cfg_ue_error;

  // ==========================================================================
  // FP adds
  // ==========================================================================

  snd_fp_add #(
      .META_W(FP_META_W)
  ) u_fp_add (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (sq_s1_fadd),
      .in_double (sq_s1_size == SIZE_8),
      .in_a      (sq_old_value[FP_W-1:0]),
      .in_b      (sq_s1_opnd0[FP_W-1:0]),
      .in_meta   (sq_s1_ctx_q),
      .out_valid (sq_fp_out_valid),
      .out_result(sq_fp_result),
      .out_meta  (sq_fp_out_meta)
  );

  integer k;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sq_fa_valid_q <= {(FP_STAGES - 1) {1'b0}};
    end else begin
      sq_fa_valid_q <= {sq_fa_valid_q[FP_STAGES-2:1], sq_s1_fadd};
    end
  end

  always @(posedge clk) begin
    sq_fa_ctx_q[1]    <= sq_s1_ctx_q;
    sq_fa1_bytes_q    <= sq_s1_bytes_q;
    sq_fa_offset_q[1] <= sq_s1_offset;
    sq_fa_size_q[1]   <= sq_s1_size;
    sq_fa_write_q[1]  <= !sq_s1_poison;
    for (k = 2; k <= FP_STAGES; k = k + 1) begin
      if (k < FP_STAGES) begin
        sq_fa_ctx_q[k] <= sq_fa_ctx_q[k-1];
      end
      sq_fa_offset_q[k] <= sq_fa_offset_q[k-1];
      sq_fa_size_q[k]   <= sq_fa_size_q[k-1];
      sq_fa_write_q[k]  <= sq_fa_write_q[k-1];
    end
  end

  // ==========================================================================
  // Vector adds
  // ==========================================================================

  // A vector op right behind another on its line takes that result as it
  // leaves the adder, so dependent vector ops retire one every 3 cycles
  wire sq_vec_fwd = sq_va3_write && (sq_va3_ctx == sq_s1_ctx_q);
  wire [LINE_W-1:0] sq_vec_in_line = sq_vec_fwd ? sq_vec_out_line : sq_s1_view;

  snd_vec_fp_add #(
      .META_W(VEC_META_W)
  ) u_vec_add (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (sq_s1_vec),
      .in_bf16   (sq_s1_op == OP_VFADDBF16),
      .in_line   (sq_vec_in_line),
      .in_operand(sq_vec_operand),
      .in_meta   ({!sq_s1_poison, sq_s1_ctx_q}),
      .out_valid (sq_vec_out_valid),
      .out_line  (sq_vec_out_line),
      .out_meta  (sq_vec_out_meta)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sq_va_valid_q <= {(FP_STAGES - 1) {1'b0}};
    end else begin
      sq_va_valid_q <= {sq_va_valid_q[FP_STAGES-2:1], sq_s1_vec};
    end
  end

  always @(posedge clk) begin
    sq_va_ctx_q[1]   <= sq_s1_ctx_q;
    sq_va_write_q[1] <= !sq_s1_poison;
    for (k = 2; k < FP_STAGES; k = k + 1) begin
      sq_va_ctx_q[k]   <= sq_va_ctx_q[k-1];
      sq_va_write_q[k] <= sq_va_write_q[k-1];
    end
  end

  // ==========================================================================
  // Responses
  // ==========================================================================

  // Every atomic responds from the execute stage, an FP add too, because
  // its response is the old value. One push per cycle never leaves a backlog
  // behind a response while rsp_ready is high.
  // A vector op answers with data 0 and its status, in its execute stage
  // like every atomic.
  wire [OPND_W-1:0] sq_rsp_data = sq_s1_vec ? {OPND_W{1'b0}} : sq_old_value;
  wire [RSP_W-1:0] sq_rsp_in = {sq_s1_src, sq_s1_class, sq_s1_ref, sq_rsp_data, sq_s1_status};
  wire [RSP_W-1:0] sq_rsp_out;
  wire sq_rspq_ready_unused;

  snd_fifo #(
      .WIDTH(RSP_W),
      .DEPTH(RSPQ_DEPTH)
  ) u_rspq (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (sq_s1_amo),
      .in_ready (sq_rspq_ready_unused),
      .in_data  (sq_rsp_in),
      .out_valid(rsp_valid),
      .out_ready(rsp_ready),
      .out_data (sq_rsp_out),
      .count    (sq_rspq_count)
  );

  assign rsp_tag    = sq_rsp_out[RSP_TAG_LSB+:TAG_W];
  assign rsp_data   = sq_rsp_out[RSP_DATA_LSB+:OPND_W];
  assign rsp_status = sq_rsp_out[RSP_STATUS_LSB+:STATUS_W];
  assign rsp_src    = sq_rsp_out[RSP_SRC_LSB+:SRC_W];
  assign rsp_class  = sq_rsp_out[RSP_CLASS_LSB+:CLASS_W];

endmodule
