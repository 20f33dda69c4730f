// ============================================================================
// snd_context_load.v : context choice for every line load
// ============================================================================

module snd_context_load (
    clk,
    rst_n,
    cx_free,
    rd_fill,
    rc_ready,
    rc_entry,
    rc_line,
    rc_buf,
    rc_head,
    rc_len,
    ready_load,
    ready_ctx,
    lone_want,
    dec_entry,
    f3_line,
    lone_load,
    lone_ctx,
    fill_valid,
    fill_id,
    f0_lone,
    f0_has_buf,
    f0_line,
    f0_head,
    f0_len,
    ready_any,
    fill_load,
    fill_ctx,
    hit_want,
    hit_entry,
    req_line,
    hit_buf,
    hit_head,
    hit_len,
    hit_load,
    hit_ctx,
    rd_accept,
    f3_to_ctx,
    f3_ctx,
    f3_poison,
    f3_dirty,
    f3_corrected,
    lb_poison,
    lb_dirty,
    lb_corrected,
    ld_valid,
    ld_entry,
    ld_line,
    ld_head,
    ld_len,
    ld_fetch,
    ln_valid,
    ln_src,
    ln_poison,
    ln_dirty,
    ln_corrected
);

  `include "snd_params.vh"
  `include "snd_ops.vh"
  `include "snd_pipe.vh"

  input wire clk;
  input wire rst_n;

  // Free contexts, with those the encoder empties this cycle
  input wire [CONTEXTS-1:0] cx_free;

  // Bank reads of the fill merge
  input wire [BANKS-1:0] rd_fill;

  // READY candidate
  input wire rc_ready;
  input wire [ENTRY_W-1:0] rc_entry;
  input wire [SUB_LINE_W-1:0] rc_line;
  input wire [BUF_W-1:0] rc_buf;
  input wire [SLOT_W-1:0] rc_head;
  input wire [QLEN_W-1:0] rc_len;
  output wire ready_load;
  output wire [CTX_W-1:0] ready_ctx;

  // Lone read corrected with demand scrub
  input wire lone_want;
  input wire [ENTRY_W-1:0] dec_entry;
  input wire [SUB_LINE_W-1:0] f3_line;
  output wire lone_load;
  output wire [CTX_W-1:0] lone_ctx;

  // Fill entering the decoder
  input wire fill_valid;
  input wire [ENTRY_W-1:0] fill_id;
  input wire f0_lone;
  input wire f0_has_buf;
  input wire [SUB_LINE_W-1:0] f0_line;
  input wire [SLOT_W-1:0] f0_head;
  input wire [QLEN_W-1:0] f0_len;
  input wire ready_any;
  output wire fill_load;
  output wire [CTX_W-1:0] fill_ctx;

  // Accepted hit on a buffered line
  input wire hit_want;
  input wire [ENTRY_W-1:0] hit_entry;
  input wire [SUB_LINE_W-1:0] req_line;
  input wire [BUF_W-1:0] hit_buf;
  input wire [SLOT_W-1:0] hit_head;
  input wire [QLEN_W-1:0] hit_len;
  output wire hit_load;
  output wire [CTX_W-1:0] hit_ctx;
  output wire [BANKS-1:0] rd_accept;

  // Fill leaving the decoder into its reserved context
  input wire f3_to_ctx;
  input wire [CTX_W-1:0] f3_ctx;
  input wire f3_poison;
  input wire f3_dirty;
  input wire f3_corrected;

  // Line buffer flags
  input wire [BUFFERS-1:0] lb_poison;
  input wire [BUFFERS-1:0] lb_dirty;
  input wire [BUFFERS-1:0] lb_corrected;

  // Sequencer commands
  output reg [CONTEXTS-1:0] ld_valid;
  output reg [CONTEXTS*ENTRY_W-1:0] ld_entry;
  output reg [CONTEXTS*SUB_LINE_W-1:0] ld_line;
  output reg [CONTEXTS*SLOT_W-1:0] ld_head;
  output reg [CONTEXTS*QLEN_W-1:0] ld_len;
  output reg [CONTEXTS-1:0] ld_fetch;
  output reg [CONTEXTS-1:0] ln_valid;
  output reg [CONTEXTS*LN_SRC_W-1:0] ln_src;
  output reg [CONTEXTS-1:0] ln_poison;
  output reg [CONTEXTS-1:0] ln_dirty;
  output reg [CONTEXTS-1:0] ln_corrected;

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
  // Contexts: READY load, lone scrub, fill, accept load, in that order
  // ==========================================================================

  integer c;

  // A READY load comes first and depends on registers alone, so that it can
  // fetch the head of its queue in the same cycle. A request for the line
  // being loaded stalls instead of blocking the load.
  wire [BANKS-1:0] rc_bank = {rc_buf[0], !rc_buf[0]};
  wire cb_ok = rc_ready && (cx_free != {CONTEXTS{1'b0}}) && ((rd_fill & rc_bank) == {BANKS{1'b0}});
  wire [CTX_W-1:0] cb_ctx = first_ctx(cx_free);
  wire [CONTEXTS-1:0] cx_free_a = cx_free & ~({{(CONTEXTS - 1) {1'b0}}, cb_ok} << cb_ctx);
  wire [BANKS-1:0] rd_load = rd_fill | (cb_ok ? rc_bank : {BANKS{1'b0}});

  assign ready_load = cb_ok;
  assign ready_ctx  = cb_ctx;

  // Lone read corrected with demand scrub on: the data went to its reorder
  // slot, and the corrected line goes to a context, else a buffer, else the
  // entry reads it again, so that it is written back.
  wire ca_ok = lone_want && (cx_free_a != {CONTEXTS{1'b0}});
  wire [CTX_W-1:0] ca_ctx = first_ctx(cx_free_a);
  wire [CONTEXTS-1:0] cx_free_b = cx_free_a & ~({{(CONTEXTS - 1) {1'b0}}, ca_ok} << ca_ctx);

  assign lone_load = ca_ok;
  assign lone_ctx  = ca_ctx;

  // A fill takes a context when no READY line is waiting for one
  wire cc_ok = fill_valid && !f0_lone && f0_has_buf && !ready_any && (cx_free_b != {CONTEXTS{1'b0}});
  wire [CTX_W-1:0] cc_ctx = first_ctx(cx_free_b);
  wire [CONTEXTS-1:0] cx_free_c = cx_free_b & ~({{(CONTEXTS - 1) {1'b0}}, cc_ok} << cc_ctx);
  wire [CTX_W-1:0] cd_ctx = first_ctx(cx_free_c);
  wire cd_any = (cx_free_c != {CONTEXTS{1'b0}});

  assign fill_load = cc_ok;
  assign fill_ctx  = cc_ctx;

  // A hit on a buffered line loads it into a free context at once
  wire [BANKS-1:0] h_bank = {hit_buf[0], !hit_buf[0]};
  wire cd_ok = hit_want && cd_any && ((rd_load & h_bank) == {BANKS{1'b0}});

  assign hit_load  = cd_ok;
  assign hit_ctx   = cd_ctx;
  assign rd_accept = rd_load | (cd_ok ? h_bank : {BANKS{1'b0}});

  // ==========================================================================
  // Sequencer commands
  // ==========================================================================

  reg [CONTEXTS-1:0] lp_valid_q;
  reg [CONTEXTS-1:0] lp_bank_q;
  reg [CONTEXTS-1:0] lp_poison_q;
  reg [CONTEXTS-1:0] lp_dirty_q;
  reg [CONTEXTS-1:0] lp_corrected_q;

  // A hit load is decided last in the cycle, so the queue of the hit line is
  // the default of every context and the hit does not select it.
  always @(*) begin
    ld_valid     = {CONTEXTS{1'b0}};
    ld_entry     = {(CONTEXTS * ENTRY_W) {1'b0}};
    ld_line      = {(CONTEXTS * SUB_LINE_W) {1'b0}};
    ld_head      = {CONTEXTS{hit_head}};
    ld_len       = {CONTEXTS{hit_len}};
    ld_fetch     = {CONTEXTS{1'b0}};
    ln_valid     = {CONTEXTS{1'b0}};
    ln_src       = {(CONTEXTS * LN_SRC_W) {1'b0}};
    ln_poison    = {CONTEXTS{1'b0}};
    ln_dirty     = {CONTEXTS{1'b0}};
    ln_corrected = {CONTEXTS{1'b0}};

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
      ln_valid[f3_ctx]                  = 1'b1;
      ln_src[f3_ctx*LN_SRC_W+:LN_SRC_W] = LN_FILL;
      ln_poison[f3_ctx]                 = f3_poison;
      ln_dirty[f3_ctx]                  = f3_dirty;
      ln_corrected[f3_ctx]              = f3_corrected;
    end

    // Corrected lone read, loaded with its line and no ops
    if (ca_ok) begin
      ld_valid[ca_ctx]                       = 1'b1;
      ld_entry[ca_ctx*ENTRY_W+:ENTRY_W]      = dec_entry;
      ld_line[ca_ctx*SUB_LINE_W+:SUB_LINE_W] = f3_line;
      ld_head[ca_ctx*SLOT_W+:SLOT_W]         = {SLOT_W{1'b0}};
      ld_len[ca_ctx*QLEN_W+:QLEN_W]          = {QLEN_W{1'b0}};
      ln_valid[ca_ctx]                       = 1'b1;
      ln_src[ca_ctx*LN_SRC_W+:LN_SRC_W]      = LN_FILL;
      ln_dirty[ca_ctx]                       = 1'b1;
      ln_corrected[ca_ctx]                   = 1'b1;
    end

    // READY line from its buffer
    if (cb_ok) begin
      ld_valid[cb_ctx]                       = 1'b1;
      ld_entry[cb_ctx*ENTRY_W+:ENTRY_W]      = rc_entry;
      ld_line[cb_ctx*SUB_LINE_W+:SUB_LINE_W] = rc_line;
      ld_head[cb_ctx*SLOT_W+:SLOT_W]         = rc_head;
      ld_len[cb_ctx*QLEN_W+:QLEN_W]          = rc_len;
      ld_fetch[cb_ctx]                       = 1'b1;
    end

    // Fill entering the decoder
    if (cc_ok) begin
      ld_valid[cc_ctx]                       = 1'b1;
      ld_entry[cc_ctx*ENTRY_W+:ENTRY_W]      = fill_id;
      ld_line[cc_ctx*SUB_LINE_W+:SUB_LINE_W] = f0_line;
      ld_head[cc_ctx*SLOT_W+:SLOT_W]         = f0_head;
      ld_len[cc_ctx*QLEN_W+:QLEN_W]          = f0_len;
    end

    // Hit on a buffered line
    if (cd_ok) begin
      ld_valid[cd_ctx]                       = 1'b1;
      ld_entry[cd_ctx*ENTRY_W+:ENTRY_W]      = hit_entry;
      ld_line[cd_ctx*SUB_LINE_W+:SUB_LINE_W] = req_line;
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
      lp_bank_q[cd_ctx]      <= hit_buf[0];
      lp_poison_q[cd_ctx]    <= lb_poison[hit_buf];
      lp_dirty_q[cd_ctx]     <= lb_dirty[hit_buf];
      lp_corrected_q[cd_ctx] <= lb_corrected[hit_buf];
    end
  end

endmodule
