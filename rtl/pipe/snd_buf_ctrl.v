// ============================================================================
// snd_buf_ctrl.v : buffer allocation, idle timers and write-back hand-off
// ============================================================================

module snd_buf_ctrl (
    clk,
    rst_n,
    cfg_strict,
    cfg_wb_delay,
    low_entries,
    alloc_mask,
    alloc_bank,
    alloc_owner0,
    alloc_owner1,
    rel_mask,
    idle_set,
    idle_clr,
    idle_restart,
    bank_has,
    bank_has_next,
    pick0,
    pick1,
    wb_now,
    req_valid,
    req_line,
    wb_cand_entry,
    wb_cand_line,
    rd_busy,
    wp_ready,
    wp_index,
    wb_go,
    wb_rd_go,
    wb_rd_buf,
    seq_state,
    seq_line,
    seq_poison,
    seq_hot,
    end_wb,
    end_wb_id,
    lb_poison,
    lb_hot,
    wb_cap_valid,
    wb_cap_bank,
    enc_valid,
    enc_from_bank,
    enc_ctx,
    enc_poison,
    enc_hot,
    enc_id,
    enc_line,
    enc_take,
    wr_sent
);

  `include "snd_params.vh"
  `include "snd_ops.vh"
  `include "snd_pipe.vh"

  input wire clk;
  input wire rst_n;
  input wire cfg_strict;
  input wire [WB_DELAY_W-1:0] cfg_wb_delay;
  input wire low_entries;

  // Allocation, at most one buffer per bank and cycle
  input wire [BUFFERS-1:0] alloc_mask;
  input wire [BANKS-1:0] alloc_bank;
  input wire [ENTRY_W-1:0] alloc_owner0;
  input wire [ENTRY_W-1:0] alloc_owner1;
  input wire [BUFFERS-1:0] rel_mask;
  input wire [BUFFERS-1:0] idle_set;
  input wire [BUFFERS-1:0] idle_clr;
  input wire [BUFFERS-1:0] idle_restart;
  output wire [BANKS-1:0] bank_has;
  output wire [BANKS-1:0] bank_has_next;
  output wire [BUF_W-1:0] pick0;
  output wire [BUF_W-1:0] pick1;
  output wire wb_now;

  // IDLE write-back
  input wire req_valid;
  input wire [SUB_LINE_W-1:0] req_line;
  output wire [ENTRY_W-1:0] wb_cand_entry;
  input wire [SUB_LINE_W-1:0] wb_cand_line;
  input wire [BANKS-1:0] rd_busy;
  input wire wp_ready;
  input wire [WP_W-1:0] wp_index;
  output wire wb_go;
  output wire wb_rd_go;
  output wire [BUF_W-1:0] wb_rd_buf;

  // Encoder
  input wire [CONTEXTS*CTX_ST_W-1:0] seq_state;
  input wire [CONTEXTS*SUB_LINE_W-1:0] seq_line;
  input wire [CONTEXTS-1:0] seq_poison;
  input wire [CONTEXTS-1:0] seq_hot;
  input wire [CONTEXTS-1:0] end_wb;
  input wire [WP_W-1:0] end_wb_id;
  input wire [BUFFERS-1:0] lb_poison;
  input wire [BUFFERS-1:0] lb_hot;
  output wire wb_cap_valid;
  output wire wb_cap_bank;
  output wire enc_valid;
  output wire enc_from_bank;
  output wire [CTX_W-1:0] enc_ctx;
  output wire enc_poison;
  output wire enc_hot;
  output wire [WP_W-1:0] enc_id;
  output wire [SUB_LINE_W-1:0] enc_line;
  output reg [CONTEXTS-1:0] enc_take;
  input wire wr_sent;

  localparam [FREE_CNT_W-1:0] LOW_MARK = BUF_LOW_MARK + BANKS;
  localparam [FREE_CNT_W-1:0] ALL_BUFFERS = BUFFERS;
  localparam [WSLOT_W-1:0] WSLOTS = WRQ_DEPTH;
  localparam [IDLE_CNT_W-1:0] IDLE_MAX = {IDLE_CNT_W{1'b1}};

  function [ROW_W-1:0] first_row;
    input [ROWS-1:0] vec;
    integer i;
    begin
      first_row = {ROW_W{1'b0}};
      for (i = ROWS - 1; i >= 0; i = i - 1) begin
        if (vec[i]) begin
          first_row = i[ROW_W-1:0];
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
  // Free buffers
  // ==========================================================================

  reg     [   BUFFERS-1:0] bc_free_q;
  reg     [FREE_CNT_W-1:0] bc_free_cnt_q;
  reg     [   BUFFERS-1:0] bc_alloc_q;
  reg     [   BUFFERS-1:0] bc_rel_q;
  reg     [FREE_CNT_W-1:0] bc_free_cnt;
  reg     [ REL_CNT_W-1:0] bc_rel_cnt;
  reg     [   BUFFERS-1:0] bc_idle_q;
  reg     [IDLE_CNT_W-1:0] bc_idle_cnt_q [0:BUFFERS-1];
  reg     [   BUFFERS-1:0] bc_restart_q;
  reg     [   ENTRY_W-1:0] bc_owner_q    [0:BUFFERS-1];
  reg     [      ROWS-1:0] bc_free_even;
  reg     [      ROWS-1:0] bc_free_odd;

  integer                  r;
  always @(*) begin
    for (r = 0; r < ROWS; r = r + 1) begin
      bc_free_even[r] = bc_free_q[2*r];
      bc_free_odd[r]  = bc_free_q[2*r+1];
    end
  end

  // The count is updated a cycle late from the registered allocation and
  // release masks, so that no adder sits behind the accept decision. The
  // watermark compares the late count against a mark raised by one cycle's
  // allocations, one per bank, so it is never late and at most early.
  reg [ROWS-1:0] bc_alloc_even;
  reg [ROWS-1:0] bc_alloc_odd;
  always @(*) begin
    bc_rel_cnt = 4'd0;
    for (r = 0; r < BUFFERS; r = r + 1) begin
      bc_rel_cnt = bc_rel_cnt + {3'b000, bc_rel_q[r]};
    end
    for (r = 0; r < ROWS; r = r + 1) begin
      bc_alloc_even[r] = bc_alloc_q[2*r];
      bc_alloc_odd[r]  = bc_alloc_q[2*r+1];
    end
    bc_free_cnt = bc_free_cnt_q + {{(FREE_CNT_W - 4) {1'b0}}, bc_rel_cnt} -
        {{(FREE_CNT_W - 1) {1'b0}}, (bc_alloc_even != {ROWS{1'b0}})} -
        {{(FREE_CNT_W - 1) {1'b0}}, (bc_alloc_odd != {ROWS{1'b0}})};
  end

  // Next free buffer of each bank, registered with its valid flag, so that
  // the allocations of the accept decision start from flops. A bank
  // allocates only its pick, so the next pick is the first free buffer of
  // the mask with or without the pick, and with this cycle's releases.
  reg [ROWS-1:0] bc_rel_even;
  reg [ROWS-1:0] bc_rel_odd;
  reg [BANKS-1:0] bc_has_q;
  reg [ROW_W-1:0] bc_pick_even_q;
  reg [ROW_W-1:0] bc_pick_odd_q;

  wire [ROWS-1:0] bc_row_one = {{(ROWS - 1) {1'b0}}, 1'b1};
  wire [ROWS-1:0] bc_kept_even = (bc_free_even & ~(bc_row_one << bc_pick_even_q)) | bc_rel_even;
  wire [ROWS-1:0] bc_kept_odd = (bc_free_odd & ~(bc_row_one << bc_pick_odd_q)) | bc_rel_odd;
  wire [ROWS-1:0] bc_all_even = bc_free_even | bc_rel_even;
  wire [ROWS-1:0] bc_all_odd = bc_free_odd | bc_rel_odd;

  wire [BANKS-1:0] bc_has_next = {
    alloc_bank[1] ? (bc_kept_odd != {ROWS{1'b0}}) : (bc_all_odd != {ROWS{1'b0}}),
    alloc_bank[0] ? (bc_kept_even != {ROWS{1'b0}}) : (bc_all_even != {ROWS{1'b0}})
  };
  wire [ROW_W-1:0] bc_pick_even_next = alloc_bank[0] ? first_row(bc_kept_even) : first_row(bc_all_even);
  wire [ROW_W-1:0] bc_pick_odd_next = alloc_bank[1] ? first_row(bc_kept_odd) : first_row(bc_all_odd);

  assign bank_has = bc_has_q;
  assign bank_has_next = bc_has_next;
  assign pick0 = {bc_pick_even_q, 1'b0};
  assign pick1 = {bc_pick_odd_q, 1'b1};
  assign wb_now = cfg_strict || (cfg_wb_delay == {WB_DELAY_W{1'b0}}) || (bc_free_cnt_q < LOW_MARK) || low_entries;

  // ==========================================================================
  // IDLE lines due for write-back
  // ==========================================================================

  // An idle count restarts one cycle after its event, from 1, to keep the
  // counters off the accept decision. In that cycle the old count is not
  // looked at, which keeps the write-back timing exact.
  reg [BUFFERS-1:0] bc_due_v;
  integer b;
  always @(*) begin
    for (b = 0; b < BUFFERS; b = b + 1) begin
      bc_due_v[b] = bc_idle_q[b] && (wb_now || (!bc_restart_q[b] && (bc_idle_cnt_q[b] >= cfg_wb_delay)));
    end
  end

  wire             bc_pick_valid;
  wire [BUF_W-1:0] bc_pick;
  reg              bc_cand_valid_q;
  reg  [BUF_W-1:0] bc_cand_q;

  snd_rr_pick #(
      .N(BUFFERS),
      .W(BUF_W)
  ) u_wb_pick (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (bc_due_v),
      .advance(1'b1),
      .valid  (bc_pick_valid),
      .index  (bc_pick)
  );

  // Write-out slots: the scheduler interface queue never refuses a line,
  // because one is reserved before the line goes to the encoder.
  reg     [   WSLOT_W-1:0] bc_wslots_q;
  reg                      bc_wbp_valid_q;
  reg     [     BUF_W-1:0] bc_wbp_buf_q;
  reg     [   ENTRY_W-1:0] bc_wbp_id_q;
  reg     [SUB_LINE_W-1:0] bc_wbp_line_q;
  reg                      bc_wbr_valid_q;
  reg                      bc_wbr_bank_q;
  reg                      bc_wbr_poison_q;
  reg                      bc_wbr_hot_q;
  reg     [   ENTRY_W-1:0] bc_wbr_id_q;
  reg     [SUB_LINE_W-1:0] bc_wbr_line_q;
  reg                      bc_wbe_valid_q;
  reg                      bc_wbe_poison_q;
  reg                      bc_wbe_hot_q;
  reg     [   ENTRY_W-1:0] bc_wbe_id_q;
  reg     [   ENTRY_W-1:0] bc_ctx_id_q     [0:CONTEXTS-1];
  reg     [SUB_LINE_W-1:0] bc_wbe_line_q;

  // Encoder: a line captured from a buffer goes first. The bank output is
  // registered before the encoder, whose check symbols are combinational.
  reg     [  CONTEXTS-1:0] bc_ctx_wb;
  integer                  c;
  always @(*) begin
    for (c = 0; c < CONTEXTS; c = c + 1) begin
      bc_ctx_wb[c] = (seq_state[c*CTX_ST_W+:CTX_ST_W] == CTX_WB);
    end
  end

  wire               bc_ctx_go = !bc_wbe_valid_q && (bc_ctx_wb != {CONTEXTS{1'b0}}) && (bc_wslots_q != {WSLOT_W{1'b0}});
  wire [  CTX_W-1:0] bc_ctx = first_ctx(bc_ctx_wb);
  wire [WSLOT_W-1:0] bc_slots_left = bc_wslots_q - {{(WSLOT_W - 1) {1'b0}}, bc_ctx_go};

  // The same-line check keeps a request accepted this cycle from landing on
  // a line whose write-back is being decided.
  assign wb_cand_entry = bc_owner_q[bc_cand_q];
  assign wb_go = bc_cand_valid_q && bc_due_v[bc_cand_q] && !bc_wbp_valid_q &&
      !(req_valid && (req_line == wb_cand_line)) && (bc_slots_left != {WSLOT_W{1'b0}}) && wp_ready;

  // The read waits for a bank port the fills and loads leave free
  wire [BANKS-1:0] bc_wbp_bank = {bc_wbp_buf_q[0], !bc_wbp_buf_q[0]};
  assign wb_rd_go      = bc_wbp_valid_q && ((rd_busy & bc_wbp_bank) == 2'b00);
  assign wb_rd_buf     = bc_wbp_buf_q;

  assign wb_cap_valid  = bc_wbr_valid_q;
  assign wb_cap_bank   = bc_wbr_bank_q;
  assign enc_valid     = bc_wbe_valid_q || bc_ctx_go;
  assign enc_from_bank = bc_wbe_valid_q;
  assign enc_ctx       = bc_ctx;
  assign enc_poison    = bc_wbe_valid_q ? bc_wbe_poison_q : seq_poison[bc_ctx];
  assign enc_hot       = bc_wbe_valid_q ? bc_wbe_hot_q : seq_hot[bc_ctx];
  assign enc_id        = bc_wbe_valid_q ? bc_wbe_id_q : bc_ctx_id_q[bc_ctx];
  assign enc_line      = bc_wbe_valid_q ? bc_wbe_line_q : seq_line[bc_ctx*SUB_LINE_W+:SUB_LINE_W];

  always @(*) begin
    enc_take = {CONTEXTS{1'b0}};
    if (bc_ctx_go) begin
      enc_take[bc_ctx] = 1'b1;
    end
  end

  // ==========================================================================
  // State
  // ==========================================================================

  wire [BUFFERS-1:0] bc_one = {{(BUFFERS - 1) {1'b0}}, 1'b1};
  wire [BUFFERS-1:0] bc_rel_all = rel_mask | (wb_rd_go ? (bc_one << bc_wbp_buf_q) : {BUFFERS{1'b0}});
  wire [BUFFERS-1:0] bc_idle_off = idle_clr | (wb_go ? (bc_one << bc_cand_q) : {BUFFERS{1'b0}}) | bc_rel_all;

  always @(*) begin
    for (r = 0; r < ROWS; r = r + 1) begin
      bc_rel_even[r] = bc_rel_all[2*r];
      bc_rel_odd[r]  = bc_rel_all[2*r+1];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bc_free_q       <= {BUFFERS{1'b1}};
      bc_has_q        <= {BANKS{1'b1}};
      bc_pick_even_q  <= {ROW_W{1'b0}};
      bc_pick_odd_q   <= {ROW_W{1'b0}};
      bc_free_cnt_q   <= ALL_BUFFERS;
      bc_alloc_q      <= {BUFFERS{1'b0}};
      bc_rel_q        <= {BUFFERS{1'b0}};
      bc_idle_q       <= {BUFFERS{1'b0}};
      bc_restart_q    <= {BUFFERS{1'b0}};
      bc_cand_valid_q <= 1'b0;
      bc_wbp_valid_q  <= 1'b0;
      bc_wbr_valid_q  <= 1'b0;
      bc_wbe_valid_q  <= 1'b0;
      bc_wslots_q     <= WSLOTS;
    end else begin
      bc_free_q       <= (bc_free_q & ~alloc_mask) | bc_rel_all;
      bc_has_q        <= bc_has_next;
      bc_pick_even_q  <= bc_pick_even_next;
      bc_pick_odd_q   <= bc_pick_odd_next;
      bc_free_cnt_q   <= bc_free_cnt;
      bc_alloc_q      <= alloc_mask;
      bc_rel_q        <= bc_rel_all;
      bc_idle_q       <= (bc_idle_q & ~bc_idle_off) | idle_set;
      bc_restart_q    <= idle_set | idle_restart;
      bc_cand_valid_q <= bc_pick_valid;
      if (wb_go) begin
        bc_wbp_valid_q <= 1'b1;
      end else if (wb_rd_go) begin
        bc_wbp_valid_q <= 1'b0;
      end
      bc_wbr_valid_q <= wb_rd_go;
      bc_wbe_valid_q <= bc_wbr_valid_q;
      bc_wslots_q    <= bc_wslots_q - {{(WSLOT_W - 1) {1'b0}}, bc_ctx_go} - {{(WSLOT_W - 1) {1'b0}}, wb_go} +
          {{(WSLOT_W - 1) {1'b0}}, wr_sent};
    end
  end

  always @(posedge clk) begin
    for (b = 0; b < BUFFERS; b = b + 1) begin
      if (bc_restart_q[b]) begin
        bc_idle_cnt_q[b] <= {{(IDLE_CNT_W - 1) {1'b0}}, 1'b1};
      end else if (bc_idle_cnt_q[b] != IDLE_MAX) begin
        bc_idle_cnt_q[b] <= bc_idle_cnt_q[b] + 1'b1;
      end
      if (alloc_mask[b]) begin
        bc_owner_q[b] <= b[0] ? alloc_owner1 : alloc_owner0;
      end
    end
    bc_cand_q <= bc_pick;
    for (c = 0; c < CONTEXTS; c = c + 1) begin
      if (end_wb[c]) begin
        bc_ctx_id_q[c] <= end_wb_id;
      end
    end
    if (wb_go) begin
      bc_wbp_buf_q  <= bc_cand_q;
      bc_wbp_id_q   <= wp_index;
      bc_wbp_line_q <= wb_cand_line;
    end
    if (wb_rd_go) begin
      bc_wbr_bank_q   <= bc_wbp_buf_q[0];
      bc_wbr_poison_q <= lb_poison[bc_wbp_buf_q];
      bc_wbr_hot_q    <= lb_hot[bc_wbp_buf_q];
      bc_wbr_id_q     <= bc_wbp_id_q;
      bc_wbr_line_q   <= bc_wbp_line_q;
    end
    if (bc_wbr_valid_q) begin
      bc_wbe_poison_q <= bc_wbr_poison_q;
      bc_wbe_hot_q    <= bc_wbr_hot_q;
      bc_wbe_id_q     <= bc_wbr_id_q;
      bc_wbe_line_q   <= bc_wbr_line_q;
    end
  end

endmodule
