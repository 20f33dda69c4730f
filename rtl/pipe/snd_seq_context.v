// ============================================================================
// snd_seq_context.v : one working-line context of the replay sequencer
// ============================================================================

module snd_seq_context (
    clk,
    rst_n,
    cfg_strict,
    cfg_min_ops,
    cfg_yield_ops,
    ready_any,
    ld_valid,
    ld_entry,
    ld_line,
    ld_head,
    ld_len,
    ld_fetch,
    ld_fetch_head,
    ln_valid,
    ln_data,
    ln_poison,
    ln_dirty,
    ln_corrected,
    ln_hot,
    enq_valid,
    enq_fwd,
    enq_slot,
    enq_qop,
    fetch_grant,
    fetch_next,
    fetch_land,
    fetch_qop,
    issue_pop,
    exec_busy,
    upd_valid,
    upd_line,
    upd_dirty,
    upd_clean_poison,
    end_grant,
    end_action,
    enc_take,
    state,
    entry,
    line_addr,
    more,
    can_fwd,
    fetch_req,
    fetch_ptr,
    fetch_addr,
    unfetched,
    head_valid,
    head_qop,
    line_ready,
    end_req,
    strict,
    dirty,
    poison,
    corrected,
    hot,
    data
);

  `include "snd_params.vh"
  `include "snd_ops.vh"
  `include "snd_pipe.vh"

  input wire clk;
  input wire rst_n;
  input wire cfg_strict;
  input wire [RETAIN_OPS_W-1:0] cfg_min_ops;
  input wire [YIELD_W-1:0] cfg_yield_ops;
  input wire ready_any;

  // Load: entry and queue handed over by the tracker
  input wire ld_valid;
  input wire [ENTRY_W-1:0] ld_entry;
  input wire [SUB_LINE_W-1:0] ld_line;
  input wire [SLOT_W-1:0] ld_head;
  input wire [QLEN_W-1:0] ld_len;
  input wire ld_fetch;
  input wire [SLOT_W-1:0] ld_fetch_head;

  // Line arrival
  input wire ln_valid;
  input wire [LINE_W-1:0] ln_data;
  input wire ln_poison;
  input wire ln_dirty;
  input wire ln_corrected;
  input wire ln_hot;

  // Enqueue to this line
  input wire enq_valid;
  input wire enq_fwd;
  input wire [SLOT_W-1:0] enq_slot;
  input wire [QOP_W-1:0] enq_qop;

  // Queue walk
  input wire fetch_grant;
  input wire [SLOT_W-1:0] fetch_next;
  input wire fetch_land;
  input wire [QOP_W-1:0] fetch_qop;

  // Issue and working-line update
  input wire issue_pop;
  input wire exec_busy;
  input wire upd_valid;
  input wire [LINE_W-1:0] upd_line;
  input wire upd_dirty;
  input wire upd_clean_poison;

  // End
  input wire end_grant;
  input wire [END_W-1:0] end_action;
  input wire enc_take;

  // Status
  output wire [CTX_ST_W-1:0] state;
  output wire [ENTRY_W-1:0] entry;
  output wire [SUB_LINE_W-1:0] line_addr;
  output wire more;
  output wire can_fwd;
  output wire fetch_req;
  output wire [SLOT_W-1:0] fetch_ptr;
  output wire [SLOT_W-1:0] fetch_addr;
  output wire [QLEN_W-1:0] unfetched;
  output wire head_valid;
  output wire [QOP_W-1:0] head_qop;
  output wire line_ready;
  output wire end_req;
  output wire strict;
  output wire dirty;
  output wire poison;
  output wire corrected;
  output wire hot;
  output wire [LINE_W-1:0] data;

  localparam [TAKEN_W-1:0] TAKEN_MAX = {TAKEN_W{1'b1}};
  localparam [OPQ_CNT_W:0] OPQ_FULL = OPQ_DEPTH;
  localparam [RETAIN_OPS_W-1:0] OPS_MAX = {RETAIN_OPS_W{1'b1}};

  reg [CTX_ST_W-1:0] cx_state_q;
  reg [ENTRY_W-1:0] cx_entry_q;
  reg [SUB_LINE_W-1:0] cx_line_addr_q;
  reg [SLOT_W-1:0] cx_fetch_ptr_q;
  reg [QLEN_W-1:0] cx_unfetched_q;
  reg [TAKEN_W-1:0] cx_taken_q;
  reg cx_yield_q;
  reg cx_strict_q;
  reg cx_dirty_q;
  reg cx_poison_q;
  reg cx_corrected_q;
  reg [LINE_W-1:0] cx_line_q;

  wire cx_active = (cx_state_q == CTX_WAIT) || (cx_state_q == CTX_RUN);

  // ==========================================================================
  // Turn limits
  // ==========================================================================

  // Strict mode takes one op per fill. In folding mode a context yields once
  // it has taken YIELD_OPS ops while another line waits for a context. The
  // register value is compared in every cycle, so a turn already past a
  // lowered value stops taking ops at once. A count of zero is never at the
  // limit, which makes a YIELD_OPS of 0 act as 1.
  wire cx_taken_any = (cx_taken_q != {TAKEN_W{1'b0}});
  wire cx_at_limit = cx_taken_any && (cx_taken_q >= cfg_yield_ops);
  wire cx_stop = cx_yield_q || (cx_strict_q && cx_taken_any) || (cx_at_limit && ready_any);

  // ==========================================================================
  // Op queue of fetched and forwarded ops
  // ==========================================================================

  reg [QOP_W-1:0] cx_opq_q[0:OPQ_DEPTH-1];
  reg [OPQ_CNT_W-1:0] cx_opq_cnt_q;
  wire cx_push = (enq_valid && enq_fwd) || fetch_land;
  wire [QOP_W-1:0] cx_push_qop = fetch_land ? fetch_qop : enq_qop;
  wire [OPQ_CNT_W-1:0] cx_opq_keep = cx_opq_cnt_q - {{(OPQ_CNT_W - 1) {1'b0}}, issue_pop};

  integer q;
  always @(posedge clk) begin
    for (q = 0; q < OPQ_DEPTH; q = q + 1) begin
      if (issue_pop && (q < OPQ_DEPTH - 1)) begin
        cx_opq_q[q] <= cx_opq_q[q+1];
      end
      if (cx_push && (cx_opq_keep == q[OPQ_CNT_W-1:0])) begin
        cx_opq_q[q] <= cx_push_qop;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cx_opq_cnt_q <= {OPQ_CNT_W{1'b0}};
    end else begin
      cx_opq_cnt_q <= cx_opq_keep + {{(OPQ_CNT_W - 1) {1'b0}}, cx_push};
    end
  end

  assign head_valid = (cx_opq_cnt_q != {OPQ_CNT_W{1'b0}});
  assign head_qop   = cx_opq_q[0];

  // ==========================================================================
  // Queue walk and enqueue
  // ==========================================================================

  // A load and an enqueue can meet in one cycle, so the enqueue applies to
  // the queue being loaded. The count is stepped from the loaded length and
  // from the register in parallel, and the load, enqueue and fetch only
  // select, because they are decided late in the cycle.
  wire cx_link = enq_valid && !enq_fwd;
  wire cx_up = cx_link && !fetch_grant;
  wire cx_down = fetch_grant && !cx_link;

  wire [QLEN_W-1:0] cx_ld_up = ld_len + 1'b1;
  wire [QLEN_W-1:0] cx_ld_down = ld_len - 1'b1;
  wire [QLEN_W-1:0] cx_q_up = cx_unfetched_q + 1'b1;
  wire [QLEN_W-1:0] cx_q_down = cx_unfetched_q - 1'b1;
  wire cx_ld_empty = (ld_len == {QLEN_W{1'b0}});
  wire cx_q_empty = (cx_unfetched_q == {QLEN_W{1'b0}});

  reg [SLOT_W-1:0] cx_ptr_next;
  reg [QLEN_W-1:0] cx_cnt_next;

  always @(*) begin
    if (cx_up) begin
      cx_cnt_next = ld_valid ? cx_ld_up : cx_q_up;
    end else if (cx_down) begin
      cx_cnt_next = ld_valid ? cx_ld_down : cx_q_down;
    end else begin
      cx_cnt_next = ld_valid ? ld_len : cx_unfetched_q;
    end

    if (cx_link && (ld_valid ? cx_ld_empty : cx_q_empty)) begin
      cx_ptr_next = enq_slot;
    end else if (fetch_grant) begin
      cx_ptr_next = fetch_next;
    end else begin
      cx_ptr_next = ld_valid ? ld_head : cx_fetch_ptr_q;
    end
  end

  wire cx_take = fetch_grant || (enq_valid && enq_fwd);

  assign more      = (cx_unfetched_q != {QLEN_W{1'b0}});
  assign fetch_ptr = cx_fetch_ptr_q;
  assign unfetched = cx_unfetched_q;

  // A fetch lands in the cycle after its grant, so one in flight counts
  // against the queue room, and a forward waits for it to land. A READY line
  // fetches in the cycle of its load, because its line arrives from its
  // buffer in the next cycle and would otherwise wait for its head. A context
  // is loaded only when it is neither WAIT nor RUN, so the two requests never
  // meet.
  wire [OPQ_CNT_W:0] cx_opq_held = {1'b0, cx_opq_cnt_q} + {{OPQ_CNT_W{1'b0}}, fetch_land};
  assign fetch_req  = ld_fetch || (cx_active && more && !cx_stop && (cx_opq_held < OPQ_FULL));
  assign fetch_addr = ld_fetch ? ld_fetch_head : cx_fetch_ptr_q;
  assign can_fwd    = cx_active && !more && !cx_stop && !fetch_land && ({1'b0, cx_opq_cnt_q} != OPQ_FULL);

  // ==========================================================================
  // Context state
  // ==========================================================================

  wire cx_drained = (cx_state_q == CTX_RUN) && !head_valid && !fetch_land && !exec_busy && (!more || cx_stop);
  assign end_req = cx_drained;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cx_state_q     <= CTX_FREE;
      cx_unfetched_q <= {QLEN_W{1'b0}};
      cx_taken_q     <= {TAKEN_W{1'b0}};
      cx_yield_q     <= 1'b0;
      cx_strict_q    <= 1'b0;
      cx_dirty_q     <= 1'b0;
      cx_poison_q    <= 1'b0;
      cx_corrected_q <= 1'b0;
    end else begin
      cx_unfetched_q <= cx_cnt_next;

      if (ld_valid) begin
        cx_state_q  <= ln_valid ? CTX_RUN : CTX_WAIT;
        cx_taken_q  <= {{(TAKEN_W - 1) {1'b0}}, cx_take};
        cx_yield_q  <= 1'b0;
        cx_strict_q <= cfg_strict;
      end else begin
        if (cx_take && (cx_taken_q != TAKEN_MAX)) begin
          cx_taken_q <= cx_taken_q + 1'b1;
        end
        if (cx_active && cx_at_limit && ready_any) begin
          cx_yield_q <= 1'b1;
        end
        if ((cx_state_q == CTX_WAIT) && ln_valid) begin
          cx_state_q <= CTX_RUN;
        end
        if (end_grant) begin
          cx_state_q <= (end_action == END_WB) ? CTX_WB : CTX_FREE;
        end
        if (enc_take) begin
          cx_state_q <= CTX_FREE;
        end
      end

      if (ln_valid) begin
        cx_dirty_q     <= ln_dirty;
        cx_poison_q    <= ln_poison;
        cx_corrected_q <= ln_corrected;
      end else if (upd_valid) begin
        cx_dirty_q <= cx_dirty_q || upd_dirty;
        if (upd_clean_poison) begin
          cx_poison_q <= 1'b0;
        end
      end
    end
  end

  always @(posedge clk) begin
    cx_fetch_ptr_q <= cx_ptr_next;
    if (ld_valid) begin
      cx_entry_q     <= ld_entry;
      cx_line_addr_q <= ld_line;
    end
    if (ln_valid) begin
      cx_line_q <= ln_data;
    end else if (upd_valid) begin
      cx_line_q <= upd_line;
    end
  end

  // ==========================================================================
  // Hot residency
  // ==========================================================================

  // Ops other than scrubs issued in this turn, saturating. The turn makes
  // the residency hot once they reach MIN_OPS, or when it yields with ops of
  // its line still queued, so that a YIELD_OPS below MIN_OPS does not keep a
  // contended line cold. A strict end is not a yield. A turn that issued
  // nothing is the write-back of a corrected lone read and is never hot. The
  // flag is registered, and an end comes at least two cycles after the last
  // issue, so the end always sees every op of the turn.
  wire [KIND_W-1:0] cx_head_kind = head_qop[PAY_KIND_LSB+:KIND_W];
  wire cx_count_op = issue_pop && (cx_head_kind != KIND_SCRUB);

  reg [RETAIN_OPS_W-1:0] cx_ops_q;
  reg cx_issued_q;
  reg cx_hot_q;

  wire cx_turn_hot = cx_issued_q && (cx_ops_q >= cfg_min_ops);
  wire cx_yield_hot = cx_active && cx_issued_q && cx_yield_q && !cx_strict_q && more;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cx_ops_q    <= {RETAIN_OPS_W{1'b0}};
      cx_issued_q <= 1'b0;
      cx_hot_q    <= 1'b0;
    end else if (ld_valid) begin
      cx_ops_q    <= {RETAIN_OPS_W{1'b0}};
      cx_issued_q <= 1'b0;
      cx_hot_q    <= ln_valid && ln_hot;
    end else begin
      if (cx_count_op && (cx_ops_q != OPS_MAX)) begin
        cx_ops_q <= cx_ops_q + 1'b1;
      end
      if (issue_pop) begin
        cx_issued_q <= 1'b1;
      end
      cx_hot_q <= cx_hot_q || (ln_valid && ln_hot) || cx_turn_hot || cx_yield_hot;
    end
  end

  assign state      = cx_state_q;
  assign entry      = cx_entry_q;
  assign line_addr  = cx_line_addr_q;
  assign line_ready = (cx_state_q == CTX_RUN) || ((cx_state_q == CTX_WAIT) && ln_valid);
  assign strict     = cx_strict_q;
  assign dirty      = cx_dirty_q;
  assign poison     = cx_poison_q;
  assign corrected  = cx_corrected_q;
  assign hot        = cx_hot_q;
  assign data       = cx_line_q;

endmodule
