// ============================================================================
// snd_entry_table_formal.sv : formal wrapper of the entry and write tables
// ============================================================================

module snd_entry_table_formal (
    clk,
    rst_n,
    req_valid,
    req_line,
    fill_id,
    entry_s2,
    served_id,
    dec_valid,
    dec_entry,
    wb_entry,
    acc_go,
    acc_entry,
    acc_wp,
    acc_read,
    acc_fwrite,
    acc_patrol,
    acc_enq,
    acc_pre,
    acc_load,
    acc_ctx,
    acc_buf,
    acc_rob,
    acc_slot,
    fill_load,
    fill_ctx,
    to_ctx_s3,
    lone_load,
    lone_ctx,
    lone_save,
    lone_buf,
    lone_want,
    dirty_s3,
    ready_load,
    ready_ctx,
    end_valid,
    end_entry,
    end_state,
    end_len,
    end_head,
    end_save,
    end_buf,
    wb_go,
    done_valid,
    done_id,
    reread_go,
    reread_buf,
    rd_ready,
    a_want,
    a_take,
    a_line
);

  `include "snd_params.vh"
  `include "snd_ops.vh"
  `include "snd_pipe.vh"

  input logic clk;
  input logic rst_n;
  input logic req_valid;
  input logic [SUB_LINE_W-1:0] req_line;
  input logic [ENTRY_W-1:0] fill_id;
  input logic [ENTRY_W-1:0] entry_s2;
  input logic [ENTRY_W-1:0] served_id;
  input logic dec_valid;
  input logic [ENTRY_W-1:0] dec_entry;
  input logic [ENTRY_W-1:0] wb_entry;
  input logic acc_go;
  input logic [ENTRY_W-1:0] acc_entry;
  input logic acc_wp;
  input logic acc_read;
  input logic acc_fwrite;
  input logic acc_patrol;
  input logic acc_enq;
  input logic acc_pre;
  input logic acc_load;
  input logic [CTX_W-1:0] acc_ctx;
  input logic [BUF_W-1:0] acc_buf;
  input logic [ROB_W-1:0] acc_rob;
  input logic [SLOT_W-1:0] acc_slot;
  input logic fill_load;
  input logic [CTX_W-1:0] fill_ctx;
  input logic to_ctx_s3;
  input logic lone_load;
  input logic [CTX_W-1:0] lone_ctx;
  input logic lone_save;
  input logic [BUF_W-1:0] lone_buf;
  input logic lone_want;
  input logic dirty_s3;
  input logic ready_load;
  input logic [CTX_W-1:0] ready_ctx;
  input logic end_valid;
  input logic [ENTRY_W-1:0] end_entry;
  input logic [ENT_ST_W-1:0] end_state;
  input logic [QLEN_W-1:0] end_len;
  input logic [SLOT_W-1:0] end_head;
  input logic end_save;
  input logic [BUF_W-1:0] end_buf;
  input logic wb_go;
  input logic done_valid;
  input logic [WP_W-1:0] done_id;
  input logic reread_go;
  input logic [BUF_W-1:0] reread_buf;
  input logic rd_ready;
  input logic a_want;
  input logic a_take;
  input logic [SUB_LINE_W-1:0] a_line;

  logic hit;
  logic [ENTRY_W-1:0] hit_entry;
  logic [ENT_ST_W-1:0] hit_state;
  logic hit_lone;
  logic [BUF_W-1:0] hit_buf;
  logic [QLEN_W-1:0] hit_len;
  logic [CTX_W-1:0] hit_ctx;
  logic [SLOT_W-1:0] hit_head;
  logic [SLOT_W-1:0] hit_tail;
  logic [ROB_W-1:0] hit_rob;
  logic hit_done;
  logic hit_fill;
  logic hit_dec;
  logic wp_hit_done;
  logic free_any;
  logic [ENTRY_W-1:0] free_entry;
  logic low_entries;
  logic ready_any;
  logic ready_valid;
  logic [ENTRY_W-1:0] ready_entry;
  logic [SUB_LINE_W-1:0] ready_line;
  logic [BUF_W-1:0] ready_buf;
  logic [SLOT_W-1:0] ready_head;
  logic [QLEN_W-1:0] ready_len;
  logic reread_want;
  logic [ENTRY_W-1:0] reread_id;
  logic lone_s0;
  logic has_buf_s0;
  logic [BUF_W-1:0] buf_s0;
  logic [SUB_LINE_W-1:0] line_s0;
  logic [SLOT_W-1:0] head_s0;
  logic [QLEN_W-1:0] len_s0;
  logic lone_s2;
  logic [ROB_W-1:0] rob_served;
  logic lone_s3;
  logic [BUF_W-1:0] buf_s3;
  logic empty_s3;
  logic [SUB_LINE_W-1:0] line_s3;
  logic [ROB_W-1:0] rob_s3;
  logic patrol_s3;
  logic [SUB_LINE_W-1:0] wb_line;
  logic rd_valid;
  logic [SUB_LINE_W-1:0] rd_line;
  logic [ENTRY_W-1:0] rd_id;
  logic rd_patrol;
  logic rd_held;
  logic wp_hit;
  logic [WP_W-1:0] wp_hit_index;
  logic wp_a_ready;
  logic [WP_W-1:0] wp_a_index;
  logic wp_b_ready;
  logic [WP_W-1:0] wp_b_index;
  logic [WP_SLOTS-1:0] wp_busy;

  snd_entry_table u_table (
      .clk         (clk),
      .rst_n       (rst_n),
      .req_valid   (req_valid),
      .req_line    (req_line),
      .hit         (hit),
      .hit_entry   (hit_entry),
      .hit_state   (hit_state),
      .hit_lone    (hit_lone),
      .hit_buf     (hit_buf),
      .hit_len     (hit_len),
      .hit_ctx     (hit_ctx),
      .hit_head    (hit_head),
      .hit_tail    (hit_tail),
      .hit_rob     (hit_rob),
      .hit_done    (hit_done),
      .hit_fill    (hit_fill),
      .hit_dec     (hit_dec),
      .free_any    (free_any),
      .free_entry  (free_entry),
      .low_entries (low_entries),
      .ready_any   (ready_any),
      .ready_valid (ready_valid),
      .ready_entry (ready_entry),
      .ready_line  (ready_line),
      .ready_buf   (ready_buf),
      .ready_head  (ready_head),
      .ready_len   (ready_len),
      .reread_want (reread_want),
      .reread_id   (reread_id),
      .fill_id     (fill_id),
      .lone_s0     (lone_s0),
      .has_buf_s0  (has_buf_s0),
      .buf_s0      (buf_s0),
      .line_s0     (line_s0),
      .head_s0     (head_s0),
      .len_s0      (len_s0),
      .entry_s2    (entry_s2),
      .lone_s2     (lone_s2),
      .served_id   (served_id),
      .rob_served  (rob_served),
      .dec_valid   (dec_valid),
      .dec_entry   (dec_entry),
      .lone_s3     (lone_s3),
      .buf_s3      (buf_s3),
      .empty_s3    (empty_s3),
      .line_s3     (line_s3),
      .rob_s3      (rob_s3),
      .patrol_s3   (patrol_s3),
      .wb_entry    (wb_entry),
      .wb_line     (wb_line),
      .acc_go      (acc_go),
      .acc_entry   (acc_entry),
      .acc_wp      (acc_wp),
      .acc_read    (acc_read),
      .acc_fwrite  (acc_fwrite),
      .acc_patrol  (acc_patrol),
      .acc_enq     (acc_enq),
      .acc_pre     (acc_pre),
      .acc_load    (acc_load),
      .acc_ctx     (acc_ctx),
      .acc_buf     (acc_buf),
      .acc_rob     (acc_rob),
      .acc_slot    (acc_slot),
      .acc_wp_slot (wp_hit_index),
      .fill_load   (fill_load),
      .fill_ctx    (fill_ctx),
      .to_ctx_s3   (to_ctx_s3),
      .lone_load   (lone_load),
      .lone_ctx    (lone_ctx),
      .lone_save   (lone_save),
      .lone_buf    (lone_buf),
      .lone_want   (lone_want),
      .dirty_s3    (dirty_s3),
      .ready_load  (ready_load),
      .ready_ctx   (ready_ctx),
      .end_valid   (end_valid),
      .end_entry   (end_entry),
      .end_state   (end_state),
      .end_len     (end_len),
      .end_head    (end_head),
      .end_save    (end_save),
      .end_buf     (end_buf),
      .end_wp_slot (wp_a_index),
      .wb_go       (wb_go),
      .done_valid  (done_valid),
      .done_id     (done_id),
      .reread_go   (reread_go),
      .reread_buf  (reread_buf),
      .rd_valid    (rd_valid),
      .rd_line     (rd_line),
      .rd_id       (rd_id),
      .rd_patrol   (rd_patrol),
      .rd_held     (rd_held),
      .rd_ready    (rd_ready)
  );

  snd_wr_pending u_wr_pending (
      .clk        (clk),
      .rst_n      (rst_n),
      .req_line   (req_line),
      .hit        (wp_hit),
      .hit_index  (wp_hit_index),
      .hit_done   (wp_hit_done),
      .a_want     (a_want),
      .a_ready    (wp_a_ready),
      .a_index    (wp_a_index),
      .a_take     (a_take),
      .a_line     (a_line),
      .b_ready    (wp_b_ready),
      .b_index    (wp_b_index),
      .b_take     (wb_go),
      .b_line     (wb_line),
      .done_valid (done_valid),
      .done_id    (done_id),
      .busy       (wp_busy)
  );

  // --------------------------------------------------------------------------
  // Start in reset
  // --------------------------------------------------------------------------

  logic first_q = 1'b1;

  always @(posedge clk) first_q <= 1'b0;

  always @(*) begin
    if (first_q) assume (!rst_n);
  end

  // --------------------------------------------------------------------------
  // Entry and slot views
  // --------------------------------------------------------------------------

  wire [ENT_ST_W-1:0] acc_state = u_table.ent_state_q[acc_entry];
  wire [ENT_ST_W-1:0] fill_state = u_table.ent_state_q[fill_id];
  wire [ENT_ST_W-1:0] dec_state = u_table.ent_state_q[dec_entry];
  wire [ENT_ST_W-1:0] ready_state = u_table.ent_state_q[ready_entry];
  wire [ENT_ST_W-1:0] reread_state = u_table.ent_state_q[reread_id];
  wire [ENT_ST_W-1:0] wb_state = u_table.ent_state_q[wb_entry];
  wire [ENT_ST_W-1:0] end_old_state = u_table.ent_state_q[end_entry];

  // --------------------------------------------------------------------------
  // Obligations of the accept, fill, context and write-back decisions
  // --------------------------------------------------------------------------

  // A new line takes a free entry and waits for a write of its line in
  // flight, unless that write completes in the same cycle, which the accept
  // decision holds off as a collision. A request for a held line joins its
  // entry, a buffer is added only to a lone read in FILL, and a context starts
  // at the accept only for a queued op on a line in a buffer.
  always @(*) begin
    if (rst_n && acc_go && !hit) begin
      assume (acc_state == ENT_FREE);
      assume (acc_wp == wp_hit);
      assume (!(wp_hit && done_valid && (done_id == wp_hit_index)));
    end
    if (rst_n && acc_go && hit) assume (acc_entry == hit_entry);
    if (rst_n && acc_go && hit && acc_pre) assume ((hit_state == ENT_FILL) && hit_lone);
    if (rst_n && acc_load) assume (acc_go && acc_enq && hit && ((hit_state == ENT_READY) || (hit_state == ENT_IDLE)));
  end

  // Every other event names an entry in the state that the event leaves, a
  // READY load takes the candidate, and a fill arrives only after its read
  // command was sent. A fill that took no context leaves the decoder for an
  // entry still in FILL. A held line's read is served by the scheduler
  // interface and never returns from the scheduler, so it takes no context
  // at the decoder input. That the candidate is READY is proved below.
  always @(*) begin
    if (rst_n && fill_load) begin
      assume ((fill_state == ENT_FILL) && !u_table.ent_rd_pend_q[fill_id] && !u_table.ent_held_q[fill_id]);
    end
    if (rst_n && dec_valid) begin
      assume ((dec_state == ENT_FILL) || (dec_state == ENT_RUN));
      assume (!u_table.ent_rd_pend_q[dec_entry]);
      assume (to_ctx_s3 || (dec_state == ENT_FILL));
    end
    if (rst_n && ready_load) assume (ready_valid);
    if (rst_n && reread_go) assume (reread_state == ENT_REREAD);
    if (rst_n && wb_go) assume ((wb_state == ENT_IDLE) && wp_b_ready);
    if (rst_n && end_valid) assume (end_old_state == ENT_RUN);
  end

  // A context that ends dirty hands its line to the write-pending table and
  // leaves its entry in WB_WAIT, or frees it when no op waits. A completion
  // names a busy slot.
  always @(*) begin
    if (rst_n && end_valid && (end_state == ENT_WB_WAIT)) assume (a_take);
    if (rst_n && a_take) assume (end_valid && ((end_state == ENT_WB_WAIT) || (end_state == ENT_FREE)));
    if (rst_n && a_take) assume (a_want && wp_a_ready && (a_line == u_table.ent_line_q[end_entry]));
    if (rst_n && done_valid) assume (wp_busy[done_id]);
  end

  // --------------------------------------------------------------------------
  // Two entries and a write slot of any value, fixed over the trace
  // --------------------------------------------------------------------------

  logic [ENTRY_W-1:0] entry_i;
  logic [ENTRY_W-1:0] entry_j;
  logic [WP_W-1:0] slot_k;

  always @(posedge clk) begin
    entry_i <= entry_i;
    entry_j <= entry_j;
    slot_k  <= slot_k;
  end

  wire [ENT_ST_W-1:0] state_i = u_table.ent_state_q[entry_i];
  wire [ENT_ST_W-1:0] state_j = u_table.ent_state_q[entry_j];
  wire [SUB_LINE_W-1:0] line_i = u_table.ent_line_q[entry_i];
  wire [SUB_LINE_W-1:0] line_j = u_table.ent_line_q[entry_j];
  wire [SUB_LINE_W-1:0] line_k = u_wr_pending.wp_line_q[slot_k];
  wire held_i = (state_i != ENT_FREE);
  wire held_j = (state_j != ENT_FREE);
  wire busy_k = wp_busy[slot_k];
  wire [WP_W-1:0] wait_slot_i = u_table.ent_wp_q[entry_i];
  wire [ENT_ST_W-1:0] rd_state = u_table.ent_state_q[rd_id];
  wire [SUB_LINE_W-1:0] rd_entry_line = u_table.ent_line_q[rd_id];
  wire rd_entry_patrol = u_table.ent_patrol_q[rd_id];
  wire rd_entry_held = u_table.ent_held_q[rd_id];
  wire line_held_i = u_table.ent_held_q[entry_i];
  wire lone_i = u_table.ent_lone_q[entry_i];
  wire rd_entry_pending = u_table.ent_rd_pend_q[rd_id];
  wire rd_any_pending = (u_table.ent_rd_pend_q != {ENTRIES{1'b0}});

  // READY loads of other entries while entry i waits in READY
  logic [ENT_CNT_W-1:0] ready_wait_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_wait_q <= '0;
    end else if (state_i != ENT_READY) begin
      ready_wait_q <= '0;
    end else if (ready_load && (ready_entry != entry_i) && (ready_wait_q != '1)) begin
      ready_wait_q <= ready_wait_q + 1'b1;
    end
  end

  // The candidate of the previous cycle, and whether a load took it
  wire ready_used = ready_valid && (ready_load || (acc_load && (hit_entry == ready_entry)));
  logic ready_kept_q;
  logic [ENTRY_W-1:0] ready_entry_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_kept_q  <= 1'b0;
      ready_entry_q <= '0;
    end else begin
      ready_kept_q  <= ready_valid && !ready_used;
      ready_entry_q <= ready_entry;
    end
  end

  // --------------------------------------------------------------------------
  // Properties
  // --------------------------------------------------------------------------

  // One entry a line
  f_et_unique : assert property (@(posedge clk) !rst_n || (entry_i == entry_j) || !held_i || !held_j ||
      (line_i != line_j));

  // An entry whose line has a write in flight waits in WB_WAIT on that write
  f_et_wait : assert property (@(posedge clk) !rst_n || !held_i || !busy_k || (line_i != line_k) ||
      ((state_i == ENT_WB_WAIT) && (wait_slot_i == slot_k)));

  // No read of a line while its write is in flight, so one DRAM operation
  // a line
  f_et_one_op : assert property (@(posedge clk) !rst_n || (state_i != ENT_FILL) || !busy_k || (line_i != line_k));

  // Collisions found from the hit vectors
  f_et_hit_fill : assert property (@(posedge clk) !rst_n || (hit_fill == (hit && (fill_id == hit_entry))));
  f_et_hit_dec : assert property (@(posedge clk) !rst_n || (hit_dec == (hit && dec_valid && (dec_entry == hit_entry))));

  // The READY candidate is READY and is kept until a load takes it, and a
  // READY entry is loaded within ENTRIES READY loads
  f_et_ready_candidate : assert property (@(posedge clk) !rst_n || !ready_valid || (ready_state == ENT_READY));
  f_et_ready_hold : assert property (@(posedge clk) !rst_n || !ready_kept_q || (ready_valid &&
      (ready_entry == ready_entry_q)));
  f_et_ready_turn : assert property (@(posedge clk) !rst_n || ready_wait_q <= ENT_CNT_W'(ENTRIES - 1));

  // A read command names an entry in FILL
  f_et_read_fill : assert property (@(posedge clk) !rst_n || !rd_valid || (rd_state == ENT_FILL));

  // The read command, registered a cycle ahead, still names a pending read
  // with its entry's line and patrol flag, and is offered whenever a read is
  // pending
  f_et_read_wanted : assert property (@(posedge clk) !rst_n || !rd_valid || (rd_entry_pending &&
      (rd_line == rd_entry_line) && (rd_patrol == rd_entry_patrol)));
  f_et_read_offered : assert property (@(posedge clk) !rst_n || (rd_valid == rd_any_pending));

  // A line held in its reorder slot belongs to an entry in REREAD or FILL
  // that is not lone, and its read command carries the held flag, so the
  // scheduler interface serves it without a DRAM read
  f_et_held_state : assert property (@(posedge clk) !rst_n || !line_held_i || (((state_i == ENT_REREAD) ||
      (state_i == ENT_FILL)) && !lone_i));
  f_et_held_read : assert property (@(posedge clk) !rst_n || !rd_valid || (rd_held == rd_entry_held));

endmodule
