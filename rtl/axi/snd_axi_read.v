// ============================================================================
// snd_axi_read.v : AXI4 read bursts, beat dispatch and R order
// ============================================================================

module snd_axi_read (
    clk,
    rst_n,
    axi_arid,
    axi_araddr,
    axi_arlen,
    axi_arsize,
    axi_arburst,
    axi_arvalid,
    axi_arready,
    axi_rid,
    axi_rdata,
    axi_rresp,
    axi_rlast,
    axi_ruser,
    axi_rvalid,
    axi_rready,
    rd0_valid,
    rd0_ready,
    rd0_line,
    rd0_rob,
    rd1_valid,
    rd1_ready,
    rd1_line,
    rd1_rob,
    rob0_wr_valid,
    rob0_wr_slot,
    rob0_wr_data,
    rob0_wr_poison,
    rob0_wr_error,
    rob0_wr_keep,
    rob0_back_valid,
    rob0_back_slot,
    rob0_back_data,
    rob1_wr_valid,
    rob1_wr_slot,
    rob1_wr_data,
    rob1_wr_poison,
    rob1_wr_error,
    rob1_wr_keep,
    rob1_back_valid,
    rob1_back_slot,
    rob1_back_data
);

  `include "snd_params.vh"
  `include "snd_ops.vh"

  input wire clk;
  input wire rst_n;

  // Read address
  input wire [AXI_ID_W-1:0] axi_arid;
  input wire [ADDR_W-1:0] axi_araddr;
  input wire [AXI_LEN_W-1:0] axi_arlen;
  input wire [AXI_SIZE_W-1:0] axi_arsize;
  input wire [AXI_BURST_W-1:0] axi_arburst;
  input wire axi_arvalid;
  output wire axi_arready;

  // Read data
  output wire [AXI_ID_W-1:0] axi_rid;
  output wire [AXI_DATA_W-1:0] axi_rdata;
  output wire [AXI_RESP_W-1:0] axi_rresp;
  output wire axi_rlast;
  output wire axi_ruser;
  output wire axi_rvalid;
  input wire axi_rready;

  // Read beats to pipeline 0
  output wire rd0_valid;
  input wire rd0_ready;
  output wire [SUB_LINE_W-1:0] rd0_line;
  output wire [ROB_W-1:0] rd0_rob;

  // Read beats to pipeline 1
  output wire rd1_valid;
  input wire rd1_ready;
  output wire [SUB_LINE_W-1:0] rd1_line;
  output wire [ROB_W-1:0] rd1_rob;

  // Read lines from pipeline 0
  input wire rob0_wr_valid;
  input wire [ROB_W-1:0] rob0_wr_slot;
  input wire [LINE_W-1:0] rob0_wr_data;
  input wire rob0_wr_poison;
  input wire rob0_wr_error;
  input wire rob0_wr_keep;

  // Kept lines read back by pipeline 0
  input wire rob0_back_valid;
  input wire [ROB_W-1:0] rob0_back_slot;
  output wire [LINE_W-1:0] rob0_back_data;

  // Read lines from pipeline 1
  input wire rob1_wr_valid;
  input wire [ROB_W-1:0] rob1_wr_slot;
  input wire [LINE_W-1:0] rob1_wr_data;
  input wire rob1_wr_poison;
  input wire rob1_wr_error;
  input wire rob1_wr_keep;

  // Kept lines read back by pipeline 1
  input wire rob1_back_valid;
  input wire [ROB_W-1:0] rob1_back_slot;
  output wire [LINE_W-1:0] rob1_back_data;

  localparam QUEUE_DEPTH = 4;
  localparam QUEUE_W = AXI_ID_W + ADDR_W + AXI_LEN_W + AXI_SIZE_W + AXI_BURST_W;
  localparam DISPATCH_DEPTH = 2;
  localparam DISPATCH_W = SUB_LINE_W + ROB_W;
  localparam OUT_DEPTH = 2;
  localparam OUT_FLAG_W = 3;  // last, error, poison
  localparam OUT_W = AXI_ID_W + OUT_FLAG_W + LINE_W;
  localparam QUEUE_CNT_W = $clog2(QUEUE_DEPTH + 1);
  localparam DISPATCH_CNT_W = $clog2(DISPATCH_DEPTH + 1);
  localparam OUT_CNT_W = $clog2(OUT_DEPTH + 1);

  // Reorder buffer banks
  wire                 rob0_free_valid;
  wire [    ROB_W-1:0] rob0_free_slot;
  wire                 rob0_tail_hit;
  wire                 rob0_tail_leaving;
  wire                 rob0_issue_valid;
  wire [ AXI_ID_W-1:0] rob0_issue_id;
  wire                 rob0_issue_last;
  wire                 rob0_issue_poison;
  wire                 rob0_issue_error;
  wire                 rob0_issue_linked;
  wire [ROB_REF_W-1:0] rob0_issue_next;
  wire [   LINE_W-1:0] rob0_rd_data;
  wire                 rob1_free_valid;
  wire [    ROB_W-1:0] rob1_free_slot;
  wire                 rob1_tail_hit;
  wire                 rob1_tail_leaving;
  wire                 rob1_issue_valid;
  wire [ AXI_ID_W-1:0] rob1_issue_id;
  wire                 rob1_issue_last;
  wire                 rob1_issue_poison;
  wire                 rob1_issue_error;
  wire                 rob1_issue_linked;
  wire [ROB_REF_W-1:0] rob1_issue_next;
  wire [   LINE_W-1:0] rob1_rd_data;

  // ==========================================================================
  // AR intake
  // ==========================================================================

  wire                 axr_queue_ready;
  wire                 axr_accept;

  // Ready rises at the first clock edge after the reset release
  reg                  axr_live_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      axr_live_q <= 1'b0;
    end else begin
      axr_live_q <= 1'b1;
    end
  end

  assign axi_arready = axr_live_q && axr_queue_ready;
  assign axr_accept  = axi_arvalid && axi_arready;

  // Bursts waiting for beat generation
  wire                   axr_queue_valid;
  wire [QUEUE_CNT_W-1:0] axr_queue_count_unused;
  wire                   axr_queue_pop;
  wire [    QUEUE_W-1:0] axr_queue_data;

  snd_fifo #(
      .WIDTH(QUEUE_W),
      .DEPTH(QUEUE_DEPTH)
  ) u_ar_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (axr_accept),
      .in_ready (axr_queue_ready),
      .in_data  ({axi_arid, axi_araddr, axi_arlen, axi_arsize, axi_arburst}),
      .out_valid(axr_queue_valid),
      .out_ready(axr_queue_pop),
      .out_data (axr_queue_data),
      .count    (axr_queue_count_unused)
  );

  // ==========================================================================
  // Beat generation and slot allocation
  // ==========================================================================

  reg axr_gen_valid_q;
  reg [AXI_ID_W-1:0] axr_gen_id_q;
  reg [ADDR_W-1:0] axr_gen_addr_q;
  reg [AXI_LEN_W-1:0] axr_gen_left_q;
  reg [AXI_LEN_W-1:0] axr_gen_len_q;
  reg [AXI_SIZE_W-1:0] axr_gen_size_q;
  reg [AXI_BURST_W-1:0] axr_gen_type_q;
  wire [ADDR_W-1:0] axr_gen_next;
  wire axr_disp0_ready;
  wire axr_disp1_ready;

  wire axr_gen_pipe = axr_gen_addr_q[SUB_SEL_BIT];
  wire axr_gen_room = axr_gen_pipe ? (rob1_free_valid && axr_disp1_ready) : (rob0_free_valid && axr_disp0_ready);
  wire axr_gen_go = axr_gen_valid_q && axr_gen_room;
  wire axr_gen_last = axr_gen_left_q == {AXI_LEN_W{1'b0}};
  wire axr_gen_end = axr_gen_go && axr_gen_last;
  wire [ROB_W-1:0] axr_gen_slot = axr_gen_pipe ? rob1_free_slot : rob0_free_slot;
  wire [ROB_REF_W-1:0] axr_gen_ref = {axr_gen_pipe, axr_gen_slot};

  assign axr_queue_pop = (!axr_gen_valid_q || axr_gen_end) && axr_queue_valid;

  snd_axi_burst u_gen_addr (
      .burst_addr(axr_gen_addr_q),
      .burst_size(axr_gen_size_q),
      .burst_len (axr_gen_len_q),
      .burst_type(axr_gen_type_q),
      .burst_next(axr_gen_next)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      axr_gen_valid_q <= 1'b0;
      axr_gen_id_q    <= {AXI_ID_W{1'b0}};
      axr_gen_addr_q  <= {ADDR_W{1'b0}};
      axr_gen_left_q  <= {AXI_LEN_W{1'b0}};
      axr_gen_len_q   <= {AXI_LEN_W{1'b0}};
      axr_gen_size_q  <= {AXI_SIZE_W{1'b0}};
      axr_gen_type_q  <= {AXI_BURST_W{1'b0}};
    end else if (axr_queue_pop) begin
      axr_gen_valid_q <= 1'b1;
      {axr_gen_id_q, axr_gen_addr_q, axr_gen_left_q, axr_gen_size_q, axr_gen_type_q} <= axr_queue_data;
      axr_gen_len_q <= axr_queue_data[AXI_SIZE_W+AXI_BURST_W+:AXI_LEN_W];
    end else if (axr_gen_end) begin
      axr_gen_valid_q <= 1'b0;
    end else if (axr_gen_go) begin
      axr_gen_addr_q <= axr_gen_next;
      axr_gen_left_q <= axr_gen_left_q - 1'b1;
    end
  end

  // The beat joins the chain of its ID behind the youngest beat still held,
  // in either bank, and is the head of the chain when there is none. Where
  // that beat leaves on R in this cycle, the new beat still links to it and
  // takes the head through the hand-off below, so that the head flags follow
  // the tail search alone and not the R grant.
  wire axr_gen_tail = rob0_tail_hit || rob1_tail_hit;
  wire axr_gen_linked = (rob0_tail_hit && !rob0_tail_leaving) || (rob1_tail_hit && !rob1_tail_leaving);
  wire axr_gen_behind_leaving = axr_gen_go && axr_gen_tail && !axr_gen_linked;

  // Beats to the pipelines, in AR order for each
  wire [DISPATCH_CNT_W-1:0] axr_disp0_count_unused;
  wire [DISPATCH_CNT_W-1:0] axr_disp1_count_unused;
  wire [DISPATCH_W-1:0] axr_disp0_data;
  wire [DISPATCH_W-1:0] axr_disp1_data;

  snd_fifo #(
      .WIDTH(DISPATCH_W),
      .DEPTH(DISPATCH_DEPTH)
  ) u_disp0 (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (axr_gen_go && !axr_gen_pipe),
      .in_ready (axr_disp0_ready),
      .in_data  ({axr_gen_addr_q[ADDR_W-1:SUB_SEL_BIT+1], axr_gen_slot}),
      .out_valid(rd0_valid),
      .out_ready(rd0_ready),
      .out_data (axr_disp0_data),
      .count    (axr_disp0_count_unused)
  );

  snd_fifo #(
      .WIDTH(DISPATCH_W),
      .DEPTH(DISPATCH_DEPTH)
  ) u_disp1 (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (axr_gen_go && axr_gen_pipe),
      .in_ready (axr_disp1_ready),
      .in_data  ({axr_gen_addr_q[ADDR_W-1:SUB_SEL_BIT+1], axr_gen_slot}),
      .out_valid(rd1_valid),
      .out_ready(rd1_ready),
      .out_data (axr_disp1_data),
      .count    (axr_disp1_count_unused)
  );

  assign {rd0_line, rd0_rob} = axr_disp0_data;
  assign {rd1_line, rd1_rob} = axr_disp1_data;

  // ==========================================================================
  // R beat selection
  // ==========================================================================

  reg axr_prefer1_q;
  reg axr_fly_q;
  wire [OUT_CNT_W-1:0] axr_out_count;
  wire axr_out_pop = axi_rvalid && axi_rready;

  // Issue only while the output queue can take the line after the one in
  // flight, counting the beat that leaves in this cycle
  wire axr_out_room = ({1'b0, axr_out_count} + {{OUT_CNT_W{1'b0}}, axr_fly_q}) <=
      ({{OUT_CNT_W{1'b0}}, axr_out_pop} + OUT_DEPTH[OUT_CNT_W:0] - 1'b1);

  // Banks take turns when both have a beat ready
  wire axr_issue = (rob0_issue_valid || rob1_issue_valid) && axr_out_room;
  wire axr_sel_pipe = rob1_issue_valid && (!rob0_issue_valid || axr_prefer1_q);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      axr_prefer1_q <= 1'b0;
    end else if (axr_issue) begin
      axr_prefer1_q <= !axr_sel_pipe;
    end
  end

  // The next beat of the ID becomes the head. A beat that leaves as the tail
  // of its ID hands the head to the beat allocated behind it, and a linked
  // beat to its next, so at most one hand-off is made in a cycle. The bank
  // registers it, decoded, and counts it as a head in the next cycle.
  wire                 axr_hand = axr_issue && (axr_sel_pipe ? rob1_issue_linked : rob0_issue_linked);
  wire [ROB_REF_W-1:0] axr_hand_ref = axr_sel_pipe ? rob1_issue_next : rob0_issue_next;
  wire                 axr_hand_any = axr_hand || axr_gen_behind_leaving;
  wire [ROB_REF_W-1:0] axr_hand_to = axr_hand ? axr_hand_ref : axr_gen_ref;

  // ==========================================================================
  // Reorder buffer banks
  // ==========================================================================

  snd_axi_rob u_rob0 (
      .clk             (clk),
      .rst_n           (rst_n),
      .rob_free_valid  (rob0_free_valid),
      .rob_free_slot   (rob0_free_slot),
      .rob_alloc       (axr_gen_go && !axr_gen_pipe),
      .rob_alloc_id    (axr_gen_id_q),
      .rob_alloc_last  (axr_gen_last),
      .rob_alloc_head  (!axr_gen_tail),
      .rob_tail_id     (axr_gen_id_q),
      .rob_tail_hit    (rob0_tail_hit),
      .rob_tail_leaving(rob0_tail_leaving),
      .rob_link_wr     (axr_gen_go),
      .rob_link_next   (axr_gen_ref),
      .rob_head_set    (axr_hand_any && !axr_hand_to[ROB_W]),
      .rob_head_slot   (axr_hand_to[ROB_W-1:0]),
      .rob_fill_valid  (rob0_wr_valid),
      .rob_fill_slot   (rob0_wr_slot),
      .rob_fill_data   (rob0_wr_data),
      .rob_fill_poison (rob0_wr_poison),
      .rob_fill_error  (rob0_wr_error),
      .rob_fill_keep   (rob0_wr_keep),
      .rob_back_valid  (rob0_back_valid),
      .rob_back_slot   (rob0_back_slot),
      .rob_back_data   (rob0_back_data),
      .rob_issue_valid (rob0_issue_valid),
      .rob_issue_go    (axr_issue && !axr_sel_pipe),
      .rob_issue_id    (rob0_issue_id),
      .rob_issue_last  (rob0_issue_last),
      .rob_issue_poison(rob0_issue_poison),
      .rob_issue_error (rob0_issue_error),
      .rob_issue_linked(rob0_issue_linked),
      .rob_issue_next  (rob0_issue_next),
      .rob_rd_data     (rob0_rd_data)
  );

  snd_axi_rob u_rob1 (
      .clk             (clk),
      .rst_n           (rst_n),
      .rob_free_valid  (rob1_free_valid),
      .rob_free_slot   (rob1_free_slot),
      .rob_alloc       (axr_gen_go && axr_gen_pipe),
      .rob_alloc_id    (axr_gen_id_q),
      .rob_alloc_last  (axr_gen_last),
      .rob_alloc_head  (!axr_gen_tail),
      .rob_tail_id     (axr_gen_id_q),
      .rob_tail_hit    (rob1_tail_hit),
      .rob_tail_leaving(rob1_tail_leaving),
      .rob_link_wr     (axr_gen_go),
      .rob_link_next   (axr_gen_ref),
      .rob_head_set    (axr_hand_any && axr_hand_to[ROB_W]),
      .rob_head_slot   (axr_hand_to[ROB_W-1:0]),
      .rob_fill_valid  (rob1_wr_valid),
      .rob_fill_slot   (rob1_wr_slot),
      .rob_fill_data   (rob1_wr_data),
      .rob_fill_poison (rob1_wr_poison),
      .rob_fill_error  (rob1_wr_error),
      .rob_fill_keep   (rob1_wr_keep),
      .rob_back_valid  (rob1_back_valid),
      .rob_back_slot   (rob1_back_slot),
      .rob_back_data   (rob1_back_data),
      .rob_issue_valid (rob1_issue_valid),
      .rob_issue_go    (axr_issue && axr_sel_pipe),
      .rob_issue_id    (rob1_issue_id),
      .rob_issue_last  (rob1_issue_last),
      .rob_issue_poison(rob1_issue_poison),
      .rob_issue_error (rob1_issue_error),
      .rob_issue_linked(rob1_issue_linked),
      .rob_issue_next  (rob1_issue_next),
      .rob_rd_data     (rob1_rd_data)
  );

  // ==========================================================================
  // R output
  // ==========================================================================

  reg                axr_fly_pipe_q;
  reg [AXI_ID_W-1:0] axr_fly_id_q;
  reg                axr_fly_last_q;
  reg                axr_fly_poison_q;
  reg                axr_fly_error_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      axr_fly_q <= 1'b0;
    end else begin
      axr_fly_q <= axr_issue;
    end
  end

  always @(posedge clk) begin
    if (axr_issue) begin
      axr_fly_pipe_q   <= axr_sel_pipe;
      axr_fly_id_q     <= axr_sel_pipe ? rob1_issue_id : rob0_issue_id;
      axr_fly_last_q   <= axr_sel_pipe ? rob1_issue_last : rob0_issue_last;
      axr_fly_poison_q <= axr_sel_pipe ? rob1_issue_poison : rob0_issue_poison;
      axr_fly_error_q  <= axr_sel_pipe ? rob1_issue_error : rob0_issue_error;
    end
  end

  wire [OUT_W-1:0] axr_out_in = {
    axr_fly_id_q, axr_fly_last_q, axr_fly_error_q, axr_fly_poison_q, axr_fly_pipe_q ? rob1_rd_data : rob0_rd_data
  };
  wire [OUT_W-1:0] axr_out_data;
  wire axr_out_error;
  wire axr_out_ready_unused;

  snd_fifo #(
      .WIDTH(OUT_W),
      .DEPTH(OUT_DEPTH)
  ) u_r_out (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (axr_fly_q),
      .in_ready (axr_out_ready_unused),
      .in_data  (axr_out_in),
      .out_valid(axi_rvalid),
      .out_ready(axi_rready),
      .out_data (axr_out_data),
      .count    (axr_out_count)
  );

  assign {axi_rid, axi_rlast, axr_out_error, axi_ruser, axi_rdata} = axr_out_data;
  assign axi_rresp                                                 = axr_out_error ? RESP_SLVERR : RESP_OKAY;

endmodule
