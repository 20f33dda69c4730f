// ============================================================================
// snd_context_load.v : context choice for every line load
// ============================================================================

module snd_context_load (
    clk,
    rst_n,
    ctx_free,
    rd_fill,
    ready_valid,
    ready_entry,
    ready_line,
    ready_buf,
    ready_head,
    ready_len,
    ready_load,
    ready_ctx,
    lone_want,
    dec_entry,
    line_s3,
    lone_load,
    lone_ctx,
    fill_valid,
    fill_id,
    lone_s0,
    has_buf_s0,
    line_s0,
    head_s0,
    len_s0,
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
    to_ctx_s3,
    ctx_s3,
    poison_s3,
    dirty_s3,
    corrected_s3,
    lb_poison,
    lb_dirty,
    lb_corrected,
    lb_hot,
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
    ln_corrected,
    ln_hot
);

  `include "snd_params.vh"
  `include "snd_ops.vh"
  `include "snd_pipe.vh"

  input wire clk;
  input wire rst_n;

  // Free contexts, with those the encoder empties this cycle
  input wire [CONTEXTS-1:0] ctx_free;

  // Bank reads of the fill merge
  input wire [BANKS-1:0] rd_fill;

  // READY candidate
  input wire ready_valid;
  input wire [ENTRY_W-1:0] ready_entry;
  input wire [SUB_LINE_W-1:0] ready_line;
  input wire [BUF_W-1:0] ready_buf;
  input wire [SLOT_W-1:0] ready_head;
  input wire [QLEN_W-1:0] ready_len;
  output wire ready_load;
  output wire [CTX_W-1:0] ready_ctx;

  // Lone read corrected with demand scrub
  input wire lone_want;
  input wire [ENTRY_W-1:0] dec_entry;
  input wire [SUB_LINE_W-1:0] line_s3;
  output wire lone_load;
  output wire [CTX_W-1:0] lone_ctx;

  // Fill entering the decoder
  input wire fill_valid;
  input wire [ENTRY_W-1:0] fill_id;
  input wire lone_s0;
  input wire has_buf_s0;
  input wire [SUB_LINE_W-1:0] line_s0;
  input wire [SLOT_W-1:0] head_s0;
  input wire [QLEN_W-1:0] len_s0;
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
  input wire to_ctx_s3;
  input wire [CTX_W-1:0] ctx_s3;
  input wire poison_s3;
  input wire dirty_s3;
  input wire corrected_s3;

  // Line buffer flags
  input wire [BUFFERS-1:0] lb_poison;
  input wire [BUFFERS-1:0] lb_dirty;
  input wire [BUFFERS-1:0] lb_corrected;
  input wire [BUFFERS-1:0] lb_hot;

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
  output reg [CONTEXTS-1:0] ln_hot;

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
  wire [BANKS-1:0] cl_ready_bank = {ready_buf[0], !ready_buf[0]};
  wire cl_ready_load = ready_valid && (ctx_free != {CONTEXTS{1'b0}}) && ((rd_fill & cl_ready_bank) == {BANKS{1'b0}});
  wire [CTX_W-1:0] cl_ready_ctx = first_ctx(ctx_free);
  wire [CONTEXTS-1:0] cl_free_after_ready = ctx_free & ~({{(CONTEXTS - 1) {1'b0}}, cl_ready_load} << cl_ready_ctx);
  wire [BANKS-1:0] rd_load = rd_fill | (cl_ready_load ? cl_ready_bank : {BANKS{1'b0}});

  assign ready_load = cl_ready_load;
  assign ready_ctx  = cl_ready_ctx;

  // Lone read corrected with demand scrub on: the data went to its reorder
  // slot, and the corrected line goes to a context, else a buffer, else it
  // stays in the slot until the entry's re-read takes it back, so that it is
  // written back.
  wire cl_lone_load = lone_want && (cl_free_after_ready != {CONTEXTS{1'b0}});
  wire [CTX_W-1:0] cl_lone_ctx = first_ctx(cl_free_after_ready);
  wire [CONTEXTS-1:0] cl_free_after_lone = cl_free_after_ready &
      ~({{(CONTEXTS - 1) {1'b0}}, cl_lone_load} << cl_lone_ctx);

  assign lone_load = cl_lone_load;
  assign lone_ctx  = cl_lone_ctx;

  // A fill takes a context when no READY line is waiting for one. Any fill
  // keeps its context from a hit in that cycle, because whether the fill is
  // lone or buffered comes from the entry table late in the cycle, and the
  // hit's load reaches the buffer release and the buffer pick.
  wire cl_fill_claim = fill_valid && !ready_any && (cl_free_after_lone != {CONTEXTS{1'b0}});
  wire cl_fill_load = cl_fill_claim && !lone_s0 && has_buf_s0;
  wire [CTX_W-1:0] cl_fill_ctx = first_ctx(cl_free_after_lone);
  wire [CONTEXTS-1:0] cl_free_after_fill = cl_free_after_lone &
      ~({{(CONTEXTS - 1) {1'b0}}, cl_fill_claim} << cl_fill_ctx);
  wire [CTX_W-1:0] cl_hit_ctx = first_ctx(cl_free_after_fill);
  wire cl_hit_free_any = (cl_free_after_fill != {CONTEXTS{1'b0}});

  assign fill_load = cl_fill_load;
  assign fill_ctx  = cl_fill_ctx;

  // A hit on a buffered line loads it into a free context at once
  wire [BANKS-1:0] cl_hit_bank = {hit_buf[0], !hit_buf[0]};
  wire cl_hit_load = hit_want && cl_hit_free_any && ((rd_load & cl_hit_bank) == {BANKS{1'b0}});

  assign hit_load  = cl_hit_load;
  assign hit_ctx   = cl_hit_ctx;
  assign rd_accept = rd_load | (cl_hit_load ? cl_hit_bank : {BANKS{1'b0}});

  // ==========================================================================
  // Sequencer commands
  // ==========================================================================

  reg [CONTEXTS-1:0] cl_buffered_valid_q;
  reg [CONTEXTS-1:0] cl_buffered_bank_q;
  reg [CONTEXTS-1:0] cl_buffered_poison_q;
  reg [CONTEXTS-1:0] cl_buffered_dirty_q;
  reg [CONTEXTS-1:0] cl_buffered_corrected_q;
  reg [CONTEXTS-1:0] cl_buffered_hot_q;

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
    ln_hot       = {CONTEXTS{1'b0}};

    // Lines read from a buffer last cycle
    for (c = 0; c < CONTEXTS; c = c + 1) begin
      if (cl_buffered_valid_q[c]) begin
        ln_valid[c]                  = 1'b1;
        ln_src[c*LN_SRC_W+:LN_SRC_W] = cl_buffered_bank_q[c] ? LN_BANK1 : LN_BANK0;
        ln_poison[c]                 = cl_buffered_poison_q[c];
        ln_dirty[c]                  = cl_buffered_dirty_q[c];
        ln_corrected[c]              = cl_buffered_corrected_q[c];
        ln_hot[c]                    = cl_buffered_hot_q[c];
      end
    end

    // Fill into its reserved context
    if (to_ctx_s3) begin
      ln_valid[ctx_s3]                  = 1'b1;
      ln_src[ctx_s3*LN_SRC_W+:LN_SRC_W] = LN_FILL;
      ln_poison[ctx_s3]                 = poison_s3;
      ln_dirty[ctx_s3]                  = dirty_s3;
      ln_corrected[ctx_s3]              = corrected_s3;
    end

    // Corrected lone read, loaded with its line and no ops
    if (cl_lone_load) begin
      ld_valid[cl_lone_ctx]                       = 1'b1;
      ld_entry[cl_lone_ctx*ENTRY_W+:ENTRY_W]      = dec_entry;
      ld_line[cl_lone_ctx*SUB_LINE_W+:SUB_LINE_W] = line_s3;
      ld_head[cl_lone_ctx*SLOT_W+:SLOT_W]         = {SLOT_W{1'b0}};
      ld_len[cl_lone_ctx*QLEN_W+:QLEN_W]          = {QLEN_W{1'b0}};
      ln_valid[cl_lone_ctx]                       = 1'b1;
      ln_src[cl_lone_ctx*LN_SRC_W+:LN_SRC_W]      = LN_FILL;
      ln_dirty[cl_lone_ctx]                       = 1'b1;
      ln_corrected[cl_lone_ctx]                   = 1'b1;
    end

    // READY line from its buffer
    if (cl_ready_load) begin
      ld_valid[cl_ready_ctx]                       = 1'b1;
      ld_entry[cl_ready_ctx*ENTRY_W+:ENTRY_W]      = ready_entry;
      ld_line[cl_ready_ctx*SUB_LINE_W+:SUB_LINE_W] = ready_line;
      ld_head[cl_ready_ctx*SLOT_W+:SLOT_W]         = ready_head;
      ld_len[cl_ready_ctx*QLEN_W+:QLEN_W]          = ready_len;
      ld_fetch[cl_ready_ctx]                       = 1'b1;
    end

    // Fill entering the decoder
    if (cl_fill_load) begin
      ld_valid[cl_fill_ctx]                       = 1'b1;
      ld_entry[cl_fill_ctx*ENTRY_W+:ENTRY_W]      = fill_id;
      ld_line[cl_fill_ctx*SUB_LINE_W+:SUB_LINE_W] = line_s0;
      ld_head[cl_fill_ctx*SLOT_W+:SLOT_W]         = head_s0;
      ld_len[cl_fill_ctx*QLEN_W+:QLEN_W]          = len_s0;
    end

    // Hit on a buffered line
    if (cl_hit_load) begin
      ld_valid[cl_hit_ctx]                       = 1'b1;
      ld_entry[cl_hit_ctx*ENTRY_W+:ENTRY_W]      = hit_entry;
      ld_line[cl_hit_ctx*SUB_LINE_W+:SUB_LINE_W] = req_line;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cl_buffered_valid_q <= {CONTEXTS{1'b0}};
    end else begin
      cl_buffered_valid_q <= ({CONTEXTS{cl_ready_load}} & ({{(CONTEXTS - 1) {1'b0}}, 1'b1} << cl_ready_ctx)) |
          ({CONTEXTS{cl_hit_load}} & ({{(CONTEXTS - 1) {1'b0}}, 1'b1} << cl_hit_ctx));
    end
  end

  always @(posedge clk) begin
    if (cl_ready_load) begin
      cl_buffered_bank_q[cl_ready_ctx]      <= ready_buf[0];
      cl_buffered_poison_q[cl_ready_ctx]    <= lb_poison[ready_buf];
      cl_buffered_dirty_q[cl_ready_ctx]     <= lb_dirty[ready_buf];
      cl_buffered_corrected_q[cl_ready_ctx] <= lb_corrected[ready_buf];
      cl_buffered_hot_q[cl_ready_ctx]       <= lb_hot[ready_buf];
    end
    if (cl_hit_load) begin
      cl_buffered_bank_q[cl_hit_ctx]      <= hit_buf[0];
      cl_buffered_poison_q[cl_hit_ctx]    <= lb_poison[hit_buf];
      cl_buffered_dirty_q[cl_hit_ctx]     <= lb_dirty[hit_buf];
      cl_buffered_corrected_q[cl_hit_ctx] <= lb_corrected[hit_buf];
      cl_buffered_hot_q[cl_hit_ctx]       <= lb_hot[hit_buf];
    end
  end

endmodule
