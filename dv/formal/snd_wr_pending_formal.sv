// ============================================================================
// snd_wr_pending_formal.sv : formal wrapper of the write-pending table
// ============================================================================

module snd_wr_pending_formal (
    clk,
    rst_n,
    req_line,
    a_want,
    a_take,
    a_line,
    b_take,
    b_line,
    done_valid,
    done_id
);

  `include "snd_params.vh"
  `include "snd_ops.vh"
  `include "snd_pipe.vh"

  localparam COUNT_W = WP_W + 1;

  input logic clk;
  input logic rst_n;
  input logic [SUB_LINE_W-1:0] req_line;
  input logic a_want;
  input logic a_take;
  input logic [SUB_LINE_W-1:0] a_line;
  input logic b_take;
  input logic [SUB_LINE_W-1:0] b_line;
  input logic done_valid;
  input logic [WP_W-1:0] done_id;

  logic hit;
  logic [WP_W-1:0] hit_index;
  logic hit_done;
  logic a_ready;
  logic [WP_W-1:0] a_index;
  logic b_ready;
  logic [WP_W-1:0] b_index;
  logic [WP_SLOTS-1:0] busy;

  snd_wr_pending u_wr_pending (
      .clk       (clk),
      .rst_n     (rst_n),
      .req_line  (req_line),
      .hit       (hit),
      .hit_index (hit_index),
      .hit_done  (hit_done),
      .a_want    (a_want),
      .a_ready   (a_ready),
      .a_index   (a_index),
      .a_take    (a_take),
      .a_line    (a_line),
      .b_ready   (b_ready),
      .b_index   (b_index),
      .b_take    (b_take),
      .b_line    (b_line),
      .done_valid(done_valid),
      .done_id   (done_id),
      .busy      (busy)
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
  // Two slots of any value, fixed over the trace
  // --------------------------------------------------------------------------

  logic [WP_W-1:0] slot_i;
  logic [WP_W-1:0] slot_j;

  always @(posedge clk) begin
    slot_i <= slot_i;
    slot_j <= slot_j;
  end

  wire [SUB_LINE_W-1:0] line_i = u_wr_pending.wp_line_q[slot_i];
  wire [SUB_LINE_W-1:0] line_j = u_wr_pending.wp_line_q[slot_j];

  // --------------------------------------------------------------------------
  // Lines held by busy slots
  // --------------------------------------------------------------------------

  logic [WP_SLOTS-1:0] a_held;
  logic [WP_SLOTS-1:0] b_held;

  for (genvar i = 0; i < WP_SLOTS; i++) begin : g_slot
    assign a_held[i] = busy[i] && (u_wr_pending.wp_line_q[i] == a_line);
    assign b_held[i] = busy[i] && (u_wr_pending.wp_line_q[i] == b_line);
  end

  // --------------------------------------------------------------------------
  // Obligations of the tracker
  // --------------------------------------------------------------------------

  // A slot is taken only while offered, with port a asking for it, and only
  // for a line that has no write in flight. A completion names a busy slot.
  always @(*) begin
    if (rst_n && a_take) assume (a_want && a_ready && (a_held == '0));
    if (rst_n && b_take) assume (b_ready && (b_held == '0));
    if (rst_n && a_take && b_take) assume (a_line != b_line);
    if (rst_n && done_valid) assume (busy[done_id]);
  end

  // --------------------------------------------------------------------------
  // Writes in flight
  // --------------------------------------------------------------------------

  logic [COUNT_W-1:0] taken_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      taken_q <= '0;
    end else begin
      taken_q <= taken_q + COUNT_W'(a_take) + COUNT_W'(b_take) - COUNT_W'(done_valid);
    end
  end

  // --------------------------------------------------------------------------
  // Properties
  // --------------------------------------------------------------------------

  f_wp_hit_done : assert property (@(posedge clk) !rst_n || (hit_done == (hit && done_valid && (done_id == hit_index))));
  f_wp_take_free_a : assert property (@(posedge clk) !rst_n || !a_take || !busy[a_index]);
  f_wp_take_free_b : assert property (@(posedge clk) !rst_n || !b_take || !busy[b_index]);
  f_wp_take_apart : assert property (@(posedge clk) !rst_n || !(a_take && b_take) || (a_index != b_index));
  f_wp_count : assert property (@(posedge clk) !rst_n || COUNT_W'($countones(busy)) == taken_q);
  f_wp_unique : assert property (@(posedge clk) !rst_n || (slot_i == slot_j) || !busy[slot_i] || !busy[slot_j] ||
      (line_i != line_j));

endmodule
