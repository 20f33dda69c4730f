// ============================================================================
// m22_miter.sv : entry table against its M22 copy, buffer flag of free entries
// ============================================================================

module m22_miter (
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
  input logic [ENTRY_W-1:0]    fill_id;
  input logic [ENTRY_W-1:0]    entry_s2;
  input logic                  dec_valid;
  input logic [ENTRY_W-1:0]    dec_entry;
  input logic [ENTRY_W-1:0]    wb_entry;
  input logic                  acc_go;
  input logic [ENTRY_W-1:0]    acc_entry;
  input logic                  acc_wp;
  input logic                  acc_read;
  input logic                  acc_fwrite;
  input logic                  acc_patrol;
  input logic                  acc_enq;
  input logic                  acc_pre;
  input logic                  acc_load;
  input logic [CTX_W-1:0]      acc_ctx;
  input logic [BUF_W-1:0]      acc_buf;
  input logic [ROB_W-1:0]      acc_rob;
  input logic [SLOT_W-1:0]     acc_slot;
  input logic [WP_W-1:0]       acc_wp_slot;
  input logic                  fill_load;
  input logic [CTX_W-1:0]      fill_ctx;
  input logic                  to_ctx_s3;
  input logic                  lone_load;
  input logic [CTX_W-1:0]      lone_ctx;
  input logic                  lone_save;
  input logic [BUF_W-1:0]      lone_buf;
  input logic                  lone_want;
  input logic                  dirty_s3;
  input logic                  ready_load;
  input logic [CTX_W-1:0]      ready_ctx;
  input logic                  end_valid;
  input logic [ENTRY_W-1:0]    end_entry;
  input logic [ENT_ST_W-1:0]   end_state;
  input logic [QLEN_W-1:0]     end_len;
  input logic [SLOT_W-1:0]     end_head;
  input logic                  end_save;
  input logic [BUF_W-1:0]      end_buf;
  input logic [WP_W-1:0]       end_wp_slot;
  input logic                  wb_go;
  input logic                  done_valid;
  input logic [WP_W-1:0]       done_id;
  input logic                  reread_go;
  input logic [BUF_W-1:0]      reread_buf;
  input logic                  rd_ready;

  // --------------------------------------------------------------------------
  // Both copies on the same inputs
  // --------------------------------------------------------------------------

  logic                  hit[2];
  logic [ENTRY_W-1:0]    hit_entry[2];
  logic [ENT_ST_W-1:0]   hit_state[2];
  logic                  hit_lone[2];
  logic [BUF_W-1:0]      hit_buf[2];
  logic [QLEN_W-1:0]     hit_len[2];
  logic [CTX_W-1:0]      hit_ctx[2];
  logic [SLOT_W-1:0]     hit_head[2];
  logic [SLOT_W-1:0]     hit_tail[2];
  logic [ROB_W-1:0]      hit_rob[2];
  logic                  hit_done[2];
  logic                  free_any[2];
  logic [ENTRY_W-1:0]    free_entry[2];
  logic                  low_entries[2];
  logic                  ready_any[2];
  logic                  ready_valid[2];
  logic [ENTRY_W-1:0]    ready_entry[2];
  logic [SUB_LINE_W-1:0] ready_line[2];
  logic [BUF_W-1:0]      ready_buf[2];
  logic [SLOT_W-1:0]     ready_head[2];
  logic [QLEN_W-1:0]     ready_len[2];
  logic                  reread_want[2];
  logic [ENTRY_W-1:0]    reread_id[2];
  logic                  lone_s0[2];
  logic                  has_buf_s0[2];
  logic [BUF_W-1:0]      buf_s0[2];
  logic [SUB_LINE_W-1:0] line_s0[2];
  logic [SLOT_W-1:0]     head_s0[2];
  logic [QLEN_W-1:0]     len_s0[2];
  logic                  lone_s2[2];
  logic                  lone_s3[2];
  logic [BUF_W-1:0]      buf_s3[2];
  logic                  empty_s3[2];
  logic [SUB_LINE_W-1:0] line_s3[2];
  logic [ROB_W-1:0]      rob_s3[2];
  logic                  patrol_s3[2];
  logic [SUB_LINE_W-1:0] wb_line[2];
  logic                  rd_valid[2];
  logic [SUB_LINE_W-1:0] rd_line[2];
  logic [ENTRY_W-1:0]    rd_id[2];
  logic                  rd_patrol[2];

  snd_entry_table u_gold (
      .clk         (clk),
      .rst_n       (rst_n),
      .req_valid   (req_valid),
      .req_line    (req_line),
      .fill_id     (fill_id),
      .entry_s2    (entry_s2),
      .dec_valid   (dec_valid),
      .dec_entry   (dec_entry),
      .wb_entry    (wb_entry),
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
      .acc_wp_slot (acc_wp_slot),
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
      .end_wp_slot (end_wp_slot),
      .wb_go       (wb_go),
      .done_valid  (done_valid),
      .done_id     (done_id),
      .reread_go   (reread_go),
      .reread_buf  (reread_buf),
      .rd_ready    (rd_ready),
      .hit         (hit[0]),
      .hit_entry   (hit_entry[0]),
      .hit_state   (hit_state[0]),
      .hit_lone    (hit_lone[0]),
      .hit_buf     (hit_buf[0]),
      .hit_len     (hit_len[0]),
      .hit_ctx     (hit_ctx[0]),
      .hit_head    (hit_head[0]),
      .hit_tail    (hit_tail[0]),
      .hit_rob     (hit_rob[0]),
      .hit_done    (hit_done[0]),
      .free_any    (free_any[0]),
      .free_entry  (free_entry[0]),
      .low_entries (low_entries[0]),
      .ready_any   (ready_any[0]),
      .ready_valid (ready_valid[0]),
      .ready_entry (ready_entry[0]),
      .ready_line  (ready_line[0]),
      .ready_buf   (ready_buf[0]),
      .ready_head  (ready_head[0]),
      .ready_len   (ready_len[0]),
      .reread_want (reread_want[0]),
      .reread_id   (reread_id[0]),
      .lone_s0     (lone_s0[0]),
      .has_buf_s0  (has_buf_s0[0]),
      .buf_s0      (buf_s0[0]),
      .line_s0     (line_s0[0]),
      .head_s0     (head_s0[0]),
      .len_s0      (len_s0[0]),
      .lone_s2     (lone_s2[0]),
      .lone_s3     (lone_s3[0]),
      .buf_s3      (buf_s3[0]),
      .empty_s3    (empty_s3[0]),
      .line_s3     (line_s3[0]),
      .rob_s3      (rob_s3[0]),
      .patrol_s3   (patrol_s3[0]),
      .wb_line     (wb_line[0]),
      .rd_valid    (rd_valid[0]),
      .rd_line     (rd_line[0]),
      .rd_id       (rd_id[0]),
      .rd_patrol   (rd_patrol[0])
  );

  snd_entry_table_mut u_mut (
      .clk         (clk),
      .rst_n       (rst_n),
      .req_valid   (req_valid),
      .req_line    (req_line),
      .fill_id     (fill_id),
      .entry_s2    (entry_s2),
      .dec_valid   (dec_valid),
      .dec_entry   (dec_entry),
      .wb_entry    (wb_entry),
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
      .acc_wp_slot (acc_wp_slot),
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
      .end_wp_slot (end_wp_slot),
      .wb_go       (wb_go),
      .done_valid  (done_valid),
      .done_id     (done_id),
      .reread_go   (reread_go),
      .reread_buf  (reread_buf),
      .rd_ready    (rd_ready),
      .hit         (hit[1]),
      .hit_entry   (hit_entry[1]),
      .hit_state   (hit_state[1]),
      .hit_lone    (hit_lone[1]),
      .hit_buf     (hit_buf[1]),
      .hit_len     (hit_len[1]),
      .hit_ctx     (hit_ctx[1]),
      .hit_head    (hit_head[1]),
      .hit_tail    (hit_tail[1]),
      .hit_rob     (hit_rob[1]),
      .hit_done    (hit_done[1]),
      .free_any    (free_any[1]),
      .free_entry  (free_entry[1]),
      .low_entries (low_entries[1]),
      .ready_any   (ready_any[1]),
      .ready_valid (ready_valid[1]),
      .ready_entry (ready_entry[1]),
      .ready_line  (ready_line[1]),
      .ready_buf   (ready_buf[1]),
      .ready_head  (ready_head[1]),
      .ready_len   (ready_len[1]),
      .reread_want (reread_want[1]),
      .reread_id   (reread_id[1]),
      .lone_s0     (lone_s0[1]),
      .has_buf_s0  (has_buf_s0[1]),
      .buf_s0      (buf_s0[1]),
      .line_s0     (line_s0[1]),
      .head_s0     (head_s0[1]),
      .len_s0      (len_s0[1]),
      .lone_s2     (lone_s2[1]),
      .lone_s3     (lone_s3[1]),
      .buf_s3      (buf_s3[1]),
      .empty_s3    (empty_s3[1]),
      .line_s3     (line_s3[1]),
      .rob_s3      (rob_s3[1]),
      .patrol_s3   (patrol_s3[1]),
      .wb_line     (wb_line[1]),
      .rd_valid    (rd_valid[1]),
      .rd_line     (rd_line[1]),
      .rd_id       (rd_id[1]),
      .rd_patrol   (rd_patrol[1])
  );

  wire same_outputs = (hit[0] == hit[1]) && (hit_entry[0] == hit_entry[1]) && (hit_state[0] == hit_state[1]) &&
      (hit_lone[0] == hit_lone[1]) && (hit_buf[0] == hit_buf[1]) && (hit_len[0] == hit_len[1]) &&
      (hit_ctx[0] == hit_ctx[1]) && (hit_head[0] == hit_head[1]) && (hit_tail[0] == hit_tail[1]) &&
      (hit_rob[0] == hit_rob[1]) && (hit_done[0] == hit_done[1]) && (free_any[0] == free_any[1]) &&
      (free_entry[0] == free_entry[1]) && (low_entries[0] == low_entries[1]) && (ready_any[0] == ready_any[1]) &&
      (ready_valid[0] == ready_valid[1]) && (ready_entry[0] == ready_entry[1]) && (ready_line[0] == ready_line[1]) &&
      (ready_buf[0] == ready_buf[1]) && (ready_head[0] == ready_head[1]) && (ready_len[0] == ready_len[1]) &&
      (reread_want[0] == reread_want[1]) && (reread_id[0] == reread_id[1]) && (lone_s0[0] == lone_s0[1]) &&
      (buf_s0[0] == buf_s0[1]) && (line_s0[0] == line_s0[1]) && (head_s0[0] == head_s0[1]) &&
      (len_s0[0] == len_s0[1]) && (lone_s2[0] == lone_s2[1]) && (lone_s3[0] == lone_s3[1]) &&
      (buf_s3[0] == buf_s3[1]) && (empty_s3[0] == empty_s3[1]) && (line_s3[0] == line_s3[1]) &&
      (rob_s3[0] == rob_s3[1]) && (patrol_s3[0] == patrol_s3[1]) && (wb_line[0] == wb_line[1]) &&
      (rd_valid[0] == rd_valid[1]) && (rd_line[0] == rd_line[1]) && (rd_id[0] == rd_id[1]) &&
      (rd_patrol[0] == rd_patrol[1]);

  // --------------------------------------------------------------------------
  // Register relation: every register equal, except the buffer flag of a
  // FREE entry
  // --------------------------------------------------------------------------

  logic [ENTRIES-1:0] same_entry;
  logic [ENTRIES-1:0] same_data;

  for (genvar e = 0; e < ENTRIES; e++) begin : g_entry
    wire is_free = (u_gold.ent_state_q[e] == ENT_FREE);
    assign same_entry[e] = (u_gold.ent_state_q[e] == u_mut.ent_state_q[e]) &&
        (u_gold.ent_lone_q[e] == u_mut.ent_lone_q[e]) && (u_gold.ent_patrol_q[e] == u_mut.ent_patrol_q[e]) &&
        (u_gold.ent_rd_pend_q[e] == u_mut.ent_rd_pend_q[e]) && (u_gold.ent_len_q[e] == u_mut.ent_len_q[e]) &&
        (is_free || (u_gold.ent_has_buf_q[e] == u_mut.ent_has_buf_q[e]));
    assign same_data[e] = (u_gold.ent_line_q[e] == u_mut.ent_line_q[e]) &&
        (u_gold.ent_buf_q[e] == u_mut.ent_buf_q[e]) && (u_gold.ent_rob_q[e] == u_mut.ent_rob_q[e]) &&
        (u_gold.ent_ctx_q[e] == u_mut.ent_ctx_q[e]) && (u_gold.ent_head_q[e] == u_mut.ent_head_q[e]) &&
        (u_gold.ent_tail_q[e] == u_mut.ent_tail_q[e]) && (u_gold.ent_wp_q[e] == u_mut.ent_wp_q[e]);
  end

  // Registers that drive an output directly are covered by the outputs
  wire same_pickers = (u_gold.u_ready_pick.rp_ptr_q == u_mut.u_ready_pick.rp_ptr_q) &&
      (u_gold.u_reread_pick.rp_ptr_q == u_mut.u_reread_pick.rp_ptr_q) &&
      (u_gold.rd_start_q == u_mut.rd_start_q) && (u_gold.et_reread_valid_q == u_mut.et_reread_valid_q);

  wire same_registers = (&same_entry) && (&same_data) && same_pickers;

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
  // The tracker's use of the table: an accepted hit, a fill loaded into a
  // context and a fill leaving the decoder each name an entry that is not
  // FREE, and the fill's buffer flag is read only for such an entry
  // --------------------------------------------------------------------------

  wire names_free_hit = acc_go && hit[0] && (u_gold.ent_state_q[acc_entry] == ENT_FREE);
  wire names_free_fill = fill_load && (u_gold.ent_state_q[fill_id] == ENT_FREE);
  wire names_free_dec = dec_valid && (u_gold.ent_state_q[dec_entry] == ENT_FREE);
  wire fill_read = (u_gold.ent_state_q[fill_id] != ENT_FREE);

  always_comb begin
    if (!init) begin
      assume (!names_free_hit && !names_free_fill && !names_free_dec);
    end
  end

  // --------------------------------------------------------------------------
  // Equal outputs at every cycle, with the relation that carries the step
  // --------------------------------------------------------------------------

  always_comb begin
    if (!init) begin
      assert (same_outputs);
      assert (!fill_read || (has_buf_s0[0] == has_buf_s0[1]));
      assert (same_registers);
    end
  end

  // The copies do differ, and a FREE entry with a differing flag is taken
  always_comb begin
    if (!init) begin
      cover (u_gold.ent_has_buf_q != u_mut.ent_has_buf_q);
      cover ((u_gold.ent_has_buf_q != u_mut.ent_has_buf_q) && acc_go && !hit[0] &&
             (u_gold.ent_has_buf_q[acc_entry] != u_mut.ent_has_buf_q[acc_entry]));
    end
  end

endmodule
