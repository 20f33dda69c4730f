// ============================================================================
// snd_amo_port.v : atomic request intake, decode and routing
// ============================================================================

module snd_amo_port (
    clk,
    rst_n,
    amo_req_valid,
    amo_req_ready,
    amo_req_tag,
    amo_req_op,
    amo_req_size,
    amo_req_addr,
    amo_req_operand0,
    amo_req_operand1,
    amo_req_operand2,
    amo_req_operand3,
    amo0_valid,
    amo0_ready,
    amo0_line,
    amo0_offset,
    amo0_op,
    amo0_size,
    amo0_tag,
    amo0_operand0,
    amo0_operand1,
    amo0_operand2,
    amo0_operand3,
    amo1_valid,
    amo1_ready,
    amo1_line,
    amo1_offset,
    amo1_op,
    amo1_size,
    amo1_tag,
    amo1_operand0,
    amo1_operand1,
    amo1_operand2,
    amo1_operand3,
    decerr_valid,
    decerr_ready,
    decerr_tag
);

  // The shared include files hold more constants than this module uses
  /* verilator lint_off UNUSEDPARAM */
  `include "snd_params.vh"
  `include "snd_ops.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;

  // Atomic request channel
  input wire amo_req_valid;
  output wire amo_req_ready;
  input wire [TAG_W-1:0] amo_req_tag;
  input wire [OP_W-1:0] amo_req_op;
  input wire [SIZE_W-1:0] amo_req_size;
  input wire [ADDR_W-1:0] amo_req_addr;
  input wire [OPND_W-1:0] amo_req_operand0;
  input wire [OPND_W-1:0] amo_req_operand1;
  input wire [OPND_W-1:0] amo_req_operand2;
  input wire [OPND_W-1:0] amo_req_operand3;

  // Legal requests to pipeline 0
  output wire amo0_valid;
  input wire amo0_ready;
  output wire [SUB_LINE_W-1:0] amo0_line;
  output wire [OFFSET_W-1:0] amo0_offset;
  output wire [OP_W-1:0] amo0_op;
  output wire [SIZE_W-1:0] amo0_size;
  output wire [TAG_W-1:0] amo0_tag;
  output wire [OPND_W-1:0] amo0_operand0;
  output wire [OPND_W-1:0] amo0_operand1;
  output wire [OPND_W-1:0] amo0_operand2;
  output wire [OPND_W-1:0] amo0_operand3;

  // Legal requests to pipeline 1
  output wire amo1_valid;
  input wire amo1_ready;
  output wire [SUB_LINE_W-1:0] amo1_line;
  output wire [OFFSET_W-1:0] amo1_offset;
  output wire [OP_W-1:0] amo1_op;
  output wire [SIZE_W-1:0] amo1_size;
  output wire [TAG_W-1:0] amo1_tag;
  output wire [OPND_W-1:0] amo1_operand0;
  output wire [OPND_W-1:0] amo1_operand1;
  output wire [OPND_W-1:0] amo1_operand2;
  output wire [OPND_W-1:0] amo1_operand3;

  // Decode errors to the response return
  output wire decerr_valid;
  input wire decerr_ready;
  output wire [TAG_W-1:0] decerr_tag;

  localparam QUEUE_DEPTH = 2;
  localparam COUNT_W = $clog2(QUEUE_DEPTH + 1);
  localparam REQ_W = SUB_LINE_W + OFFSET_W + OP_W + SIZE_W + TAG_W + 4 * OPND_W;

  // ==========================================================================
  // Op, size and alignment decode
  // ==========================================================================

  wire amp_op_ok = (amo_req_op <= OP_VFADDBF16);
  wire amp_vector = (amo_req_op == OP_VFADD32) || (amo_req_op == OP_VFADDBF16);
  wire amp_size_4 = (amo_req_size == SIZE_4);
  wire amp_size_8 = (amo_req_size == SIZE_8);
  wire amp_size_16 = (amo_req_size == SIZE_16);
  wire amp_size_64 = (amo_req_size == SIZE_64);
  wire amp_size_ok = amp_size_4 || amp_size_8 || amp_size_16 || amp_size_64;

  // Vector ops go with the line size alone, FADD with 4 or 8 bytes
  wire amp_pair_ok = ((amo_req_op != OP_FADD) || !amp_size_16) && (amp_vector == amp_size_64);

  wire amp_aligned = (amp_size_4 && (amo_req_addr[SIZE_4-1:0] == {SIZE_4{1'b0}})) ||
                     (amp_size_8 && (amo_req_addr[SIZE_8-1:0] == {SIZE_8{1'b0}})) ||
                     (amp_size_16 && (amo_req_addr[SIZE_16-1:0] == {SIZE_16{1'b0}})) ||
                     (amp_size_64 && (amo_req_addr[OFFSET_W-1:0] == {OFFSET_W{1'b0}}));

  wire amp_legal = amp_op_ok && amp_size_ok && amp_pair_ok && amp_aligned;
  wire amp_upper = amo_req_addr[SUB_SEL_BIT];

  // ==========================================================================
  // Routing into one queue per destination
  // ==========================================================================

  // Each queue is two deep and the request ready is taken from queue
  // occupancy alone, so it never waits on a pipeline ready in the same cycle.
  wire amp_accept = amo_req_valid && amo_req_ready;
  wire amp_push0 = amp_accept && amp_legal && !amp_upper;
  wire amp_push1 = amp_accept && amp_legal && amp_upper;
  wire amp_push_decerr = amp_accept && !amp_legal;

  wire [REQ_W-1:0] amp_request = {
    amo_req_addr[ADDR_W-1:SUB_SEL_BIT+1],
    amo_req_addr[OFFSET_W-1:0],
    amo_req_op,
    amo_req_size,
    amo_req_tag,
    amo_req_operand0,
    amo_req_operand1,
    amo_req_operand2,
    amo_req_operand3
  };

  wire amp_ready0;
  wire amp_ready1;
  wire amp_ready_decerr;
  wire [REQ_W-1:0] amp_request0;
  wire [REQ_W-1:0] amp_request1;

  // Occupancy is read through the ready flags
  /* verilator lint_off UNUSEDSIGNAL */
  wire [COUNT_W-1:0] amp_count0;
  wire [COUNT_W-1:0] amp_count1;
  wire [COUNT_W-1:0] amp_count_decerr;
  /* verilator lint_on UNUSEDSIGNAL */

  snd_fifo #(
      .WIDTH(REQ_W),
      .DEPTH(QUEUE_DEPTH)
  ) u_pipe0_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (amp_push0),
      .in_ready (amp_ready0),
      .in_data  (amp_request),
      .out_valid(amo0_valid),
      .out_ready(amo0_ready),
      .out_data (amp_request0),
      .count    (amp_count0)
  );

  snd_fifo #(
      .WIDTH(REQ_W),
      .DEPTH(QUEUE_DEPTH)
  ) u_pipe1_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (amp_push1),
      .in_ready (amp_ready1),
      .in_data  (amp_request),
      .out_valid(amo1_valid),
      .out_ready(amo1_ready),
      .out_data (amp_request1),
      .count    (amp_count1)
  );

  snd_fifo #(
      .WIDTH(TAG_W),
      .DEPTH(QUEUE_DEPTH)
  ) u_decerr_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (amp_push_decerr),
      .in_ready (amp_ready_decerr),
      .in_data  (amo_req_tag),
      .out_valid(decerr_valid),
      .out_ready(decerr_ready),
      .out_data (decerr_tag),
      .count    (amp_count_decerr)
  );

  // Ready rises at the first clock edge after the reset release
  reg amp_live_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      amp_live_q <= 1'b0;
    end else begin
      amp_live_q <= 1'b1;
    end
  end

  assign amo_req_ready = amp_live_q && amp_ready0 && amp_ready1 && amp_ready_decerr;

  // ==========================================================================
  // Outputs
  // ==========================================================================

  assign {amo0_line, amo0_offset, amo0_op, amo0_size, amo0_tag, amo0_operand0, amo0_operand1, amo0_operand2, amo0_operand3} =
      amp_request0;
  assign {amo1_line, amo1_offset, amo1_op, amo1_size, amo1_tag, amo1_operand0, amo1_operand1, amo1_operand2, amo1_operand3} =
      amp_request1;

endmodule
