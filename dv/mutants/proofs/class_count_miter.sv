// ============================================================================
// class_count_miter.sv : entry table against a copy with a class count fault
// ============================================================================

module class_count_miter (
    clk,
    rst_n,
    req_valid,
    req_line,
    fill_id,
    entry_s2,
    dec_valid,
    dec_entry,
    wb_entry,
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
    rd_ready
);

  `include "snd_params.vh"
  `include "snd_ops.vh"
  `include "snd_pipe.vh"

  input logic                  clk;
  input logic                  rst_n;
  input logic                  req_valid;
  input logic [SUB_LINE_W-1:0] req_line;
  input logic [   ENTRY_W-1:0] fill_id;
  input logic [   ENTRY_W-1:0] entry_s2;
  input logic                  dec_valid;
  input logic [   ENTRY_W-1:0] dec_entry;
  input logic [   ENTRY_W-1:0] wb_entry;
  input logic                  acc_go;
  input logic [   ENTRY_W-1:0] acc_entry;
  input logic                  acc_amo;
  input logic [   CLASS_W-1:0] acc_class;
  input logic                  acc_wp;
  input logic                  acc_read;
  input logic                  acc_fwrite;
  input logic                  acc_patrol;
  input logic                  acc_enq;
  input logic                  acc_pre;
  input logic                  acc_load;
  input logic [     CTX_W-1:0] acc_ctx;
  input logic [     BUF_W-1:0] acc_buf;
  input logic [     ROB_W-1:0] acc_rob;
  input logic [    SLOT_W-1:0] acc_slot;
  input logic [      WP_W-1:0] acc_wp_slot;
  input logic                  fill_load;
  input logic [     CTX_W-1:0] fill_ctx;
  input logic                  to_ctx_s3;
  input logic                  lone_load;
  input logic [     CTX_W-1:0] lone_ctx;
  input logic                  lone_save;
  input logic [     BUF_W-1:0] lone_buf;
  input logic                  lone_want;
  input logic                  dirty_s3;
  input logic                  ready_load;
  input logic [     CTX_W-1:0] ready_ctx;
  input logic                  end_valid;
  input logic [   ENTRY_W-1:0] end_entry;
  input logic [  ENT_ST_W-1:0] end_state;
  input logic [    QLEN_W-1:0] end_len;
  input logic [    SLOT_W-1:0] end_head;
  input logic                  end_save;
  input logic [     BUF_W-1:0] end_buf;
  input logic [      WP_W-1:0] end_wp_slot;
  input logic                  wb_go;
  input logic                  done_valid;
  input logic [      WP_W-1:0] done_id;
  input logic                  reread_go;
  input logic [     BUF_W-1:0] reread_buf;
  input logic                  rd_ready;

  // --------------------------------------------------------------------------
  // Both copies on the same inputs
  // --------------------------------------------------------------------------

  logic                         hit        [2];
  logic [          ENTRY_W-1:0] hit_entry  [2];
  logic [         ENT_ST_W-1:0] hit_state  [2];
  logic                         hit_lone   [2];
  logic [            BUF_W-1:0] hit_buf    [2];
  logic [           QLEN_W-1:0] hit_len    [2];
  logic [            CTX_W-1:0] hit_ctx    [2];
  logic [           SLOT_W-1:0] hit_head   [2];
  logic [           SLOT_W-1:0] hit_tail   [2];
  logic [            ROB_W-1:0] hit_rob    [2];
  logic                         hit_done   [2];
  logic                         hit_fill   [2];
  logic                         hit_dec    [2];
  logic                         free_any   [2];
  logic [          ENTRY_W-1:0] free_entry [2];
  logic                         low_entries[2];
  logic                         ready_any  [2];
  logic                         ready_valid[2];
  logic [          ENTRY_W-1:0] ready_entry[2];
  logic [       SUB_LINE_W-1:0] ready_line [2];
  logic [            BUF_W-1:0] ready_buf  [2];
  logic [           SLOT_W-1:0] ready_head [2];
  logic [           QLEN_W-1:0] ready_len  [2];
  logic                         reread_want[2];
  logic [          ENTRY_W-1:0] reread_id  [2];
  logic                         lone_s0    [2];
  logic                         has_buf_s0 [2];
  logic [            BUF_W-1:0] buf_s0     [2];
  logic [       SUB_LINE_W-1:0] line_s0    [2];
  logic [           SLOT_W-1:0] head_s0    [2];
  logic [           QLEN_W-1:0] len_s0     [2];
  logic                         patrol_s0  [2];
  logic                         lone_s2    [2];
  logic                         lone_s3    [2];
  logic [            BUF_W-1:0] buf_s3     [2];
  logic                         empty_s3   [2];
  logic [       SUB_LINE_W-1:0] line_s3    [2];
  logic [            ROB_W-1:0] rob_s3     [2];
  logic                         patrol_s3  [2];
  logic [       SUB_LINE_W-1:0] wb_line    [2];
  logic                         rd_valid   [2];
  logic [       SUB_LINE_W-1:0] rd_line    [2];
  logic [          ENTRY_W-1:0] rd_id      [2];
  logic                         rd_patrol  [2];
  logic [CLASSES*ENT_CNT_W-1:0] class_count[2];

`define CLASS_MITER_PORTS(i) \
      .clk, .rst_n, .req_valid, .req_line, .fill_id, .entry_s2, .dec_valid, .dec_entry, .wb_entry, .acc_go, \
      .acc_entry, .acc_amo, .acc_class, .acc_wp, .acc_read, .acc_fwrite, .acc_patrol, .acc_enq, .acc_pre, \
      .acc_load, .acc_ctx, .acc_buf, .acc_rob, .acc_slot, .acc_wp_slot, .fill_load, .fill_ctx, .to_ctx_s3, \
      .lone_load, .lone_ctx, .lone_save, .lone_buf, .lone_want, .dirty_s3, .ready_load, .ready_ctx, .end_valid, \
      .end_entry, .end_state, .end_len, .end_head, .end_save, .end_buf, .end_wp_slot, .wb_go, .done_valid, \
      .done_id, .reread_go, .reread_buf, .rd_ready, \
      .hit(hit[i]), .hit_entry(hit_entry[i]), .hit_state(hit_state[i]), .hit_lone(hit_lone[i]), \
      .hit_buf(hit_buf[i]), .hit_len(hit_len[i]), .hit_ctx(hit_ctx[i]), .hit_head(hit_head[i]), \
      .hit_tail(hit_tail[i]), .hit_rob(hit_rob[i]), .hit_done(hit_done[i]), .hit_fill(hit_fill[i]), \
      .hit_dec(hit_dec[i]), .free_any(free_any[i]), .free_entry(free_entry[i]), .low_entries(low_entries[i]), \
      .ready_any(ready_any[i]), .ready_valid(ready_valid[i]), .ready_entry(ready_entry[i]), \
      .ready_line(ready_line[i]), .ready_buf(ready_buf[i]), .ready_head(ready_head[i]), \
      .ready_len(ready_len[i]), .reread_want(reread_want[i]), .reread_id(reread_id[i]), .lone_s0(lone_s0[i]), \
      .has_buf_s0(has_buf_s0[i]), .buf_s0(buf_s0[i]), .line_s0(line_s0[i]), .head_s0(head_s0[i]), \
      .len_s0(len_s0[i]), .patrol_s0(patrol_s0[i]), .lone_s2(lone_s2[i]), .lone_s3(lone_s3[i]), \
      .buf_s3(buf_s3[i]), .empty_s3(empty_s3[i]), .line_s3(line_s3[i]), .rob_s3(rob_s3[i]), \
      .patrol_s3(patrol_s3[i]), .wb_line(wb_line[i]), .rd_valid(rd_valid[i]), .rd_line(rd_line[i]), \
      .rd_id(rd_id[i]), .rd_patrol(rd_patrol[i]), .class_count(class_count[i])

  snd_entry_table u_gold (`CLASS_MITER_PORTS(0));
  snd_entry_table_mut u_mut (`CLASS_MITER_PORTS(1));

`undef CLASS_MITER_PORTS

  wire same_outputs = (hit[0] == hit[1]) && (hit_entry[0] == hit_entry[1]) && (hit_state[0] == hit_state[1]) &&
      (hit_lone[0] == hit_lone[1]) && (hit_buf[0] == hit_buf[1]) && (hit_len[0] == hit_len[1]) &&
      (hit_ctx[0] == hit_ctx[1]) && (hit_head[0] == hit_head[1]) && (hit_tail[0] == hit_tail[1]) &&
      (hit_rob[0] == hit_rob[1]) && (hit_done[0] == hit_done[1]) && (hit_fill[0] == hit_fill[1]) &&
      (hit_dec[0] == hit_dec[1]) && (free_any[0] == free_any[1]) && (free_entry[0] == free_entry[1]) &&
      (low_entries[0] == low_entries[1]) && (ready_any[0] == ready_any[1]) && (ready_valid[0] == ready_valid[1]) &&
      (ready_entry[0] == ready_entry[1]) && (ready_line[0] == ready_line[1]) && (ready_buf[0] == ready_buf[1]) &&
      (ready_head[0] == ready_head[1]) && (ready_len[0] == ready_len[1]) && (reread_want[0] == reread_want[1]) &&
      (reread_id[0] == reread_id[1]) && (lone_s0[0] == lone_s0[1]) && (has_buf_s0[0] == has_buf_s0[1]) &&
      (buf_s0[0] == buf_s0[1]) && (line_s0[0] == line_s0[1]) && (head_s0[0] == head_s0[1]) &&
      (len_s0[0] == len_s0[1]) && (patrol_s0[0] == patrol_s0[1]) && (lone_s2[0] == lone_s2[1]) &&
      (lone_s3[0] == lone_s3[1]) && (buf_s3[0] == buf_s3[1]) && (empty_s3[0] == empty_s3[1]) &&
      (line_s3[0] == line_s3[1]) && (rob_s3[0] == rob_s3[1]) && (patrol_s3[0] == patrol_s3[1]) &&
      (wb_line[0] == wb_line[1]) && (rd_valid[0] == rd_valid[1]) && (rd_line[0] == rd_line[1]) &&
      (rd_id[0] == rd_id[1]) && (rd_patrol[0] == rd_patrol[1]) && (class_count[0] == class_count[1]);

  // --------------------------------------------------------------------------
  // Register relation: every register equal, and in the gold copy a classed
  // entry is never a lone read and outside FREE and IDLE holds a queue, and
  // live lines are unique
  // --------------------------------------------------------------------------

  logic [ENTRIES-1:0] same_entry;
  logic [ENTRIES-1:0] same_data;
  logic [ENTRIES-1:0] classed_queued;

  for (genvar e = 0; e < ENTRIES; e++) begin : g_entry
    wire [ENT_ST_W-1:0] state = u_gold.ent_state_q[e];
    assign same_entry[e] = (state == u_mut.ent_state_q[e]) && (u_gold.ent_lone_q[e] == u_mut.ent_lone_q[e]) &&
        (u_gold.ent_patrol_q[e] == u_mut.ent_patrol_q[e]) && (u_gold.ent_rd_pend_q[e] == u_mut.ent_rd_pend_q[e]) &&
        (u_gold.ent_len_q[e] == u_mut.ent_len_q[e]) && (u_gold.ent_has_buf_q[e] == u_mut.ent_has_buf_q[e]) &&
        (u_gold.ent_classed_q[e] == u_mut.ent_classed_q[e]);
    assign same_data[e] = (u_gold.ent_line_q[e] == u_mut.ent_line_q[e]) &&
        (u_gold.ent_buf_q[e] == u_mut.ent_buf_q[e]) && (u_gold.ent_rob_q[e] == u_mut.ent_rob_q[e]) &&
        (u_gold.ent_ctx_q[e] == u_mut.ent_ctx_q[e]) && (u_gold.ent_head_q[e] == u_mut.ent_head_q[e]) &&
        (u_gold.ent_tail_q[e] == u_mut.ent_tail_q[e]) && (u_gold.ent_wp_q[e] == u_mut.ent_wp_q[e]) &&
        (u_gold.ent_class_q[e] == u_mut.ent_class_q[e]);
    assign classed_queued[e] = !u_gold.ent_classed_q[e] || (!u_gold.ent_lone_q[e] &&
        ((state == ENT_FREE) || (state == ENT_IDLE) || (u_gold.ent_len_q[e] != {QLEN_W{1'b0}})));
  end

  // No two live entries hold the same line, so a hit names one entry
  logic lines_unique;
  always_comb begin
    lines_unique = 1'b1;
    for (int a = 0; a < ENTRIES; a++) begin
      for (int b = a + 1; b < ENTRIES; b++) begin
        if ((u_gold.ent_state_q[a] != ENT_FREE) && (u_gold.ent_state_q[b] != ENT_FREE) &&
            (u_gold.ent_line_q[a] == u_gold.ent_line_q[b])) begin
          lines_unique = 1'b0;
        end
      end
    end
  end

  logic [CLASSES-1:0] same_count;
  for (genvar k = 0; k < CLASSES; k++) begin : g_class
    assign same_count[k] = (u_gold.et_class_cnt_q[k] == u_mut.et_class_cnt_q[k]);
  end

  // Registers that drive an output directly are covered by the outputs
  wire same_pickers = (u_gold.u_ready_pick.rp_ptr_q == u_mut.u_ready_pick.rp_ptr_q) &&
      (u_gold.u_reread_pick.rp_ptr_q == u_mut.u_reread_pick.rp_ptr_q) &&
      (u_gold.rd_start_q == u_mut.rd_start_q) && (u_gold.et_reread_valid_q == u_mut.et_reread_valid_q);

  wire same_registers = (&same_entry) && (&same_data) && (&same_count) && same_pickers;

  // --------------------------------------------------------------------------
  // Start in reset, with the registers that have no reset equal
  // --------------------------------------------------------------------------

  logic init = 1'b1;
  always_ff @(posedge clk) init <= 1'b0;

  always_comb begin
    if (init) begin
      assume (!rst_n);
      assume ((&same_data) && (ready_entry[0] == ready_entry[1]) && (ready_line[0] == ready_line[1]) &&
              (ready_buf[0] == ready_buf[1]) && (ready_head[0] == ready_head[1]) && (reread_id[0] == reread_id[1]) &&
              (rd_line[0] == rd_line[1]) && (rd_id[0] == rd_id[1]) && (rd_patrol[0] == rd_patrol[1]));
    end
  end

  // --------------------------------------------------------------------------
  // The tracker's use of the table, asserted in simulation by
  // snd_entry_class_chk
  // --------------------------------------------------------------------------

  wire [ENT_ST_W-1:0] acc_state = u_gold.ent_state_q[acc_entry];
  wire alloc_free = !(acc_go && !hit[0]) || (acc_state == ENT_FREE);
  wire amo_queued = !(acc_go && !hit[0] && acc_amo) || (acc_enq && !acc_read && !acc_fwrite);
  wire hit_target = !(acc_go && hit[0]) || (acc_entry == hit_entry[0]);
  wire len_room = !(acc_go && hit[0] && acc_enq && (hit_state[0] != ENT_RUN)) || (hit_len[0] != {QLEN_W{1'b1}});
  wire fill_load_fill = !fill_load || (u_gold.ent_state_q[fill_id] == ENT_FILL);
  wire dec_fill = !dec_valid || (u_gold.ent_state_q[dec_entry] == ENT_FILL) ||
      (u_gold.ent_state_q[dec_entry] == ENT_RUN);
  wire ready_load_ready = !ready_load || (u_gold.ent_state_q[ready_entry[0]] == ENT_READY);
  wire reread_reread = !reread_go || (u_gold.ent_state_q[reread_id[0]] == ENT_REREAD);
  wire end_run = !end_valid || (u_gold.ent_state_q[end_entry] == ENT_RUN);
  wire end_queued = !(end_valid && (end_state != ENT_FREE) && (end_state != ENT_IDLE)) ||
      (end_len != {QLEN_W{1'b0}});

  always_comb begin
    if (!init) begin
      assume (alloc_free && amo_queued && hit_target && len_room && fill_load_fill && dec_fill && ready_load_ready &&
              reread_reread && end_run && end_queued);
    end
  end

  // --------------------------------------------------------------------------
  // Equal outputs at every cycle, with the relation that carries the step
  // --------------------------------------------------------------------------

  always_comb begin
    if (!init) begin
      assert (same_outputs);
      assert (same_registers);
      assert (&classed_queued);
      assert (lines_unique);
    end
  end

  // A classed entry reaches a write completion and a decoded fill, and a
  // class count goes above 1
  always_comb begin
    if (!init) begin
      cover ((u_gold.et_done_hit_v & u_gold.ent_classed_q) != {ENTRIES{1'b0}});
      cover (dec_valid && !to_ctx_s3 && u_gold.ent_classed_q[dec_entry]);
      cover (u_gold.et_class_cnt_q[1] == 2);
    end
  end

endmodule
