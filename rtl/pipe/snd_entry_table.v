// ============================================================================
// snd_entry_table.v : tracker entries, line CAM and entry pickers
// ============================================================================

module snd_entry_table (
    clk,
    rst_n,
    req_valid,
    req_line,
    hit,
    hit_entry,
    hit_state,
    hit_lone,
    hit_buf,
    hit_len,
    hit_ctx,
    hit_head,
    hit_tail,
    hit_rob,
    hit_done,
    hit_fill,
    hit_dec,
    free_any,
    free_entry,
    low_entries,
    ready_any,
    ready_valid,
    ready_entry,
    ready_line,
    ready_buf,
    ready_head,
    ready_len,
    reread_want,
    reread_id,
    fill_id,
    lone_s0,
    has_buf_s0,
    buf_s0,
    line_s0,
    head_s0,
    len_s0,
    patrol_s0,
    entry_s2,
    lone_s2,
    served_id,
    rob_served,
    dec_valid,
    dec_entry,
    lone_s3,
    buf_s3,
    empty_s3,
    line_s3,
    rob_s3,
    patrol_s3,
    wb_entry,
    wb_line,
    acc_go,
    acc_entry,
    acc_amo,
    acc_class,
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
    acc_wp_slot,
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
    end_wp_slot,
    wb_go,
    done_valid,
    done_id,
    reread_go,
    reread_buf,
    rd_valid,
    rd_line,
    rd_id,
    rd_patrol,
    rd_held,
    rd_ready,
    class_count
);

  `include "snd_params.vh"
  `include "snd_ops.vh"
  `include "snd_pipe.vh"

  input wire clk;
  input wire rst_n;

  // Lookup of the presented request
  input wire req_valid;
  input wire [SUB_LINE_W-1:0] req_line;
  output wire hit;
  output reg [ENTRY_W-1:0] hit_entry;
  output reg [ENT_ST_W-1:0] hit_state;
  output reg hit_lone;
  output reg [BUF_W-1:0] hit_buf;
  output reg [QLEN_W-1:0] hit_len;
  output reg [CTX_W-1:0] hit_ctx;
  output reg [SLOT_W-1:0] hit_head;
  output reg [SLOT_W-1:0] hit_tail;
  output reg [ROB_W-1:0] hit_rob;
  output wire hit_done;
  output wire hit_fill;
  output wire hit_dec;

  // Free entries
  output wire free_any;
  output wire [ENTRY_W-1:0] free_entry;
  output reg low_entries;

  // READY candidate, picked last cycle
  output wire ready_any;
  output reg ready_valid;
  output reg [ENTRY_W-1:0] ready_entry;
  output reg [SUB_LINE_W-1:0] ready_line;
  output reg [BUF_W-1:0] ready_buf;
  output reg [SLOT_W-1:0] ready_head;
  output wire [QLEN_W-1:0] ready_len;

  // REREAD candidate, picked last cycle
  output wire reread_want;
  output reg [ENTRY_W-1:0] reread_id;

  // Fill entering the decoder
  input wire [ENTRY_W-1:0] fill_id;
  output wire lone_s0;
  output wire has_buf_s0;
  output wire [BUF_W-1:0] buf_s0;
  output wire [SUB_LINE_W-1:0] line_s0;
  output wire [SLOT_W-1:0] head_s0;
  output wire [QLEN_W-1:0] len_s0;
  output wire patrol_s0;

  // Fill one cycle ahead of the decoder output
  input wire [ENTRY_W-1:0] entry_s2;
  output wire lone_s2;

  // Served codeword entering the decoder
  input wire [ENTRY_W-1:0] served_id;
  output wire [ROB_W-1:0] rob_served;

  // Fill leaving the decoder
  input wire dec_valid;
  input wire [ENTRY_W-1:0] dec_entry;
  output wire lone_s3;
  output wire [BUF_W-1:0] buf_s3;
  output wire empty_s3;
  output wire [SUB_LINE_W-1:0] line_s3;
  output wire [ROB_W-1:0] rob_s3;
  output wire patrol_s3;

  // IDLE write-back candidate
  input wire [ENTRY_W-1:0] wb_entry;
  output wire [SUB_LINE_W-1:0] wb_line;

  // Accept and the lone-read join
  input wire acc_go;
  input wire [ENTRY_W-1:0] acc_entry;
  input wire acc_amo;
  input wire [CLASS_W-1:0] acc_class;
  input wire acc_wp;
  input wire acc_read;
  input wire acc_fwrite;
  input wire acc_patrol;
  input wire acc_enq;
  input wire acc_pre;
  input wire acc_load;
  input wire [CTX_W-1:0] acc_ctx;
  input wire [BUF_W-1:0] acc_buf;
  input wire [ROB_W-1:0] acc_rob;
  input wire [SLOT_W-1:0] acc_slot;
  input wire [WP_W-1:0] acc_wp_slot;

  // Fill events
  input wire fill_load;
  input wire [CTX_W-1:0] fill_ctx;
  input wire to_ctx_s3;
  input wire lone_load;
  input wire [CTX_W-1:0] lone_ctx;
  input wire lone_save;
  input wire [BUF_W-1:0] lone_buf;
  input wire lone_want;
  input wire dirty_s3;

  // READY load
  input wire ready_load;
  input wire [CTX_W-1:0] ready_ctx;

  // Context end
  input wire end_valid;
  input wire [ENTRY_W-1:0] end_entry;
  input wire [ENT_ST_W-1:0] end_state;
  input wire [QLEN_W-1:0] end_len;
  input wire [SLOT_W-1:0] end_head;
  input wire end_save;
  input wire [BUF_W-1:0] end_buf;
  input wire [WP_W-1:0] end_wp_slot;

  // IDLE write-back, write completion and re-read
  input wire wb_go;
  input wire done_valid;
  input wire [WP_W-1:0] done_id;
  input wire reread_go;
  input wire [BUF_W-1:0] reread_buf;

  // Read command, picked last cycle
  output reg rd_valid;
  output reg [SUB_LINE_W-1:0] rd_line;
  output reg [ENTRY_W-1:0] rd_id;
  output reg rd_patrol;
  output reg rd_held;
  input wire rd_ready;

  // Entries held by the atomics of each class
  output wire [CLASSES*ENT_CNT_W-1:0] class_count;

  localparam [ENT_CNT_W-1:0] LOW_ENTRIES = BUF_LOW_MARK;

  // Lowest set index of an entry vector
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
  reg     [      WP_W-1:0] ent_wp_q      [0:ENTRIES-1];
  reg     [   ENTRIES-1:0] ent_has_buf_q;
  reg     [   ENTRIES-1:0] ent_lone_q;
  reg     [   ENTRIES-1:0] ent_patrol_q;
  reg     [   ENTRIES-1:0] ent_rd_pend_q;
  reg     [   ENTRIES-1:0] ent_held_q;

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

  assign ready_any  = (ent_ready_v != {ENTRIES{1'b0}});
  assign free_any   = (ent_free_v != {ENTRIES{1'b0}});
  assign free_entry = first_entry(ent_free_v);

  // Dirty lines are written back at once while entries run short too, so
  // that lines waiting out WB_DELAY do not hold off new misses. The count
  // is registered, a watermark one cycle late is harmless.
  reg [ENT_CNT_W-1:0] et_free_cnt;

  always @(*) begin
    et_free_cnt = {ENT_CNT_W{1'b0}};
    for (v = 0; v < ENTRIES; v = v + 1) begin
      et_free_cnt = et_free_cnt + {{(ENT_CNT_W - 1) {1'b0}}, ent_free_v[v]};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      low_entries <= 1'b0;
    end else begin
      low_entries <= (et_free_cnt < LOW_ENTRIES);
    end
  end

  // ==========================================================================
  // Line CAM
  // ==========================================================================

  // The fields of the hit entry are read through the one-hot hit vector, not
  // through its encoded index, to keep the index encoder off the accept
  // decision. Every field reads zero on a miss.
  reg [ENTRIES-1:0] tk_hit_v;
  always @(*) begin
    hit_entry = {ENTRY_W{1'b0}};
    hit_state = {ENT_ST_W{1'b0}};
    hit_lone  = 1'b0;
    hit_buf   = {BUF_W{1'b0}};
    hit_len   = {QLEN_W{1'b0}};
    hit_ctx   = {CTX_W{1'b0}};
    hit_head  = {SLOT_W{1'b0}};
    hit_tail  = {SLOT_W{1'b0}};
    hit_rob   = {ROB_W{1'b0}};
    for (v = 0; v < ENTRIES; v = v + 1) begin
      tk_hit_v[v] = !ent_free_v[v] && (ent_line_q[v] == req_line);
      if (tk_hit_v[v]) begin
        hit_entry = hit_entry | v[ENTRY_W-1:0];
        hit_state = hit_state | ent_state_q[v];
        hit_lone  = hit_lone | ent_lone_q[v];
        hit_buf   = hit_buf | ent_buf_q[v];
        hit_len   = hit_len | ent_len_q[v];
        hit_ctx   = hit_ctx | ent_ctx_q[v];
        hit_head  = hit_head | ent_head_q[v];
        hit_tail  = hit_tail | ent_tail_q[v];
        hit_rob   = hit_rob | ent_rob_q[v];
      end
    end
  end

  assign hit = (tk_hit_v != {ENTRIES{1'b0}});

  wire et_hit_empty = (hit_len == {QLEN_W{1'b0}});
  wire et_hit_run = (hit_state == ENT_RUN);

  // Entries in WB_WAIT on the write that completes this cycle
  reg [ENTRIES-1:0] et_done_hit_v;
  always @(*) begin
    for (v = 0; v < ENTRIES; v = v + 1) begin
      et_done_hit_v[v] = done_valid && (ent_state_q[v] == ENT_WB_WAIT) && (ent_wp_q[v] == done_id);
    end
  end

  assign hit_done = ((tk_hit_v & et_done_hit_v) != {ENTRIES{1'b0}});

  // Hit on the entry of the fill entering or leaving the decoder, from the
  // hit vector as well
  reg [ENTRIES-1:0] et_fill_v;
  reg [ENTRIES-1:0] et_dec_v;
  always @(*) begin
    for (v = 0; v < ENTRIES; v = v + 1) begin
      et_fill_v[v] = (fill_id == v[ENTRY_W-1:0]);
      et_dec_v[v]  = dec_valid && (dec_entry == v[ENTRY_W-1:0]);
    end
  end

  assign hit_fill   = ((tk_hit_v & et_fill_v) != {ENTRIES{1'b0}});
  assign hit_dec    = ((tk_hit_v & et_dec_v) != {ENTRIES{1'b0}});

  // ==========================================================================
  // Lookups by index
  // ==========================================================================

  assign lone_s0    = ent_lone_q[fill_id];
  assign has_buf_s0 = ent_has_buf_q[fill_id];
  assign buf_s0     = ent_buf_q[fill_id];
  assign line_s0    = ent_line_q[fill_id];
  assign head_s0    = ent_head_q[fill_id];
  assign len_s0     = ent_len_q[fill_id];
  assign patrol_s0  = ent_patrol_q[fill_id];

  assign lone_s2    = ent_lone_q[entry_s2];

  assign rob_served = ent_rob_q[served_id];

  assign lone_s3    = ent_lone_q[dec_entry];
  assign buf_s3     = ent_buf_q[dec_entry];
  assign empty_s3   = (ent_len_q[dec_entry] == {QLEN_W{1'b0}});
  assign line_s3    = ent_line_q[dec_entry];
  assign rob_s3     = ent_rob_q[dec_entry];
  assign patrol_s3  = ent_patrol_q[dec_entry];

  assign wb_line    = ent_line_q[wb_entry];

  // ==========================================================================
  // READY and REREAD pickers
  // ==========================================================================

  // Same-line checks for these internal requests compare line addresses,
  // so they do not wait for the CAM.
  wire               et_ready_pick_valid;
  wire [ENTRY_W-1:0] et_ready_pick_entry;
  wire               et_reread_pick_valid;
  wire [ENTRY_W-1:0] et_reread_pick_entry;
  reg                et_reread_valid_q;
  wire               et_ready_used;
  wire               et_ready_next;

  snd_rr_pick #(
      .N(ENTRIES),
      .W(ENTRY_W)
  ) u_ready_pick (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (ent_ready_v),
      .advance(et_ready_next),
      .valid  (et_ready_pick_valid),
      .index  (et_ready_pick_entry)
  );

  snd_rr_pick #(
      .N(ENTRIES),
      .W(ENTRY_W)
  ) u_reread_pick (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (ent_reread_v),
      .advance(1'b1),
      .valid  (et_reread_pick_valid),
      .index  (et_reread_pick_entry)
  );

  // The candidate is held until its READY load or a hit load takes it, and
  // the pointer moves only when the register takes a new entry. A candidate
  // waiting for a context is then passed over by no line the pointer has not
  // reached, and the pick that refills the register in the cycle of a load is
  // already past the loaded entry, so loads keep one per cycle. A hit load is
  // found from the hit vector, to keep the index encoder off the pointer.
  assign et_ready_used = ready_valid && (ready_load || (acc_load && tk_hit_v[ready_entry]));
  assign et_ready_next = !ready_valid || et_ready_used;

  // The line, buffer and queue head are taken with the pick, so that the
  // READY load starts from registers. None of them changes while the entry
  // stays READY, and a READY entry leaves READY only by a load. A new pick is
  // still READY unless a load takes it in the same cycle. The queue length
  // can grow and is read live.
  wire et_ready_taken = (ready_load && (et_ready_pick_entry == ready_entry)) ||
      (acc_load && (et_ready_pick_entry == hit_entry));

  assign ready_len = ent_len_q[ready_entry];

  wire et_reread_blocked = req_valid && (req_line == ent_line_q[reread_id]);
  assign reread_want = et_reread_valid_q && ent_reread_v[reread_id] && !et_reread_blocked;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_valid       <= 1'b0;
      ready_entry       <= {ENTRY_W{1'b0}};
      et_reread_valid_q <= 1'b0;
    end else begin
      ready_valid       <= !et_ready_next || (et_ready_pick_valid && !et_ready_taken);
      et_reread_valid_q <= et_reread_pick_valid;
      if (et_ready_next) begin
        ready_entry <= et_ready_pick_entry;
      end
    end
  end

  always @(posedge clk) begin
    if (et_ready_next) begin
      ready_line <= ent_line_q[et_ready_pick_entry];
      ready_buf  <= ent_buf_q[et_ready_pick_entry];
      ready_head <= ent_head_q[et_ready_pick_entry];
    end
    reread_id <= et_reread_pick_entry;
  end

  // ==========================================================================
  // Read commands
  // ==========================================================================

  // The next command is picked a cycle ahead, from the pending flags and the
  // round-robin start of the next cycle, so that its entry, line and patrol
  // flag leave the table from registers and read issue keeps its cycle. A
  // read accepted or re-read in this cycle joins last and wins where it lies
  // nearer the start than the pick, so the accept decision only selects the
  // registers' inputs.
  wire rd_take = rd_valid && rd_ready;
  wire rd_new = acc_go && !hit && !acc_wp && !acc_fwrite;

  reg [ENTRIES-1:0] rd_taken_v;
  always @(*) begin
    for (v = 0; v < ENTRIES; v = v + 1) begin
      rd_taken_v[v] = rd_take && (rd_id == v[ENTRY_W-1:0]);
    end
  end

  wire [ENTRIES-1:0] rd_held_v = ent_rd_pend_q & ~rd_taken_v;

  // Round-robin start, just past the last command taken
  reg  [ENTRY_W-1:0] rd_start_q;
  wire [ENTRY_W-1:0] rd_start = rd_take ? rd_id + 1'b1 : rd_start_q;

  // Pick over the held reads, lowest from the start
  reg  [ENTRIES-1:0] rd_from_start;
  reg  [ENTRIES-1:0] rd_prefix;

  always @(*) begin
    for (v = 0; v < ENTRIES; v = v + 1) begin
      rd_from_start[v] = (v[ENTRY_W-1:0] >= rd_start);
    end
  end

  wire [ENTRIES-1:0] rd_upper = rd_held_v & rd_from_start;
  wire [ENTRIES-1:0] rd_pool = (rd_upper != {ENTRIES{1'b0}}) ? rd_upper : rd_held_v;

  integer d;
  always @(*) begin
    rd_prefix = rd_pool;
    for (d = 1; d < ENTRIES; d = d * 2) begin
      rd_prefix = rd_prefix | (rd_prefix << d);
    end
  end

  wire [ENTRIES-1:0] rd_hot = rd_pool & ~(rd_prefix << 1);
  wire rd_pick_valid = (rd_held_v != {ENTRIES{1'b0}});

  // Fields of the pick, read through its one-hot vector
  reg [ENTRY_W-1:0] rd_pick_entry;
  reg [SUB_LINE_W-1:0] rd_pick_line;
  reg rd_pick_patrol;
  reg rd_pick_held;

  always @(*) begin
    rd_pick_entry  = {ENTRY_W{1'b0}};
    rd_pick_line   = {SUB_LINE_W{1'b0}};
    rd_pick_patrol = 1'b0;
    rd_pick_held   = 1'b0;
    for (v = 0; v < ENTRIES; v = v + 1) begin
      if (rd_hot[v]) begin
        rd_pick_entry  = rd_pick_entry | v[ENTRY_W-1:0];
        rd_pick_line   = rd_pick_line | ent_line_q[v];
        rd_pick_patrol = rd_pick_patrol | ent_patrol_q[v];
        rd_pick_held   = rd_pick_held | ent_held_q[v];
      end
    end
  end

  // Late joins, ordered by their distance from the start
  wire [ENTRY_W-1:0] rd_pick_distance = rd_pick_entry - rd_start;
  wire [ENTRY_W-1:0] rd_new_distance = acc_entry - rd_start;
  wire [ENTRY_W-1:0] rd_reread_distance = reread_id - rd_start;

  wire rd_new_first = rd_new && (!rd_pick_valid || (rd_new_distance < rd_pick_distance)) &&
      (!reread_go || (rd_new_distance < rd_reread_distance));
  wire rd_reread_first = reread_go && (!rd_pick_valid || (rd_reread_distance < rd_pick_distance)) &&
      (!rd_new || (rd_reread_distance < rd_new_distance));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_valid   <= 1'b0;
      rd_start_q <= {ENTRY_W{1'b0}};
    end else begin
      rd_valid   <= rd_pick_valid || rd_new || reread_go;
      rd_start_q <= rd_start;
    end
  end

  always @(posedge clk) begin
    if (rd_new_first) begin
      rd_id     <= acc_entry;
      rd_line   <= req_line;
      rd_patrol <= acc_patrol;
      rd_held   <= 1'b0;
    end else if (rd_reread_first) begin
      rd_id     <= reread_id;
      rd_line   <= ent_line_q[reread_id];
      rd_patrol <= ent_patrol_q[reread_id];
      rd_held   <= ent_held_q[reread_id];
    end else begin
      rd_id     <= rd_pick_entry;
      rd_line   <= rd_pick_line;
      rd_patrol <= rd_pick_patrol;
      rd_held   <= rd_pick_held;
    end
  end

  // ==========================================================================
  // Entries of each class
  // ==========================================================================

  // An entry allocated by an atomic carries its class until it is freed.
  // The frees below mirror every path to ENT_FREE in the state update that
  // follows. Each kind of event frees one entry at most, so a class loses at
  // most four entries in a cycle.
  reg [ENTRIES-1:0] ent_classed_q;
  reg [CLASS_W-1:0] ent_class_q[0:ENTRIES-1];

  wire et_dec_free = dec_valid && !to_ctx_s3 &&
      (lone_s3 ? !(lone_load || lone_save || lone_want) : (empty_s3 && !dirty_s3));
  wire et_end_free = end_valid && (end_state == ENT_FREE);

  reg [ENTRIES-1:0] et_done_free_v;
  reg [ENTRIES-1:0] et_freed_v;
  always @(*) begin
    for (v = 0; v < ENTRIES; v = v + 1) begin
      et_done_free_v[v] = et_done_hit_v[v] && (ent_len_q[v] == {QLEN_W{1'b0}});
      et_freed_v[v] = (et_dec_free && (dec_entry == v[ENTRY_W-1:0])) ||
          (et_end_free && (end_entry == v[ENTRY_W-1:0])) || (wb_go && (wb_entry == v[ENTRY_W-1:0])) ||
          et_done_free_v[v];
    end
  end

  wire et_alloc = acc_go && !hit;

  reg [ENT_CNT_W-1:0] et_class_cnt_q[0:CLASSES-1];
  reg [CLASSES-1:0] et_class_take;
  reg [CLASSES-1:0] et_class_dec;
  reg [CLASSES-1:0] et_class_end;
  reg [CLASSES-1:0] et_class_wb;
  reg [CLASSES-1:0] et_class_done;

  integer k;
  integer e;
  always @(*) begin
    for (k = 0; k < CLASSES; k = k + 1) begin
      et_class_take[k] = et_alloc && acc_amo && (acc_class == k[CLASS_W-1:0]);
      et_class_dec[k]  = et_dec_free && ent_classed_q[dec_entry] && (ent_class_q[dec_entry] == k[CLASS_W-1:0]);
      et_class_end[k]  = et_end_free && ent_classed_q[end_entry] && (ent_class_q[end_entry] == k[CLASS_W-1:0]);
      et_class_wb[k]   = wb_go && ent_classed_q[wb_entry] && (ent_class_q[wb_entry] == k[CLASS_W-1:0]);
      et_class_done[k] = 1'b0;
      for (v = 0; v < ENTRIES; v = v + 1) begin
        if (et_done_free_v[v] && ent_classed_q[v] && (ent_class_q[v] == k[CLASS_W-1:0])) begin
          et_class_done[k] = 1'b1;
        end
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ent_classed_q <= {ENTRIES{1'b0}};
      for (k = 0; k < CLASSES; k = k + 1) begin
        et_class_cnt_q[k] <= {ENT_CNT_W{1'b0}};
      end
    end else begin
      for (e = 0; e < ENTRIES; e = e + 1) begin
        if (et_alloc && (acc_entry == e[ENTRY_W-1:0])) begin
          ent_classed_q[e] <= acc_amo;
        end else if (et_freed_v[e]) begin
          ent_classed_q[e] <= 1'b0;
        end
      end
      for (k = 0; k < CLASSES; k = k + 1) begin
        et_class_cnt_q[k] <= et_class_cnt_q[k] + {{(ENT_CNT_W - 1) {1'b0}}, et_class_take[k]} -
            {{(ENT_CNT_W - 1) {1'b0}}, et_class_dec[k]} - {{(ENT_CNT_W - 1) {1'b0}}, et_class_end[k]} -
            {{(ENT_CNT_W - 1) {1'b0}}, et_class_wb[k]} - {{(ENT_CNT_W - 1) {1'b0}}, et_class_done[k]};
      end
    end
  end

  always @(posedge clk) begin
    for (e = 0; e < ENTRIES; e = e + 1) begin
      if (et_alloc && (acc_entry == e[ENTRY_W-1:0])) begin
        ent_class_q[e] <= acc_class;
      end
    end
  end

  genvar g;
  generate
    for (g = 0; g < CLASSES; g = g + 1) begin : g_class_count
      assign class_count[g*ENT_CNT_W+:ENT_CNT_W] = et_class_cnt_q[g];
    end
  endgenerate

  // ==========================================================================
  // Entry state
  // ==========================================================================

  // Every event below touches its own entry: the same-cycle accept is held
  // off by the collision and same-line checks of the accept decision.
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
        if (acc_go && (acc_entry == e[ENTRY_W-1:0])) begin
          if (!hit) begin
            ent_state_q[e]   <= acc_wp ? ENT_WB_WAIT : acc_fwrite ? ENT_IDLE : ENT_FILL;
            ent_has_buf_q[e] <= !acc_wp && !acc_read;
            ent_lone_q[e]    <= !acc_wp && acc_read;
            ent_patrol_q[e]  <= acc_patrol;
            ent_rd_pend_q[e] <= !acc_wp && !acc_fwrite;
            ent_len_q[e]     <= {{(QLEN_W - 1) {1'b0}}, acc_enq};
          end else if (acc_pre) begin
            ent_has_buf_q[e] <= 1'b1;
            ent_lone_q[e]    <= 1'b0;
            ent_len_q[e]     <= {{(QLEN_W - 1) {1'b0}}, 1'b1};
          end else if (acc_enq) begin
            if (acc_load) begin
              ent_state_q[e]   <= ENT_RUN;
              ent_has_buf_q[e] <= 1'b0;
            end else if (hit_state == ENT_IDLE) begin
              ent_state_q[e] <= ENT_READY;
            end
            if (!et_hit_run) begin
              ent_len_q[e] <= hit_len + 1'b1;
            end
          end
        end

        // Fill entering the decoder with a context
        if (fill_load && (fill_id == e[ENTRY_W-1:0])) begin
          ent_state_q[e] <= ENT_RUN;
        end

        // Fill leaving the decoder
        if (dec_valid && (dec_entry == e[ENTRY_W-1:0])) begin
          ent_patrol_q[e] <= 1'b0;
          if (to_ctx_s3) begin
            ent_has_buf_q[e] <= 1'b0;
          end else if (lone_s3) begin
            ent_lone_q[e] <= 1'b0;
            if (lone_load) begin
              ent_state_q[e] <= ENT_RUN;
            end else if (lone_save) begin
              ent_state_q[e]   <= ENT_IDLE;
              ent_has_buf_q[e] <= 1'b1;
            end else if (lone_want) begin
              ent_state_q[e] <= ENT_REREAD;
            end else begin
              ent_state_q[e] <= ENT_FREE;
            end
          end else if (!empty_s3) begin
            ent_state_q[e] <= ENT_READY;
          end else if (dirty_s3) begin
            ent_state_q[e] <= ENT_IDLE;
          end else begin
            ent_state_q[e]   <= ENT_FREE;
            ent_has_buf_q[e] <= 1'b0;
          end
        end

        // READY line loaded by the picker
        if (ready_load && (ready_entry == e[ENTRY_W-1:0])) begin
          ent_state_q[e]   <= ENT_RUN;
          ent_has_buf_q[e] <= 1'b0;
        end

        // Context end
        if (end_valid && (end_entry == e[ENTRY_W-1:0])) begin
          ent_state_q[e]   <= end_state;
          ent_has_buf_q[e] <= end_save;
          ent_len_q[e]     <= end_len;
        end

        // IDLE write-back decided, the line moves to the write-pending table
        if (wb_go && (wb_entry == e[ENTRY_W-1:0])) begin
          ent_state_q[e]   <= ENT_FREE;
          ent_has_buf_q[e] <= 1'b0;
        end

        // Write completion
        if (et_done_hit_v[e]) begin
          ent_state_q[e] <= (ent_len_q[e] == {QLEN_W{1'b0}}) ? ENT_FREE : ENT_REREAD;
        end

        // Re-read with a fresh buffer
        if (reread_go && (reread_id == e[ENTRY_W-1:0])) begin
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

  // ==========================================================================
  // Lines held in their reorder slots
  // ==========================================================================

  // A corrected lone read that finds neither a context nor a buffer leaves
  // its line in its reorder slot and goes to REREAD. The flag goes with the
  // re-read to the scheduler interface, which takes the line from the slot
  // instead of reading DRAM, and clears as that fill leaves the decoder.
  wire et_hold = dec_valid && !to_ctx_s3 && lone_s3 && !lone_load && !lone_save && lone_want;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ent_held_q <= {ENTRIES{1'b0}};
    end else begin
      for (e = 0; e < ENTRIES; e = e + 1) begin
        if (et_freed_v[e]) begin
          ent_held_q[e] <= 1'b0;
        end else if (dec_valid && (dec_entry == e[ENTRY_W-1:0])) begin
          ent_held_q[e] <= et_hold;
        end
      end
    end
  end

  // Entry fields without reset, valid only with the state
  always @(posedge clk) begin
    for (e = 0; e < ENTRIES; e = e + 1) begin
      if (acc_go && (acc_entry == e[ENTRY_W-1:0])) begin
        if (!hit) begin
          ent_line_q[e] <= req_line;
          ent_buf_q[e]  <= acc_buf;
          ent_rob_q[e]  <= acc_rob;
          ent_head_q[e] <= acc_slot;
          ent_tail_q[e] <= acc_slot;
          ent_wp_q[e]   <= acc_wp_slot;
        end else begin
          if (acc_pre) begin
            ent_buf_q[e] <= acc_buf;
          end
          if (acc_enq) begin
            ent_tail_q[e] <= acc_slot;
            if (!et_hit_run && et_hit_empty) begin
              ent_head_q[e] <= acc_slot;
            end
            if (acc_load) begin
              ent_ctx_q[e] <= acc_ctx;
            end
          end
        end
      end
      if (fill_load && (fill_id == e[ENTRY_W-1:0])) begin
        ent_ctx_q[e] <= fill_ctx;
      end
      if (dec_valid && (dec_entry == e[ENTRY_W-1:0]) && lone_s3) begin
        if (lone_load) begin
          ent_ctx_q[e] <= lone_ctx;
        end else if (lone_save) begin
          ent_buf_q[e] <= lone_buf;
        end
      end
      if (ready_load && (ready_entry == e[ENTRY_W-1:0])) begin
        ent_ctx_q[e] <= ready_ctx;
      end
      if (end_valid && (end_entry == e[ENTRY_W-1:0])) begin
        ent_head_q[e] <= end_head;
        ent_wp_q[e]   <= end_wp_slot;
        if (end_save) begin
          ent_buf_q[e] <= end_buf;
        end
      end
      if (reread_go && (reread_id == e[ENTRY_W-1:0])) begin
        ent_buf_q[e] <= reread_buf;
      end
    end
  end

endmodule
