// ============================================================================
// snd_amo_port_chk.sv : handshake and decode checks bound into the port
// ============================================================================

module snd_amo_port_chk #(
    parameter int ADDR_W      = 40,
    parameter int LINE_W      = 33,
    parameter int OFFSET_W    = 6,
    parameter int OP_W        = 4,
    parameter int SIZE_W      = 3,
    parameter int TAG_W       = 10,
    parameter int OPND_W      = 128,
    parameter int SUB_SEL_BIT = 6
) (
    input wire                clk,
    input wire                rst_n,
    input wire                amo_req_valid,
    input wire                amo_req_ready,
    input wire [   TAG_W-1:0] amo_req_tag,
    input wire [    OP_W-1:0] amo_req_op,
    input wire [  SIZE_W-1:0] amo_req_size,
    input wire [  ADDR_W-1:0] amo_req_addr,
    input wire                amo0_valid,
    input wire                amo0_ready,
    input wire [  LINE_W-1:0] amo0_line,
    input wire [OFFSET_W-1:0] amo0_offset,
    input wire [    OP_W-1:0] amo0_op,
    input wire [  SIZE_W-1:0] amo0_size,
    input wire [   TAG_W-1:0] amo0_tag,
    input wire [  OPND_W-1:0] amo0_operand0,
    input wire [  OPND_W-1:0] amo0_operand1,
    input wire [  OPND_W-1:0] amo0_operand2,
    input wire [  OPND_W-1:0] amo0_operand3,
    input wire                amo1_valid,
    input wire                amo1_ready,
    input wire [  LINE_W-1:0] amo1_line,
    input wire [OFFSET_W-1:0] amo1_offset,
    input wire [    OP_W-1:0] amo1_op,
    input wire [  SIZE_W-1:0] amo1_size,
    input wire [   TAG_W-1:0] amo1_tag,
    input wire [  OPND_W-1:0] amo1_operand0,
    input wire [  OPND_W-1:0] amo1_operand1,
    input wire [  OPND_W-1:0] amo1_operand2,
    input wire [  OPND_W-1:0] amo1_operand3,
    input wire                decerr_valid,
    input wire                decerr_ready,
    input wire [   TAG_W-1:0] decerr_tag
);

  localparam logic [OP_W-1:0] OP_FADD = OP_W'(10);
  localparam logic [OP_W-1:0] OP_VFADD32 = OP_W'(11);
  localparam logic [OP_W-1:0] OP_VFADDBF16 = OP_W'(12);
  localparam logic [SIZE_W-1:0] SIZE_LINE = SIZE_W'(6);

  // Legal op, size and alignment, as the specification lists them
  function automatic logic legal(input logic [OP_W-1:0] op, input logic [SIZE_W-1:0] size,
                                 input logic [OFFSET_W-1:0] offset);
    logic size_ok;
    logic vector;
    vector  = (op == OP_VFADD32) || (op == OP_VFADDBF16);
    size_ok = ((size >= 3'd2) && (size <= 3'd4)) || (size == SIZE_LINE);
    return (op <= OP_VFADDBF16) && size_ok && !(op == OP_FADD && size == 3'd4) && (vector == (size == SIZE_LINE)) &&
        ((offset & ((OFFSET_W'(1) << size) - OFFSET_W'(1))) == '0);
  endfunction

  wire chk_accept = amo_req_valid && amo_req_ready;
  wire chk_legal = legal(amo_req_op, amo_req_size, amo_req_addr[OFFSET_W-1:0]);

  // ==========================================================================
  // Reset
  // ==========================================================================

  a_quiet_in_reset :
  assert property (@(posedge clk) !rst_n |-> !amo_req_ready && !amo0_valid && !amo1_valid && !decerr_valid)
  else $error("atomic port ready or valid in reset");

  a_flags_known :
  assert property (@(posedge clk) disable iff (!rst_n)
      !$isunknown({amo_req_ready, amo0_valid, amo1_valid, decerr_valid}))
  else $error("atomic port ready or valid unknown");

  // ==========================================================================
  // Output handshakes hold until taken
  // ==========================================================================

  a_amo0_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      amo0_valid && !amo0_ready |=> amo0_valid &&
      $stable({amo0_line, amo0_offset, amo0_op, amo0_size, amo0_tag, amo0_operand0, amo0_operand1,
                amo0_operand2, amo0_operand3}))
  else $error("pipeline 0 request dropped or changed before it was taken");

  a_amo1_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      amo1_valid && !amo1_ready |=> amo1_valid &&
      $stable({amo1_line, amo1_offset, amo1_op, amo1_size, amo1_tag, amo1_operand0, amo1_operand1,
                amo1_operand2, amo1_operand3}))
  else $error("pipeline 1 request dropped or changed before it was taken");

  a_decerr_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      decerr_valid && !decerr_ready |=> decerr_valid && $stable(decerr_tag))
  else $error("decode error dropped or changed before it was taken");

  a_amo0_known :
  assert property (@(posedge clk) disable iff (!rst_n)
      amo0_valid |-> !$isunknown({amo0_line, amo0_offset, amo0_op, amo0_size, amo0_tag}))
  else $error("pipeline 0 request unknown while valid");

  a_amo1_known :
  assert property (@(posedge clk) disable iff (!rst_n)
      amo1_valid |-> !$isunknown({amo1_line, amo1_offset, amo1_op, amo1_size, amo1_tag}))
  else $error("pipeline 1 request unknown while valid");

  a_decerr_known :
  assert property (@(posedge clk) disable iff (!rst_n) decerr_valid |-> !$isunknown(decerr_tag))
  else $error("decode error tag unknown while valid");

  // ==========================================================================
  // Routing
  // ==========================================================================

  a_pipe0_legal :
  assert property (@(posedge clk) disable iff (!rst_n) amo0_valid |-> legal(amo0_op, amo0_size, amo0_offset))
  else $error("illegal request sent to pipeline 0");

  a_pipe1_legal :
  assert property (@(posedge clk) disable iff (!rst_n) amo1_valid |-> legal(amo1_op, amo1_size, amo1_offset))
  else $error("illegal request sent to pipeline 1");

  a_next_cycle0 :
  assert property (@(posedge clk) disable iff (!rst_n) chk_accept && chk_legal && !amo_req_addr[SUB_SEL_BIT] |=> amo0_valid)
  else $error("accepted request not at pipeline 0 in the next cycle");

  a_next_cycle1 :
  assert property (@(posedge clk) disable iff (!rst_n) chk_accept && chk_legal && amo_req_addr[SUB_SEL_BIT] |=> amo1_valid)
  else $error("accepted request not at pipeline 1 in the next cycle");

  a_next_cycle_decerr :
  assert property (@(posedge clk) disable iff (!rst_n) chk_accept && !chk_legal |=> decerr_valid)
  else $error("illegal request not answered in the next cycle");

endmodule
