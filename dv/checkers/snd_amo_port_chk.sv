// ============================================================================
// snd_amo_port_chk.sv : handshake, decode and admission checks of the port
// ============================================================================

module snd_amo_port_chk #(
    parameter int ADDR_W      = 40,
    parameter int LINE_W      = 33,
    parameter int OFFSET_W    = 6,
    parameter int OP_W        = 4,
    parameter int SIZE_W      = 3,
    parameter int TAG_W       = 10,
    parameter int OPND_W      = 128,
    parameter int SUB_SEL_BIT = 6,
    parameter int SRC_W       = 8,
    parameter int CLASS_W     = 2
) (
    input wire                clk,
    input wire                rst_n,
    input wire                amo_req_valid,
    input wire                amo_req_ready,
    input wire [   TAG_W-1:0] amo_req_tag,
    input wire [    OP_W-1:0] amo_req_op,
    input wire [  SIZE_W-1:0] amo_req_size,
    input wire [  ADDR_W-1:0] amo_req_addr,
    input wire [   SRC_W-1:0] amo_req_src,
    input wire [   SRC_W-1:0] look_src,
    input wire                look_admit,
    input wire [ CLASS_W-1:0] look_class,
    input wire                look_fenced,
    input wire                hold_valid,
    input wire [   SRC_W-1:0] hold_src,
    input wire                hold_admit,
    input wire [ CLASS_W-1:0] hold_class,
    input wire                hold_fenced,
    input wire                adm_valid,
    input wire [   SRC_W-1:0] adm_src,
    input wire [ CLASS_W-1:0] adm_class,
    input wire                adm_counted,
    input wire                adm_legal,
    input wire                adm_pipe,
    input wire                adm_held,
    input wire                room0,
    input wire                room1,
    input wire                room_decerr,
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
    input wire [   SRC_W-1:0] amo0_src,
    input wire [ CLASS_W-1:0] amo0_class,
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
    input wire [   SRC_W-1:0] amo1_src,
    input wire [ CLASS_W-1:0] amo1_class,
    input wire                decerr_valid,
    input wire                decerr_ready,
    input wire [   TAG_W-1:0] decerr_tag,
    input wire [   SRC_W-1:0] decerr_src,
    input wire [ CLASS_W-1:0] decerr_class,
    input wire                decerr_counted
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
  wire chk_admit = chk_accept && look_admit;
  wire chk_fence = chk_accept && !look_admit && look_fenced;
  wire chk_hold = chk_accept && !look_admit && !look_fenced;
  wire chk_leave = hold_valid && (hold_admit || hold_fenced);

  // ==========================================================================
  // Reset
  // ==========================================================================

  a_quiet_in_reset :
  assert property (@(posedge clk) !rst_n |-> !amo_req_ready && !amo0_valid && !amo1_valid && !decerr_valid)
  else $error("atomic port ready or valid in reset");

  a_flags_known :
  assert property (@(posedge clk) disable iff (!rst_n)
      !$isunknown({amo_req_ready, amo0_valid, amo1_valid, decerr_valid, hold_valid, adm_valid}))
  else $error("atomic port ready or valid unknown");

  // ==========================================================================
  // Output handshakes hold until taken
  // ==========================================================================

  a_amo0_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      amo0_valid && !amo0_ready |=> amo0_valid &&
      $stable({amo0_line, amo0_offset, amo0_op, amo0_size, amo0_tag, amo0_operand0, amo0_operand1,
                amo0_operand2, amo0_operand3, amo0_src, amo0_class}))
  else $error("pipeline 0 request dropped or changed before it was taken");

  a_amo1_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      amo1_valid && !amo1_ready |=> amo1_valid &&
      $stable({amo1_line, amo1_offset, amo1_op, amo1_size, amo1_tag, amo1_operand0, amo1_operand1,
                amo1_operand2, amo1_operand3, amo1_src, amo1_class}))
  else $error("pipeline 1 request dropped or changed before it was taken");

  a_decerr_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      decerr_valid && !decerr_ready |=> decerr_valid && $stable({decerr_tag, decerr_src, decerr_class, decerr_counted}))
  else $error("decode error dropped or changed before it was taken");

  a_amo0_known :
  assert property (@(posedge clk) disable iff (!rst_n)
      amo0_valid |-> !$isunknown({amo0_line, amo0_offset, amo0_op, amo0_size, amo0_tag, amo0_src, amo0_class}))
  else $error("pipeline 0 request unknown while valid");

  a_amo1_known :
  assert property (@(posedge clk) disable iff (!rst_n)
      amo1_valid |-> !$isunknown({amo1_line, amo1_offset, amo1_op, amo1_size, amo1_tag, amo1_src, amo1_class}))
  else $error("pipeline 1 request unknown while valid");

  a_decerr_known :
  assert property (@(posedge clk) disable iff (!rst_n)
      decerr_valid |-> !$isunknown({decerr_tag, decerr_src, decerr_class, decerr_counted}))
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

  // A request admitted at its handshake is in its queue in the next cycle,
  // as without admission limits
  a_next_cycle0 :
  assert property (@(posedge clk) disable iff (!rst_n)
      chk_admit && chk_legal && !amo_req_addr[SUB_SEL_BIT] |=> amo0_valid)
  else $error("admitted request not at pipeline 0 in the next cycle");

  a_next_cycle1 :
  assert property (@(posedge clk) disable iff (!rst_n)
      chk_admit && chk_legal && amo_req_addr[SUB_SEL_BIT] |=> amo1_valid)
  else $error("admitted request not at pipeline 1 in the next cycle");

  a_next_cycle_decerr :
  assert property (@(posedge clk) disable iff (!rst_n) (chk_admit && !chk_legal) || chk_fence |=> decerr_valid)
  else $error("illegal or fenced request not answered in the next cycle");

  // ==========================================================================
  // Admission at the handshake
  // ==========================================================================

  a_look_src :
  assert property (@(posedge clk) disable iff (!rst_n) look_src == amo_req_src)
  else $error("admission looked up for another requester than the one presented");

  a_admit_at_handshake :
  assert property (@(posedge clk) disable iff (!rst_n)
      chk_admit |-> adm_valid && adm_counted && !adm_held && adm_src == amo_req_src && adm_class == look_class &&
      adm_legal == chk_legal && (!chk_legal || adm_pipe == amo_req_addr[SUB_SEL_BIT]))
  else $error("request with its admit bit high not admitted at its handshake");

  a_fence_at_handshake :
  assert property (@(posedge clk) disable iff (!rst_n)
      chk_fence |-> adm_valid && !adm_counted && !adm_legal && !adm_held && adm_src == amo_req_src &&
      adm_class == look_class)
  else $error("fenced request not answered at its handshake");

  a_hold_at_handshake :
  assert property (@(posedge clk) disable iff (!rst_n)
      chk_hold |-> !adm_valid ##1 hold_valid && hold_src == $past(amo_req_src))
  else $error("request with its admit bit low not held in the input register");

  a_admission_cause :
  assert property (@(posedge clk) disable iff (!rst_n) adm_valid |-> (chk_accept && !chk_hold) || chk_leave)
  else $error("admission without a handshake or a held request");

  a_legal_counted :
  assert property (@(posedge clk) disable iff (!rst_n) adm_legal |-> adm_valid && adm_counted)
  else $error("request sent to a class intake without being counted");

  a_admission_known :
  assert property (@(posedge clk) disable iff (!rst_n)
      adm_valid |-> !$isunknown({adm_src, adm_class, adm_counted, adm_legal, adm_pipe, adm_held}))
  else $error("admission fields unknown while valid");

  // ==========================================================================
  // Input register and ready
  // ==========================================================================

  a_ready_needs_room :
  assert property (@(posedge clk) disable iff (!rst_n) amo_req_ready |-> !hold_valid && room0 && room1 && room_decerr)
  else $error("amo_req_ready high with the input register full or a queue full");

  // Nothing is pushed while a request is held, so its queue has room
  a_hold_room :
  assert property (@(posedge clk) disable iff (!rst_n) hold_valid |-> room0 && room1 && room_decerr)
  else $error("queue full while a request is held");

  a_hold_known :
  assert property (@(posedge clk) disable iff (!rst_n) hold_valid |-> !$isunknown({hold_src, hold_admit, hold_fenced}))
  else $error("held request unknown");

  a_hold_waits :
  assert property (@(posedge clk) disable iff (!rst_n)
      hold_valid && !hold_admit && !hold_fenced |-> !adm_valid ##1 hold_valid && $stable(hold_src))
  else $error("held request left or changed without being admitted or fenced");

  a_hold_fenced :
  assert property (@(posedge clk) disable iff (!rst_n)
      hold_valid && hold_fenced |-> adm_valid && adm_held && !adm_counted && !adm_legal && adm_src == hold_src &&
      adm_class == hold_class ##1 !hold_valid && decerr_valid)
  else $error("fenced held request not answered");

  a_hold_admitted :
  assert property (@(posedge clk) disable iff (!rst_n)
      hold_valid && hold_admit && !hold_fenced |-> adm_valid && adm_held && adm_counted && adm_src == hold_src &&
      adm_class == hold_class ##1 !hold_valid)
  else $error("held request with its admit bit high not admitted");

  a_held_flag :
  assert property (@(posedge clk) disable iff (!rst_n) adm_held |-> adm_valid && hold_valid)
  else $error("adm_held high without a held request leaving");

  // The ready is back in the cycle after the held request leaves, unless a
  // queue filled with it
  a_ready_after_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      chk_leave ##1 room0 && room1 && room_decerr |-> amo_req_ready)
  else $error("amo_req_ready low after the held request left");

endmodule
