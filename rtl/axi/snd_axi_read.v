// ============================================================================
// snd_axi_read.v : AXI4 read bursts, beat dispatch and R order
// ============================================================================

module snd_axi_read (
    input wire clk,
    input wire rst_n,

    // Read address
    input  wire [ 7:0] axi_arid,
    input  wire [39:0] axi_araddr,
    input  wire [ 7:0] axi_arlen,
    input  wire [ 2:0] axi_arsize,
    input  wire [ 1:0] axi_arburst,
    input  wire        axi_arvalid,
    output wire        axi_arready,

    // Read data
    output wire [  7:0] axi_rid,
    output wire [511:0] axi_rdata,
    output wire [  1:0] axi_rresp,
    output wire         axi_rlast,
    output wire         axi_ruser,
    output wire         axi_rvalid,
    input  wire         axi_rready,

    // Read beats to pipeline 0
    output wire        rd0_valid,
    input  wire        rd0_ready,
    output wire [32:0] rd0_line,
    output wire [ 6:0] rd0_rob,

    // Read beats to pipeline 1
    output wire        rd1_valid,
    input  wire        rd1_ready,
    output wire [32:0] rd1_line,
    output wire [ 6:0] rd1_rob,

    // Read lines from pipeline 0
    input wire         rob0_wr_valid,
    input wire [  6:0] rob0_wr_slot,
    input wire [511:0] rob0_wr_data,
    input wire         rob0_wr_poison,
    input wire         rob0_wr_error,

    // Read lines from pipeline 1
    input wire         rob1_wr_valid,
    input wire [  6:0] rob1_wr_slot,
    input wire [511:0] rob1_wr_data,
    input wire         rob1_wr_poison,
    input wire         rob1_wr_error
);

  `include "snd_params.vh"

  localparam BURSTS = 32;
  localparam BURST_W = 5;
  localparam REF_W = ROB_W + 1;
  localparam CNT_W = 8;
  localparam SIZE_W_AXI = 3;
  localparam TYPE_W = 2;
  localparam QUEUE_DEPTH = 4;
  localparam QUEUE_W = BURST_W + ADDR_W + AXI_LEN_W + SIZE_W_AXI + TYPE_W;
  localparam DISPATCH_DEPTH = 2;
  localparam DISPATCH_W = SUB_LINE_W + ROB_W;
  localparam OUT_DEPTH = 2;
  localparam OUT_W = AXI_ID_W + 3 + LINE_W;
  localparam QUEUE_CNT_W = $clog2(QUEUE_DEPTH + 1);
  localparam DISPATCH_CNT_W = $clog2(DISPATCH_DEPTH + 1);
  localparam OUT_CNT_W = $clog2(OUT_DEPTH + 1);
  localparam RESP_OKAY = 2'b00;
  localparam RESP_SLVERR = 2'b10;

  integer                 i;

  // Burst table, one entry per accepted AR until its last beat is read out
  reg     [   BURSTS-1:0] axr_valid_q;
  reg     [   BURSTS-1:0] axr_first_q;
  reg     [   BURSTS-1:0] axr_tail_q;
  reg     [   BURSTS-1:0] axr_ready_q;
  reg     [   BURSTS-1:0] axr_succ_valid_q;
  reg     [ AXI_ID_W-1:0] axr_id_q          [0:BURSTS-1];
  reg     [AXI_LEN_W-1:0] axr_len_q         [0:BURSTS-1];
  reg     [    CNT_W-1:0] axr_sent_q        [0:BURSTS-1];
  reg     [    CNT_W-1:0] axr_pending_q     [0:BURSTS-1];
  reg     [    REF_W-1:0] axr_head_q        [0:BURSTS-1];
  reg     [    REF_W-1:0] axr_last_q        [0:BURSTS-1];
  reg     [  BURST_W-1:0] axr_succ_q        [0:BURSTS-1];

  // Reorder buffer banks
  wire                    rob0_free_valid;
  wire    [    ROB_W-1:0] rob0_free_slot;
  wire    [    REF_W-1:0] rob0_link_rd_next;
  wire                    rob0_look_filled;
  wire                    rob0_rd_poison;
  wire                    rob0_rd_error;
  wire    [   LINE_W-1:0] rob0_rd_data;
  wire                    rob1_free_valid;
  wire    [    ROB_W-1:0] rob1_free_slot;
  wire    [    REF_W-1:0] rob1_link_rd_next;
  wire                    rob1_look_filled;
  wire                    rob1_rd_poison;
  wire                    rob1_rd_error;
  wire    [   LINE_W-1:0] rob1_rd_data;

  // ==========================================================================
  // AR intake
  // ==========================================================================

  reg     [  BURST_W-1:0] axr_new;
  wire                    axr_queue_ready;
  wire                    axr_accept;
  wire    [   BURSTS-1:0] axr_id_hit;
  wire    [   BURSTS-1:0] axr_finish_hot;

  always @(*) begin
    axr_new = {BURST_W{1'b0}};
    for (i = BURSTS - 1; i >= 0; i = i - 1) begin
      if (!axr_valid_q[i]) begin
        axr_new = i[BURST_W-1:0];
      end
    end
  end

  // Ready is gated by the reset itself so that it is low throughout reset
  // and still high at the first clock edge after the release.
  assign axi_arready = rst_n && !(&axr_valid_q) && axr_queue_ready;
  assign axr_accept  = axi_arvalid && axi_arready;

  // A new burst waits for the youngest burst of its ID, unless that one
  // sends its last beat in this cycle
  wire                   axr_new_first = !(|axr_id_hit) || (|(axr_id_hit & axr_finish_hot));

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
      .in_data  ({axr_new, axi_araddr, axi_arlen, axi_arsize, axi_arburst}),
      .out_valid(axr_queue_valid),
      .out_ready(axr_queue_pop),
      .out_data (axr_queue_data),
      .count    (axr_queue_count_unused)
  );

  // ==========================================================================
  // Beat generation and slot allocation
  // ==========================================================================

  reg axr_gen_valid_q;
  reg [BURST_W-1:0] axr_gen_burst_q;
  reg [ADDR_W-1:0] axr_gen_addr_q;
  reg [AXI_LEN_W-1:0] axr_gen_left_q;
  reg [AXI_LEN_W-1:0] axr_gen_len_q;
  reg [SIZE_W_AXI-1:0] axr_gen_size_q;
  reg [TYPE_W-1:0] axr_gen_type_q;
  wire [ADDR_W-1:0] axr_gen_next;
  wire axr_disp0_ready;
  wire axr_disp1_ready;

  wire axr_gen_pipe = axr_gen_addr_q[SUB_SEL_BIT];
  wire axr_gen_room = axr_gen_pipe ? (rob1_free_valid && axr_disp1_ready) : (rob0_free_valid && axr_disp0_ready);
  wire axr_gen_go = axr_gen_valid_q && axr_gen_room;
  wire axr_gen_end = axr_gen_go && (axr_gen_left_q == {AXI_LEN_W{1'b0}});
  wire [ROB_W-1:0] axr_gen_slot = axr_gen_pipe ? rob1_free_slot : rob0_free_slot;
  wire [REF_W-1:0] axr_gen_ref = {axr_gen_pipe, axr_gen_slot};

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
      axr_gen_burst_q <= {BURST_W{1'b0}};
      axr_gen_addr_q  <= {ADDR_W{1'b0}};
      axr_gen_left_q  <= {AXI_LEN_W{1'b0}};
      axr_gen_len_q   <= {AXI_LEN_W{1'b0}};
      axr_gen_size_q  <= {SIZE_W_AXI{1'b0}};
      axr_gen_type_q  <= {TYPE_W{1'b0}};
    end else if (axr_queue_pop) begin
      axr_gen_valid_q <= 1'b1;
      {axr_gen_burst_q, axr_gen_addr_q, axr_gen_left_q, axr_gen_size_q, axr_gen_type_q} <= axr_queue_data;
      axr_gen_len_q <= axr_queue_data[SIZE_W_AXI+TYPE_W+:AXI_LEN_W];
    end else if (axr_gen_end) begin
      axr_gen_valid_q <= 1'b0;
    end else if (axr_gen_go) begin
      axr_gen_addr_q <= axr_gen_next;
      axr_gen_left_q <= axr_gen_left_q - 1'b1;
    end
  end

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

  // A beat behind an unsent beat of its burst is linked to the one before
  wire [    CNT_W-1:0] axr_gen_pending = axr_pending_q[axr_gen_burst_q];
  wire [    REF_W-1:0] axr_gen_prev = axr_last_q[axr_gen_burst_q];
  wire                 axr_link_wr = axr_gen_go && (axr_gen_pending != {CNT_W{1'b0}});

  // ==========================================================================
  // R beat selection
  // ==========================================================================

  wire [   BURSTS-1:0] axr_eligible = axr_valid_q & axr_first_q & axr_ready_q;
  wire [   BURSTS-1:0] axr_grant;
  reg  [  BURST_W-1:0] axr_sel;
  wire                 axr_issue;
  reg                  axr_fly_q;
  wire [OUT_CNT_W-1:0] axr_out_count;
  wire                 axr_out_pop = axi_rvalid && axi_rready;

  always @(*) begin
    axr_sel = {BURST_W{1'b0}};
    for (i = 0; i < BURSTS; i = i + 1) begin
      if (axr_grant[i]) begin
        axr_sel = axr_sel | i[BURST_W-1:0];
      end
    end
  end

  // Issue only while the output queue can take the line after the one in
  // flight, counting the beat that leaves in this cycle
  wire axr_out_room = ({1'b0, axr_out_count} + {{OUT_CNT_W{1'b0}}, axr_fly_q}) <=
      ({{OUT_CNT_W{1'b0}}, axr_out_pop} + OUT_DEPTH[OUT_CNT_W:0] - 1'b1);
  assign axr_issue = (|axr_eligible) && axr_out_room;

  snd_rr_arbiter #(
      .N(BURSTS)
  ) u_r_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (axr_eligible),
      .advance(axr_issue),
      .grant  (axr_grant)
  );

  // Selected burst
  wire [  REF_W-1:0] axr_sel_head = axr_head_q[axr_sel];
  wire               axr_sel_pipe = axr_sel_head[ROB_W];
  wire [  ROB_W-1:0] axr_sel_slot = axr_sel_head[ROB_W-1:0];
  wire               axr_sel_last = axr_sent_q[axr_sel] == axr_len_q[axr_sel];
  wire [  REF_W-1:0] axr_sel_link = axr_sel_pipe ? rob1_link_rd_next : rob0_link_rd_next;
  wire               axr_sel_link_filled = axr_sel_link[ROB_W] ? rob1_look_filled : rob0_look_filled;
  wire               axr_finish = axr_issue && axr_sel_last;
  wire               axr_wake = axr_finish && axr_succ_valid_q[axr_sel];
  wire [BURST_W-1:0] axr_wake_burst = axr_succ_q[axr_sel];

  assign axr_finish_hot = axr_finish ? axr_grant : {BURSTS{1'b0}};

  // ==========================================================================
  // Burst table
  // ==========================================================================

  genvar b;
  generate
    for (b = 0; b < BURSTS; b = b + 1) begin : g_burst
      wire alloc = axr_gen_go && (axr_gen_burst_q == b);
      wire send = axr_issue && axr_grant[b];
      wire open = axr_accept && (axr_new == b);
      wire pending_none = axr_pending_q[b] == {CNT_W{1'b0}};
      wire pending_one = axr_pending_q[b] == {{(CNT_W - 1) {1'b0}}, 1'b1};
      wire head_fill = (rob0_wr_valid && !axr_head_q[b][ROB_W] && (rob0_wr_slot == axr_head_q[b][ROB_W-1:0])) ||
          (rob1_wr_valid && axr_head_q[b][ROB_W] && (rob1_wr_slot == axr_head_q[b][ROB_W-1:0]));

      assign axr_id_hit[b] = axr_valid_q[b] && axr_tail_q[b] && (axr_id_q[b] == axi_arid);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          axr_valid_q[b]      <= 1'b0;
          axr_first_q[b]      <= 1'b0;
          axr_tail_q[b]       <= 1'b0;
          axr_ready_q[b]      <= 1'b0;
          axr_succ_valid_q[b] <= 1'b0;
          axr_id_q[b]         <= {AXI_ID_W{1'b0}};
          axr_len_q[b]        <= {AXI_LEN_W{1'b0}};
          axr_sent_q[b]       <= {CNT_W{1'b0}};
          axr_pending_q[b]    <= {CNT_W{1'b0}};
          axr_head_q[b]       <= {REF_W{1'b0}};
          axr_last_q[b]       <= {REF_W{1'b0}};
          axr_succ_q[b]       <= {BURST_W{1'b0}};
        end else if (open) begin
          axr_valid_q[b]      <= 1'b1;
          axr_first_q[b]      <= axr_new_first;
          axr_tail_q[b]       <= 1'b1;
          axr_ready_q[b]      <= 1'b0;
          axr_succ_valid_q[b] <= 1'b0;
          axr_id_q[b]         <= axi_arid;
          axr_len_q[b]        <= axi_arlen;
          axr_sent_q[b]       <= {CNT_W{1'b0}};
          axr_pending_q[b]    <= {CNT_W{1'b0}};
        end else begin
          // Order among bursts of one ID
          if (send && axr_sel_last) begin
            axr_valid_q[b] <= 1'b0;
            axr_first_q[b] <= 1'b0;
          end else if (axr_wake && (axr_wake_burst == b)) begin
            axr_first_q[b] <= 1'b1;
          end
          if (axr_accept && axr_id_hit[b]) begin
            axr_tail_q[b]       <= 1'b0;
            axr_succ_valid_q[b] <= 1'b1;
            axr_succ_q[b]       <= axr_new;
          end

          // Beat counts
          if (send) begin
            axr_sent_q[b] <= axr_sent_q[b] + 1'b1;
          end
          if (alloc && !send) begin
            axr_pending_q[b] <= axr_pending_q[b] + 1'b1;
          end else if (send && !alloc) begin
            axr_pending_q[b] <= axr_pending_q[b] - 1'b1;
          end
          if (alloc) begin
            axr_last_q[b] <= axr_gen_ref;
          end

          // Oldest unsent beat and whether its line is in
          if (send && !pending_one) begin
            axr_head_q[b]  <= axr_sel_link;
            axr_ready_q[b] <= axr_sel_link_filled;
          end else if (alloc && (pending_none || (send && pending_one))) begin
            axr_head_q[b]  <= axr_gen_ref;
            axr_ready_q[b] <= 1'b0;
          end else if (send) begin
            axr_ready_q[b] <= 1'b0;
          end else if (head_fill && !pending_none) begin
            axr_ready_q[b] <= 1'b1;
          end
        end
      end
    end
  endgenerate

  // ==========================================================================
  // Reorder buffer banks
  // ==========================================================================

  snd_axi_rob u_rob0 (
      .clk             (clk),
      .rst_n           (rst_n),
      .rob_free_valid  (rob0_free_valid),
      .rob_free_slot   (rob0_free_slot),
      .rob_alloc       (axr_gen_go && !axr_gen_pipe),
      .rob_link_wr     (axr_link_wr && !axr_gen_prev[ROB_W]),
      .rob_link_wr_slot(axr_gen_prev[ROB_W-1:0]),
      .rob_link_wr_next(axr_gen_ref),
      .rob_link_rd_slot(axr_sel_slot),
      .rob_link_rd_next(rob0_link_rd_next),
      .rob_fill_valid  (rob0_wr_valid),
      .rob_fill_slot   (rob0_wr_slot),
      .rob_fill_data   (rob0_wr_data),
      .rob_fill_poison (rob0_wr_poison),
      .rob_fill_error  (rob0_wr_error),
      .rob_look_slot   (axr_sel_link[ROB_W-1:0]),
      .rob_look_filled (rob0_look_filled),
      .rob_rd_en       (axr_issue && !axr_sel_pipe),
      .rob_rd_slot     (axr_sel_slot),
      .rob_rd_poison   (rob0_rd_poison),
      .rob_rd_error    (rob0_rd_error),
      .rob_rd_data     (rob0_rd_data)
  );

  snd_axi_rob u_rob1 (
      .clk             (clk),
      .rst_n           (rst_n),
      .rob_free_valid  (rob1_free_valid),
      .rob_free_slot   (rob1_free_slot),
      .rob_alloc       (axr_gen_go && axr_gen_pipe),
      .rob_link_wr     (axr_link_wr && axr_gen_prev[ROB_W]),
      .rob_link_wr_slot(axr_gen_prev[ROB_W-1:0]),
      .rob_link_wr_next(axr_gen_ref),
      .rob_link_rd_slot(axr_sel_slot),
      .rob_link_rd_next(rob1_link_rd_next),
      .rob_fill_valid  (rob1_wr_valid),
      .rob_fill_slot   (rob1_wr_slot),
      .rob_fill_data   (rob1_wr_data),
      .rob_fill_poison (rob1_wr_poison),
      .rob_fill_error  (rob1_wr_error),
      .rob_look_slot   (axr_sel_link[ROB_W-1:0]),
      .rob_look_filled (rob1_look_filled),
      .rob_rd_en       (axr_issue && axr_sel_pipe),
      .rob_rd_slot     (axr_sel_slot),
      .rob_rd_poison   (rob1_rd_poison),
      .rob_rd_error    (rob1_rd_error),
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
      axr_fly_id_q     <= axr_id_q[axr_sel];
      axr_fly_last_q   <= axr_sel_last;
      axr_fly_poison_q <= axr_sel_pipe ? rob1_rd_poison : rob0_rd_poison;
      axr_fly_error_q  <= axr_sel_pipe ? rob1_rd_error : rob0_rd_error;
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
