// ============================================================================
// snd_wr_pending_fv_chk.sv : write-pending table checks of the proofs
// ============================================================================

module snd_wr_pending_fv_chk #(
    parameter int SLOTS  = 128,
    parameter int SLOT_W = 7,
    parameter int LINE_W = 33
) (
    input logic              clk,
    input logic              rst_n,
    input logic [LINE_W-1:0] req_line,
    input logic              hit,
    input logic [SLOT_W-1:0] hit_index,
    input logic              a_want,
    input logic              a_ready,
    input logic [SLOT_W-1:0] a_index,
    input logic              a_take,
    input logic [LINE_W-1:0] a_line,
    input logic              b_ready,
    input logic [SLOT_W-1:0] b_index,
    input logic              b_take,
    input logic [LINE_W-1:0] b_line,
    input logic              done_valid,
    input logic [SLOT_W-1:0] done_id,
    input logic              hit_done,
    input logic [ SLOTS-1:0] busy
);

  localparam int COUNT_W = SLOT_W + 1;

  // --------------------------------------------------------------------------
  // Lines of the busy slots
  // --------------------------------------------------------------------------

  logic [ LINE_W-1:0] line_q   [SLOTS];
  logic [ SLOTS-1:0] a_held;
  logic [ SLOTS-1:0] b_held;
  logic [ SLOTS-1:0] req_match;
  logic [COUNT_W-1:0] taken_q;

  always @(posedge clk) begin
    if (a_take) line_q[a_index] <= a_line;
    if (b_take) line_q[b_index] <= b_line;
  end

  always_comb begin
    for (int i = 0; i < SLOTS; i++) begin
      a_held[i]    = busy[i] && (line_q[i] == a_line);
      b_held[i]    = busy[i] && (line_q[i] == b_line);
      req_match[i] = busy[i] && (line_q[i] == req_line);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      taken_q <= '0;
    end else begin
      taken_q <= taken_q + COUNT_W'(a_take) + COUNT_W'(b_take) - COUNT_W'(done_valid);
    end
  end

  // --------------------------------------------------------------------------
  // Obligations of the tracker, assumed by the proof
  // --------------------------------------------------------------------------

  a_wp_take_ready : assert property (@(posedge clk) disable iff (!rst_n)
      (!a_take || (a_want && a_ready)) && (!b_take || b_ready))
  else $error("snd_wr_pending_fv_chk %m: slot taken while not offered");

  a_wp_take_new_line : assert property (@(posedge clk) disable iff (!rst_n)
      (!a_take || (a_held == '0)) && (!b_take || (b_held == '0)) && (!(a_take && b_take) || (a_line != b_line)))
  else $error("snd_wr_pending_fv_chk %m: write-back of a line whose write is in flight");

  a_wp_done_busy : assert property (@(posedge clk) disable iff (!rst_n) done_valid |-> busy[done_id])
  else $error("snd_wr_pending_fv_chk %m: completion of idle slot %0d", done_id);

  // --------------------------------------------------------------------------
  // Proved properties
  // --------------------------------------------------------------------------

  a_wp_take_free : assert property (@(posedge clk) disable iff (!rst_n)
      (!a_take || !busy[a_index]) && (!b_take || !busy[b_index]) && (!(a_take && b_take) || (a_index != b_index)))
  else $error("snd_wr_pending_fv_chk %m: busy slot taken");

  a_wp_count : assert property (@(posedge clk) disable iff (!rst_n) COUNT_W'($countones(busy)) == taken_q)
  else $error("snd_wr_pending_fv_chk %m: %0d slots busy with %0d writes in flight", $countones(busy), taken_q);

  // The lookup is checked while a line is presented
  a_wp_unique : assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(req_line) |-> $onehot0(req_match))
  else $error("snd_wr_pending_fv_chk %m: two writes in flight for one line");

  a_wp_hit_done : assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({req_line, done_id}) |->
      hit_done == (hit && done_valid && (done_id == hit_index)))
  else $error("snd_wr_pending_fv_chk %m: completion collision %b with hit %b on slot %0d, completion %0d", hit_done,
      hit, hit_index, done_id);

  a_wp_lookup : assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(req_line) |->
      (hit == (req_match != '0)) && (!hit || req_match[hit_index]))
  else $error("snd_wr_pending_fv_chk %m: lookup of %h gave hit %b slot %0d, busy matches %h", req_line, hit, hit_index,
      req_match);

endmodule
