// ============================================================================
// snd_vec_operand.v : vector operand prefetch from the write data store
// ============================================================================

module snd_vec_operand (
    clk,
    rst_n,
    head_want,
    head_store,
    write_head,
    first_valid,
    first_ctx,
    first_store,
    issue_valid,
    issue_ctx,
    ready,
    rd_valid,
    rd_idx,
    rd_data,
    operand
);

  `include "snd_params.vh"

  input wire clk;
  input wire rst_n;

  // Context heads
  input wire [CONTEXTS-1:0] head_want;
  input wire [CONTEXTS*STORE_W-1:0] head_store;
  input wire write_head;

  // Vector op landing from the pool into an empty op queue
  input wire first_valid;
  input wire [CTX_W-1:0] first_ctx;
  input wire [STORE_W-1:0] first_store;

  // Issue of a vector op
  input wire issue_valid;
  input wire [CTX_W-1:0] issue_ctx;
  output wire [CONTEXTS-1:0] ready;

  // Store read
  output wire rd_valid;
  output wire [STORE_W-1:0] rd_idx;
  input wire [LINE_W-1:0] rd_data;

  // Operand of the vector op in the execute stage
  output wire [LINE_W-1:0] operand;

  // ==========================================================================
  // Prefetch pick
  // ==========================================================================

  reg [CONTEXTS-1:0] vo_held_q;
  reg vo_land_q;
  reg [CTX_W-1:0] vo_land_ctx_q;
  reg [LINE_W-1:0] vo_line_q[0:CONTEXTS-1];
  reg [LINE_W-1:0] vo_operand_q;

  wire [CONTEXTS-1:0] vo_land = {CONTEXTS{vo_land_q}} & ({{(CONTEXTS - 1) {1'b0}}, 1'b1} << vo_land_ctx_q);

  // A write at the head of any context keeps the read port for the issue
  // stage, so prefetches never hold partial writes back.
  wire [CONTEXTS-1:0] vo_want = head_want & ~vo_held_q & ~vo_land & {CONTEXTS{!write_head}};
  wire [CONTEXTS-1:0] vo_pick;
  reg [CTX_W-1:0] vo_pick_ctx;

  // The first op of a turn reads its operand in the cycle it lands from the
  // pool, ahead of the heads already waiting, so that a vector op on a fill
  // is ready when its line leaves the decoder.
  wire vo_first = first_valid && !write_head;
  wire [CTX_W-1:0] vo_read_ctx = vo_first ? first_ctx : vo_pick_ctx;

  snd_rr_arbiter #(
      .N(CONTEXTS)
  ) u_pick (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (vo_want),
      .advance(!vo_first),
      .grant  (vo_pick)
  );

  integer c;
  always @(*) begin
    vo_pick_ctx = {CTX_W{1'b0}};
    for (c = 0; c < CONTEXTS; c = c + 1) begin
      if (vo_pick[c]) begin
        vo_pick_ctx = c[CTX_W-1:0];
      end
    end
  end

  assign rd_valid = vo_first || (vo_want != {CONTEXTS{1'b0}});
  assign rd_idx   = vo_first ? first_store : head_store[vo_pick_ctx*STORE_W+:STORE_W];
  assign ready    = vo_held_q | vo_land;

  // ==========================================================================
  // Held operands
  // ==========================================================================

  // An operand landing in the cycle its op issues goes straight to the
  // execute stage, else it waits in its context's register.
  wire vo_issue_land = issue_valid && vo_land[issue_ctx];
  wire [CONTEXTS-1:0] vo_issue = {CONTEXTS{issue_valid}} & ({{(CONTEXTS - 1) {1'b0}}, 1'b1} << issue_ctx);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vo_held_q <= {CONTEXTS{1'b0}};
      vo_land_q <= 1'b0;
    end else begin
      vo_held_q <= (vo_held_q | vo_land) & ~vo_issue;
      vo_land_q <= rd_valid;
    end
  end

  always @(posedge clk) begin
    vo_land_ctx_q <= vo_read_ctx;
    if (vo_land_q && !vo_issue_land) begin
      vo_line_q[vo_land_ctx_q] <= rd_data;
    end
    if (issue_valid) begin
      vo_operand_q <= vo_issue_land ? rd_data : vo_line_q[issue_ctx];
    end
  end

  assign operand = vo_operand_q;

endmodule
