// ============================================================================
// m86_miter.sv : AMO port against its M86 copy, held requester number
// ============================================================================

module m86_miter (
    clk,
    rst_n,
    amo_req_valid,
    amo_req_tag,
    amo_req_op,
    amo_req_size,
    amo_req_addr,
    amo_req_operand0,
    amo_req_operand1,
    amo_req_operand2,
    amo_req_operand3,
    amo_req_src,
    look_admit,
    look_class,
    look_fenced,
    gold_hold_admit,
    gold_hold_class,
    gold_hold_fenced,
    mut_hold_admit,
    mut_hold_class,
    mut_hold_fenced,
    amo0_ready,
    amo1_ready,
    decerr_ready
);

  `include "snd_params.vh"
  `include "snd_ops.vh"

  input logic              clk;
  input logic              rst_n;
  input logic              amo_req_valid;
  input logic [ TAG_W-1:0] amo_req_tag;
  input logic [  OP_W-1:0] amo_req_op;
  input logic [SIZE_W-1:0] amo_req_size;
  input logic [ADDR_W-1:0] amo_req_addr;
  input logic [OPND_W-1:0] amo_req_operand0;
  input logic [OPND_W-1:0] amo_req_operand1;
  input logic [OPND_W-1:0] amo_req_operand2;
  input logic [OPND_W-1:0] amo_req_operand3;
  input logic [ SRC_W-1:0] amo_req_src;
  input logic              look_admit;
  input logic [CLASS_W-1:0] look_class;
  input logic              look_fenced;
  input logic              gold_hold_admit;
  input logic [CLASS_W-1:0] gold_hold_class;
  input logic              gold_hold_fenced;
  input logic              mut_hold_admit;
  input logic [CLASS_W-1:0] mut_hold_class;
  input logic              mut_hold_fenced;
  input logic              amo0_ready;
  input logic              amo1_ready;
  input logic              decerr_ready;

  // --------------------------------------------------------------------------
  // Both copies on the same inputs, each with its own answer to its held
  // requester number
  // --------------------------------------------------------------------------

  // Request ready, the admission outputs, both pipeline queues, the DECERR
  // queue and the held flag
  localparam int OUT_W = 1 + (SRC_W + 1 + SRC_W + CLASS_W + 4) +
      2 * (1 + SUB_LINE_W + OFFSET_W + OP_W + SIZE_W + TAG_W + 4 * OPND_W + SRC_W + CLASS_W) +
      (1 + TAG_W + SRC_W + CLASS_W + 1) + 1;

  logic [OUT_W-1:0] outputs  [2];
  logic             hold_valid[2];
  logic [SRC_W-1:0] hold_src [2];

`define M86_PORTS(i, admit, class_of, fenced) \
      .clk, .rst_n, .amo_req_valid, .amo_req_tag, .amo_req_op, .amo_req_size, .amo_req_addr, .amo_req_operand0, \
      .amo_req_operand1, .amo_req_operand2, .amo_req_operand3, .amo_req_src, .look_admit, .look_class, \
      .look_fenced, .amo0_ready, .amo1_ready, .decerr_ready, \
      .hold_admit(admit), .hold_class(class_of), .hold_fenced(fenced), \
      .hold_valid(hold_valid[i]), .hold_src(hold_src[i]), \
      .amo_req_ready(outputs[i][0]), .look_src(o``i``_look_src), .adm_valid(o``i``_adm_valid), \
      .adm_src(o``i``_adm_src), .adm_class(o``i``_adm_class), .adm_counted(o``i``_adm_counted), \
      .adm_legal(o``i``_adm_legal), .adm_pipe(o``i``_adm_pipe), .adm_held(o``i``_adm_held), \
      .amo0_valid(o``i``_amo0_valid), .amo0_line(o``i``_amo0_line), .amo0_offset(o``i``_amo0_offset), \
      .amo0_op(o``i``_amo0_op), .amo0_size(o``i``_amo0_size), .amo0_tag(o``i``_amo0_tag), \
      .amo0_operand0(o``i``_amo0_operand0), .amo0_operand1(o``i``_amo0_operand1), \
      .amo0_operand2(o``i``_amo0_operand2), .amo0_operand3(o``i``_amo0_operand3), .amo0_src(o``i``_amo0_src), \
      .amo0_class(o``i``_amo0_class), .amo1_valid(o``i``_amo1_valid), .amo1_line(o``i``_amo1_line), \
      .amo1_offset(o``i``_amo1_offset), .amo1_op(o``i``_amo1_op), .amo1_size(o``i``_amo1_size), \
      .amo1_tag(o``i``_amo1_tag), .amo1_operand0(o``i``_amo1_operand0), .amo1_operand1(o``i``_amo1_operand1), \
      .amo1_operand2(o``i``_amo1_operand2), .amo1_operand3(o``i``_amo1_operand3), .amo1_src(o``i``_amo1_src), \
      .amo1_class(o``i``_amo1_class), .decerr_valid(o``i``_decerr_valid), .decerr_tag(o``i``_decerr_tag), \
      .decerr_src(o``i``_decerr_src), .decerr_class(o``i``_decerr_class), \
      .decerr_counted(o``i``_decerr_counted)

`define M86_WIRES(i) \
  logic [SRC_W-1:0] o``i``_look_src; \
  logic o``i``_adm_valid; \
  logic [SRC_W-1:0] o``i``_adm_src; \
  logic [CLASS_W-1:0] o``i``_adm_class; \
  logic o``i``_adm_counted; \
  logic o``i``_adm_legal; \
  logic o``i``_adm_pipe; \
  logic o``i``_adm_held; \
  logic o``i``_amo0_valid; \
  logic [SUB_LINE_W-1:0] o``i``_amo0_line; \
  logic [OFFSET_W-1:0] o``i``_amo0_offset; \
  logic [OP_W-1:0] o``i``_amo0_op; \
  logic [SIZE_W-1:0] o``i``_amo0_size; \
  logic [TAG_W-1:0] o``i``_amo0_tag; \
  logic [OPND_W-1:0] o``i``_amo0_operand0; \
  logic [OPND_W-1:0] o``i``_amo0_operand1; \
  logic [OPND_W-1:0] o``i``_amo0_operand2; \
  logic [OPND_W-1:0] o``i``_amo0_operand3; \
  logic [SRC_W-1:0] o``i``_amo0_src; \
  logic [CLASS_W-1:0] o``i``_amo0_class; \
  logic o``i``_amo1_valid; \
  logic [SUB_LINE_W-1:0] o``i``_amo1_line; \
  logic [OFFSET_W-1:0] o``i``_amo1_offset; \
  logic [OP_W-1:0] o``i``_amo1_op; \
  logic [SIZE_W-1:0] o``i``_amo1_size; \
  logic [TAG_W-1:0] o``i``_amo1_tag; \
  logic [OPND_W-1:0] o``i``_amo1_operand0; \
  logic [OPND_W-1:0] o``i``_amo1_operand1; \
  logic [OPND_W-1:0] o``i``_amo1_operand2; \
  logic [OPND_W-1:0] o``i``_amo1_operand3; \
  logic [SRC_W-1:0] o``i``_amo1_src; \
  logic [CLASS_W-1:0] o``i``_amo1_class; \
  logic o``i``_decerr_valid; \
  logic [TAG_W-1:0] o``i``_decerr_tag; \
  logic [SRC_W-1:0] o``i``_decerr_src; \
  logic [CLASS_W-1:0] o``i``_decerr_class; \
  logic o``i``_decerr_counted; \
  assign outputs[i][OUT_W-1:1] = { \
    o``i``_look_src, o``i``_adm_valid, o``i``_adm_src, o``i``_adm_class, o``i``_adm_counted, o``i``_adm_legal, \
    o``i``_adm_pipe, o``i``_adm_held, o``i``_amo0_valid, o``i``_amo0_line, o``i``_amo0_offset, o``i``_amo0_op, \
    o``i``_amo0_size, o``i``_amo0_tag, o``i``_amo0_operand0, o``i``_amo0_operand1, o``i``_amo0_operand2, \
    o``i``_amo0_operand3, o``i``_amo0_src, o``i``_amo0_class, o``i``_amo1_valid, o``i``_amo1_line, \
    o``i``_amo1_offset, o``i``_amo1_op, o``i``_amo1_size, o``i``_amo1_tag, o``i``_amo1_operand0, \
    o``i``_amo1_operand1, o``i``_amo1_operand2, o``i``_amo1_operand3, o``i``_amo1_src, o``i``_amo1_class, \
    o``i``_decerr_valid, o``i``_decerr_tag, o``i``_decerr_src, o``i``_decerr_class, o``i``_decerr_counted, \
    hold_valid[i]};

  `M86_WIRES(0)
  `M86_WIRES(1)

  snd_amo_port u_gold (`M86_PORTS(0, gold_hold_admit, gold_hold_class, gold_hold_fenced));
  snd_amo_port_mut u_mut (`M86_PORTS(1, mut_hold_admit, mut_hold_class, mut_hold_fenced));

`undef M86_PORTS
`undef M86_WIRES

  // --------------------------------------------------------------------------
  // Start in reset, with the payload register and the queue storage, which
  // have no reset, equal
  // --------------------------------------------------------------------------

`define M86_SAME_QUEUE(q) \
    ((u_gold.q.wr_ptr_q == u_mut.q.wr_ptr_q) && (u_gold.q.rd_ptr_q == u_mut.q.rd_ptr_q) && \
     (u_gold.q.count_q == u_mut.q.count_q) && (u_gold.q.mem_q[0] == u_mut.q.mem_q[0]) && \
     (u_gold.q.mem_q[1] == u_mut.q.mem_q[1]))

  wire same_queues = `M86_SAME_QUEUE(u_pipe0_queue) && `M86_SAME_QUEUE(u_pipe1_queue) &&
      `M86_SAME_QUEUE(u_decerr_queue);

`undef M86_SAME_QUEUE

  logic init = 1'b1;
  always_ff @(posedge clk) init <= 1'b0;

  always_comb begin
    if (init) begin
      assume (!rst_n);
      assume ((u_gold.amp_hold_request_q == u_mut.amp_hold_request_q) && same_queues);
    end
  end

  // --------------------------------------------------------------------------
  // The admission unit answers a requester number with the same bits in both
  // copies, because its state follows the outputs compared below
  // --------------------------------------------------------------------------

  always_comb begin
    if (hold_src[0] == hold_src[1]) begin
      assume ((gold_hold_admit == mut_hold_admit) && (gold_hold_class == mut_hold_class) &&
              (gold_hold_fenced == mut_hold_fenced));
    end
  end

  // --------------------------------------------------------------------------
  // Equal outputs at every cycle, and the held number whenever it is held
  // --------------------------------------------------------------------------

  wire same_registers = (u_gold.amp_hold_q == u_mut.amp_hold_q) &&
      (u_gold.amp_hold_legal_q == u_mut.amp_hold_legal_q) && (u_gold.amp_hold_upper_q == u_mut.amp_hold_upper_q) &&
      (!u_gold.amp_hold_q || (u_gold.amp_hold_src_q == u_mut.amp_hold_src_q)) &&
      (!u_gold.amp_hold_q || (u_gold.amp_hold_request_q == u_mut.amp_hold_request_q)) &&
      (u_gold.amp_live_q == u_mut.amp_live_q) && same_queues;

  always_comb begin
    if (!init) begin
      assert (outputs[0] == outputs[1]);
      assert (!hold_valid[0] || (hold_src[0] == hold_src[1]));
      assert (same_registers);
    end
  end

  // The copies do differ before the first held request, and a request is
  // held and leaves
  always_comb begin
    if (!init) begin
      cover (hold_src[0] != hold_src[1]);
      cover (o0_adm_held && (hold_src[0] != {SRC_W{1'b0}}));
    end
  end

endmodule
