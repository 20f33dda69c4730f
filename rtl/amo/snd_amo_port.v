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
    amo_req_src,
    look_src,
    look_admit,
    look_class,
    look_fenced,
    hold_valid,
    hold_src,
    hold_admit,
    hold_class,
    hold_fenced,
    adm_valid,
    adm_src,
    adm_class,
    adm_counted,
    adm_legal,
    adm_pipe,
    adm_held,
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
    amo0_src,
    amo0_class,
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
    amo1_src,
    amo1_class,
    decerr_valid,
    decerr_ready,
    decerr_tag,
    decerr_src,
    decerr_class,
    decerr_counted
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
  input wire [SRC_W-1:0] amo_req_src;

  // Admission of the presented request
  output wire [SRC_W-1:0] look_src;
  input wire look_admit;
  input wire [CLASS_W-1:0] look_class;
  input wire look_fenced;

  // Admission of the held request
  output wire hold_valid;
  output wire [SRC_W-1:0] hold_src;
  input wire hold_admit;
  input wire [CLASS_W-1:0] hold_class;
  input wire hold_fenced;

  // Admitted or fenced request of this cycle
  output wire adm_valid;
  output wire [SRC_W-1:0] adm_src;
  output wire [CLASS_W-1:0] adm_class;
  output wire adm_counted;
  output wire adm_legal;
  output wire adm_pipe;
  output wire adm_held;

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
  output wire [SRC_W-1:0] amo0_src;
  output wire [CLASS_W-1:0] amo0_class;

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
  output wire [SRC_W-1:0] amo1_src;
  output wire [CLASS_W-1:0] amo1_class;

  // Decode errors to the response return
  output wire decerr_valid;
  input wire decerr_ready;
  output wire [TAG_W-1:0] decerr_tag;
  output wire [SRC_W-1:0] decerr_src;
  output wire [CLASS_W-1:0] decerr_class;
  output wire decerr_counted;


  localparam QUEUE_DEPTH = 2;
  localparam COUNT_W = $clog2(QUEUE_DEPTH + 1);
  localparam REQ_W = SUB_LINE_W + OFFSET_W + OP_W + SIZE_W + TAG_W + 4 * OPND_W;
  localparam PIPE_W = REQ_W + SRC_W + CLASS_W;
  localparam DECERR_W = TAG_W + SRC_W + CLASS_W + 1;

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

  // ==========================================================================
  // Admission at the handshake
  // ==========================================================================

  // The admit bit of the handshake decides alone. A request with its bit
  // high is never checked again, so a class write that lands in the same
  // cycle cannot leave it waiting.
  wire amp_accept = amo_req_valid && amo_req_ready;
  wire amp_new_admit = amp_accept && look_admit;
  wire amp_new_fence = amp_accept && !look_admit && look_fenced;
  wire amp_new_hold = amp_accept && !look_admit && !look_fenced;

  assign look_src = amo_req_src;

  // ==========================================================================
  // Input register
  // ==========================================================================

  reg              amp_hold_q;
  reg  [REQ_W-1:0] amp_hold_request_q;
  reg  [SRC_W-1:0] amp_hold_src_q;
  reg              amp_hold_legal_q;
  reg              amp_hold_upper_q;

  // A held request leaves once it is fenced or admitted. Its queue always
  // has room, because the handshake needed room in every queue and nothing
  // else is pushed while the register is full.
  wire             amp_hold_fence = amp_hold_q && hold_fenced;
  wire             amp_hold_admit = amp_hold_q && !hold_fenced && hold_admit;
  wire             amp_hold_leave = amp_hold_fence || amp_hold_admit;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      amp_hold_q       <= 1'b0;
      amp_hold_src_q   <= {SRC_W{1'b0}};
      amp_hold_legal_q <= 1'b0;
      amp_hold_upper_q <= 1'b0;
    end else if (amp_new_hold) begin
      amp_hold_q       <= 1'b1;
      amp_hold_src_q   <= amo_req_src;
      amp_hold_legal_q <= amp_legal;
      amp_hold_upper_q <= amp_upper;
    end else if (amp_hold_leave) begin
      amp_hold_q <= 1'b0;
    end
  end

  // Payload, valid only with the register
  always @(posedge clk) begin
    if (amp_new_hold) begin
      amp_hold_request_q <= amp_request;
    end
  end

  assign hold_valid = amp_hold_q;
  assign hold_src   = amp_hold_src_q;

  // ==========================================================================
  // Request of the cycle
  // ==========================================================================

  // No handshake happens while the register is full, so the register's
  // flag alone picks the source
  wire [REQ_W-1:0] amp_pick_request = amp_hold_q ? amp_hold_request_q : amp_request;
  wire [SRC_W-1:0] amp_pick_src = amp_hold_q ? amp_hold_src_q : amo_req_src;
  wire [CLASS_W-1:0] amp_pick_class = amp_hold_q ? hold_class : look_class;
  wire amp_pick_legal = amp_hold_q ? amp_hold_legal_q : amp_legal;
  wire amp_pick_upper = amp_hold_q ? amp_hold_upper_q : amp_upper;
  wire amp_pick_admit = amp_hold_q ? amp_hold_admit : amp_new_admit;
  wire amp_pick_fence = amp_hold_q ? amp_hold_fence : amp_new_fence;

  assign adm_valid   = amp_pick_admit || amp_pick_fence;
  assign adm_src     = amp_pick_src;
  assign adm_class   = amp_pick_class;
  assign adm_counted = amp_pick_admit;
  assign adm_legal   = amp_pick_admit && amp_pick_legal;
  assign adm_pipe    = amp_pick_upper;
  assign adm_held    = amp_hold_leave;

  // ==========================================================================
  // Routing into one queue per destination
  // ==========================================================================

  // Each queue is two deep and the request ready is taken from queue
  // occupancy alone, so it never waits on a pipeline ready in the same cycle.
  wire amp_push0 = amp_pick_admit && amp_pick_legal && !amp_pick_upper;
  wire amp_push1 = amp_pick_admit && amp_pick_legal && amp_pick_upper;
  wire amp_push_decerr = (amp_pick_admit && !amp_pick_legal) || amp_pick_fence;

  wire [PIPE_W-1:0] amp_pipe_entry = {amp_pick_request, amp_pick_src, amp_pick_class};
  wire [DECERR_W-1:0] amp_decerr_entry = {
    amp_pick_request[4*OPND_W+:TAG_W], amp_pick_src, amp_pick_class, amp_pick_admit
  };

  wire amp_ready0;
  wire amp_ready1;
  wire amp_ready_decerr;
  wire [PIPE_W-1:0] amp_entry0;
  wire [PIPE_W-1:0] amp_entry1;

  // Occupancy is read through the ready flags
  /* verilator lint_off UNUSEDSIGNAL */
  wire [COUNT_W-1:0] amp_count0;
  wire [COUNT_W-1:0] amp_count1;
  wire [COUNT_W-1:0] amp_count_decerr;
  /* verilator lint_on UNUSEDSIGNAL */

  snd_fifo #(
      .WIDTH(PIPE_W),
      .DEPTH(QUEUE_DEPTH)
  ) u_pipe0_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (amp_push0),
      .in_ready (amp_ready0),
      .in_data  (amp_pipe_entry),
      .out_valid(amo0_valid),
      .out_ready(amo0_ready),
      .out_data (amp_entry0),
      .count    (amp_count0)
  );

  snd_fifo #(
      .WIDTH(PIPE_W),
      .DEPTH(QUEUE_DEPTH)
  ) u_pipe1_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (amp_push1),
      .in_ready (amp_ready1),
      .in_data  (amp_pipe_entry),
      .out_valid(amo1_valid),
      .out_ready(amo1_ready),
      .out_data (amp_entry1),
      .count    (amp_count1)
  );

  snd_fifo #(
      .WIDTH(DECERR_W),
      .DEPTH(QUEUE_DEPTH)
  ) u_decerr_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (amp_push_decerr),
      .in_ready (amp_ready_decerr),
      .in_data  (amp_decerr_entry),
      .out_valid(decerr_valid),
      .out_ready(decerr_ready),
      .out_data ({decerr_tag, decerr_src, decerr_class, decerr_counted}),
      .count    (amp_count_decerr)
  );

  // Ready rises at the first clock edge after the reset release and falls
  // while the input register is full
  reg amp_live_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      amp_live_q <= 1'b0;
    end else begin
      amp_live_q <= 1'b1;
    end
  end

  assign amo_req_ready = amp_live_q && !amp_hold_q && amp_ready0 && amp_ready1 && amp_ready_decerr;

  // ==========================================================================
  // Outputs
  // ==========================================================================

  assign {amo0_line, amo0_offset, amo0_op, amo0_size, amo0_tag, amo0_operand0, amo0_operand1, amo0_operand2, amo0_operand3,
          amo0_src, amo0_class} = amp_entry0;
  assign {amo1_line, amo1_offset, amo1_op, amo1_size, amo1_tag, amo1_operand0, amo1_operand1, amo1_operand2, amo1_operand3,
          amo1_src, amo1_class} = amp_entry1;

endmodule
