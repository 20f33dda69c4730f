// ============================================================================
// snd_source_arb.v : source intakes, source arbiter and presented request
// ============================================================================

module snd_source_arb (
    clk,
    rst_n,
    amo_valid,
    amo_ready,
    amo_offer,
    amo_any_valid,
    amo_room,
    amo_elig,
    amo_elig_next,
    amo_shown,
    amo_shown_next,
    amo_head,
    amo_head_class,
    rd_valid,
    rd_ready,
    rd_line,
    rd_rob,
    wr_valid,
    wr_ready,
    wr_line,
    wr_data,
    wr_strb,
    wr_accept,
    scrub_valid,
    scrub_ready,
    scrub_line,
    accept,
    stall_entry,
    stall_buf,
    entry_free,
    buf_free,
    buf_free_next,
    slot_valid,
    slot_valid_next,
    store_valid,
    store_valid_next,
    req_valid,
    req_kind,
    req_line,
    req_offset,
    req_op,
    req_size,
    req_ref,
    req_operand0,
    req_operand1,
    req_operand2,
    req_operand3,
    req_wdata,
    req_wstrb,
    req_src,
    req_class,
    req_vec
);

  `include "snd_params.vh"
  `include "snd_ops.vh"
  `include "snd_pipe.vh"

  localparam AMO_REQ_W = SUB_LINE_W + OFFSET_W + OP_W + SIZE_W + TAG_W + 4 * OPND_W;
  localparam CLASS_REQ_W = AMO_REQ_W + SRC_W;

  input wire clk;
  input wire rst_n;

  // Atomic port, and the class intakes as one source
  input wire amo_valid;
  output wire amo_ready;
  output wire amo_offer;
  input wire amo_any_valid;
  input wire amo_room;
  input wire amo_elig;
  input wire amo_elig_next;
  output wire amo_shown;
  output wire amo_shown_next;
  input wire [CLASS_REQ_W-1:0] amo_head;
  input wire [CLASS_W-1:0] amo_head_class;

  // AXI read beats
  input wire rd_valid;
  output wire rd_ready;
  input wire [SUB_LINE_W-1:0] rd_line;
  input wire [ROB_W-1:0] rd_rob;

  // AXI write beats
  input wire wr_valid;
  output wire wr_ready;
  input wire [SUB_LINE_W-1:0] wr_line;
  input wire [LINE_W-1:0] wr_data;
  input wire [STRB_W-1:0] wr_strb;
  output wire wr_accept;

  // Patrol scrub
  input wire scrub_valid;
  output wire scrub_ready;
  input wire [SUB_LINE_W-1:0] scrub_line;

  // Tracker acceptance and refusals, and the frees that end the waits
  input wire accept;
  input wire stall_entry;
  input wire stall_buf;
  input wire entry_free;
  input wire buf_free;
  input wire buf_free_next;

  // Op pool slots and write data store entries
  input wire slot_valid;
  input wire slot_valid_next;
  input wire store_valid;
  input wire store_valid_next;

  // Presented request
  output wire req_valid;
  output reg [KIND_W-1:0] req_kind;
  output reg [SUB_LINE_W-1:0] req_line;
  output reg [OFFSET_W-1:0] req_offset;
  output reg [OP_W-1:0] req_op;
  output reg [SIZE_W-1:0] req_size;
  output reg [TAG_W-1:0] req_ref;
  output reg [OPND_W-1:0] req_operand0;
  output reg [OPND_W-1:0] req_operand1;
  output reg [OPND_W-1:0] req_operand2;
  output reg [OPND_W-1:0] req_operand3;
  output reg [LINE_W-1:0] req_wdata;
  output reg [STRB_W-1:0] req_wstrb;
  output reg [SRC_W-1:0] req_src;
  output reg [CLASS_W-1:0] req_class;
  output wire req_vec;

  localparam SOURCES = 4;
  localparam INTAKE_DEPTH = 2;
  localparam INTAKE_CNT_W = 2;
  localparam RD_REQ_W = SUB_LINE_W + ROB_W;
  localparam WR_REQ_W = SUB_LINE_W + LINE_W + STRB_W;
  localparam [SOURCES-1:0] AMO_SOURCE = 4'b0001 << SRC_AMO;
  localparam [SOURCES-1:0] WRITE_SOURCE = 4'b0001 << SRC_WRITE;
  localparam [SOURCES-1:0] SCRUB_SOURCE = 4'b0001 << SRC_SCRUB;
  localparam [SCRUB_WAIT_W-1:0] SCRUB_TURN = SCRUB_WAIT;

  // ==========================================================================
  // Intake
  // ==========================================================================

  // The atomic bits of the source vectors stand for the class intakes as a
  // whole: valid when any class holds a request, popped with the class in
  // the class grant. The atomic count is unused.
  wire [             SOURCES-1:0] in_valid;
  wire [             SOURCES-1:0] in_pop;
  wire [             SOURCES-1:0] in_ready;
  wire [            RD_REQ_W-1:0] in_rd;
  wire [            WR_REQ_W-1:0] in_wr;
  wire [          SUB_LINE_W-1:0] in_scrub;
  wire [SOURCES*INTAKE_CNT_W-1:0] in_count;
  wire [             SOURCES-1:0] in_offer;

  // Readies come from a flop that reset clears, so that rst_n reaches no
  // port as data. They rise in the cycle after the first clock edge that
  // samples rst_n high.
  reg                             in_run_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_run_q <= 1'b0;
    end else begin
      in_run_q <= 1'b1;
    end
  end

  assign in_offer[SRC_AMO]                            = amo_valid && in_run_q;
  assign in_offer[SRC_READ]                           = rd_valid && in_run_q;
  assign in_offer[SRC_WRITE]                          = wr_valid && in_run_q;
  assign in_offer[SRC_SCRUB]                          = scrub_valid && in_run_q;
  assign amo_offer                                    = in_offer[SRC_AMO];

  assign in_valid[SRC_AMO]                            = amo_any_valid;
  assign in_ready[SRC_AMO]                            = amo_room;
  assign in_count[SRC_AMO*INTAKE_CNT_W+:INTAKE_CNT_W] = {INTAKE_CNT_W{1'b0}};

  snd_fifo #(
      .WIDTH(RD_REQ_W),
      .DEPTH(INTAKE_DEPTH)
  ) u_rd_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_offer[SRC_READ]),
      .in_ready (in_ready[SRC_READ]),
      .in_data  ({rd_line, rd_rob}),
      .out_valid(in_valid[SRC_READ]),
      .out_ready(in_pop[SRC_READ]),
      .out_data (in_rd),
      .count    (in_count[SRC_READ*INTAKE_CNT_W+:INTAKE_CNT_W])
  );

  snd_fifo #(
      .WIDTH(WR_REQ_W),
      .DEPTH(INTAKE_DEPTH)
  ) u_wr_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_offer[SRC_WRITE]),
      .in_ready (in_ready[SRC_WRITE]),
      .in_data  ({wr_line, wr_data, wr_strb}),
      .out_valid(in_valid[SRC_WRITE]),
      .out_ready(in_pop[SRC_WRITE]),
      .out_data (in_wr),
      .count    (in_count[SRC_WRITE*INTAKE_CNT_W+:INTAKE_CNT_W])
  );

  snd_fifo #(
      .WIDTH(SUB_LINE_W),
      .DEPTH(INTAKE_DEPTH)
  ) u_scrub_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_offer[SRC_SCRUB]),
      .in_ready (in_ready[SRC_SCRUB]),
      .in_data  (scrub_line),
      .out_valid(in_valid[SRC_SCRUB]),
      .out_ready(in_pop[SRC_SCRUB]),
      .out_data (in_scrub),
      .count    (in_count[SRC_SCRUB*INTAKE_CNT_W+:INTAKE_CNT_W])
  );

  assign amo_ready   = in_ready[SRC_AMO] && in_run_q;
  assign rd_ready    = in_ready[SRC_READ] && in_run_q;
  assign wr_ready    = in_ready[SRC_WRITE] && in_run_q;
  assign scrub_ready = in_ready[SRC_SCRUB] && in_run_q;

  // ==========================================================================
  // Source arbitration
  // ==========================================================================

  // A source held up by a missing entry or buffer sits out until one frees,
  // so the other sources go on. A source waiting for a buffer is back in the
  // cycle one is free, because under load a buffer left idle for a cycle
  // between lines costs the RMW rate. The free flag comes from the
  // registered free flags of the two banks. The atomic source keeps these
  // flags per class intake instead.
  reg [SOURCES-1:0] ar_wait_entry_q;
  reg [SOURCES-1:0] ar_wait_buf_q;
  reg [SCRUB_WAIT_W-1:0] ar_scrub_wait_q;
  reg [SOURCES-1:0] ar_grant_q;

  wire [SOURCES-1:0] ar_grant = ar_grant_q;

  wire [SOURCES-1:0] ar_offered = (in_valid & ~AMO_SOURCE) | (amo_elig ? AMO_SOURCE : 4'b0000);

  wire [SOURCES-1:0] ar_elig = ar_offered & ~ar_wait_entry_q & ~(ar_wait_buf_q & {SOURCES{!buf_free}}) &
      {SOURCES{slot_valid}} & ~({SOURCES{!store_valid}} & WRITE_SOURCE);

  // The scrubber goes when no other source is ready, or when it has waited
  // its turn, so it is never starved.
  wire [SCRUB_WAIT_W-1:0] ar_scrub_wait_next = (!ar_elig[SRC_SCRUB] || ar_grant[SRC_SCRUB]) ? {SCRUB_WAIT_W{1'b0}} :
      (ar_scrub_wait_q == SCRUB_TURN) ? SCRUB_TURN : ar_scrub_wait_q + 1'b1;

  // The grant is registered. Every input of the source choice is a register,
  // so the choice for the next cycle is made from their next values, and the
  // presented request starts from a flop. The arbiter sees the requests of
  // the next cycle, so its last grant is the one presented now. The class
  // intakes make their class grant the same way beside it.
  wire [SOURCES-1:0] ar_wait_entry_next = entry_free ? {SOURCES{1'b0}} :
      (ar_wait_entry_q | ({SOURCES{stall_entry}} & ar_grant & ~AMO_SOURCE));
  wire [SOURCES-1:0] ar_wait_buf_next = buf_free ? {SOURCES{1'b0}} :
      (ar_wait_buf_q | ({SOURCES{stall_buf}} & ar_grant & ~AMO_SOURCE));

  reg [SOURCES-1:0] in_valid_next;
  integer src;
  always @(*) begin
    for (src = 0; src < SOURCES; src = src + 1) begin
      in_valid_next[src] = (in_offer[src] && in_ready[src]) || (in_count[src*INTAKE_CNT_W+:INTAKE_CNT_W] > 2'd1) ||
          (in_valid[src] && !in_pop[src]);
    end
  end

  wire [SOURCES-1:0] ar_offered_next = (in_valid_next & ~AMO_SOURCE) | (amo_elig_next ? AMO_SOURCE : 4'b0000);

  wire [SOURCES-1:0] ar_elig_next = ar_offered_next & ~ar_wait_entry_next &
      ~(ar_wait_buf_next & {SOURCES{!buf_free_next}}) & {SOURCES{slot_valid_next}} &
      ~({SOURCES{!store_valid_next}} & WRITE_SOURCE);
  wire ar_others_next = (ar_elig_next & ~SCRUB_SOURCE) != {SOURCES{1'b0}};
  wire ar_scrub_turn_next = !ar_others_next || (ar_scrub_wait_next == SCRUB_TURN);
  wire [SOURCES-1:0] ar_req_next = ar_elig_next & ~({SOURCES{!ar_scrub_turn_next}} & SCRUB_SOURCE);
  wire [SOURCES-1:0] ar_grant_next;

  snd_rr_arbiter #(
      .N(SOURCES)
  ) u_src_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (ar_req_next),
      .advance(1'b1),
      .grant  (ar_grant_next)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_wait_entry_q <= {SOURCES{1'b0}};
      ar_wait_buf_q   <= {SOURCES{1'b0}};
      ar_scrub_wait_q <= {SCRUB_WAIT_W{1'b0}};
      ar_grant_q      <= {SOURCES{1'b0}};
    end else begin
      ar_wait_entry_q <= ar_wait_entry_next;
      ar_wait_buf_q   <= ar_wait_buf_next;
      ar_scrub_wait_q <= ar_scrub_wait_next;
      ar_grant_q      <= ar_grant_next;
    end
  end

  assign in_pop         = ar_grant & {SOURCES{accept}};
  assign amo_shown      = ar_grant[SRC_AMO];
  assign amo_shown_next = ar_grant_next[SRC_AMO];

  // ==========================================================================
  // Presented request
  // ==========================================================================

  always @(*) begin
    req_kind     = KIND_SCRUB;
    req_line     = in_scrub;
    req_offset   = {OFFSET_W{1'b0}};
    req_op       = {OP_W{1'b0}};
    req_size     = {SIZE_W{1'b0}};
    req_ref      = {TAG_W{1'b0}};
    req_operand0 = {OPND_W{1'b0}};
    req_operand1 = {OPND_W{1'b0}};
    req_operand2 = {OPND_W{1'b0}};
    req_operand3 = {OPND_W{1'b0}};
    req_wdata    = {LINE_W{1'b0}};
    req_wstrb    = {STRB_W{1'b0}};
    req_src      = {SRC_W{1'b0}};
    req_class    = {CLASS_W{1'b0}};
    if (ar_grant[SRC_AMO]) begin
      req_kind = KIND_AMO;
      {req_line, req_offset, req_op, req_size, req_ref, req_operand0, req_operand1, req_operand2, req_operand3,
       req_src} = amo_head;
      req_class = amo_head_class;
      // A vector operand goes to the write data store like write data
      req_wdata = {req_operand3, req_operand2, req_operand1, req_operand0};
    end else if (ar_grant[SRC_READ]) begin
      req_kind = KIND_READ;
      req_line = in_rd[ROB_W+:SUB_LINE_W];
      req_ref  = {{(TAG_W - ROB_W) {1'b0}}, in_rd[ROB_W-1:0]};
    end else if (ar_grant[SRC_WRITE]) begin
      {req_line, req_wdata, req_wstrb} = in_wr;
      req_kind                         = (req_wstrb == {STRB_W{1'b1}}) ? KIND_FWRITE : KIND_PWRITE;
    end
  end

  assign req_valid = (ar_grant != {SOURCES{1'b0}});
  assign req_vec   = ar_grant[SRC_AMO] && ((req_op == OP_VFADD32) || (req_op == OP_VFADDBF16));
  assign wr_accept = accept && ar_grant[SRC_WRITE];

endmodule
