// ============================================================================
// snd_axi_write.v : AXI4 write bursts, beat dispatch and B order
// ============================================================================

module snd_axi_write (
    clk,
    rst_n,
    axi_awid,
    axi_awaddr,
    axi_awlen,
    axi_awsize,
    axi_awburst,
    axi_awvalid,
    axi_awready,
    axi_wdata,
    axi_wstrb,
    axi_wvalid,
    axi_wready,
    axi_bid,
    axi_bresp,
    axi_bvalid,
    axi_bready,
    wr0_valid,
    wr0_ready,
    wr0_line,
    wr0_data,
    wr0_strb,
    wr0_accept,
    wr1_valid,
    wr1_ready,
    wr1_line,
    wr1_data,
    wr1_strb,
    wr1_accept
);

  `include "snd_params.vh"
  `include "snd_ops.vh"

  input wire clk;
  input wire rst_n;

  // Write address
  input wire [AXI_ID_W-1:0] axi_awid;
  input wire [ADDR_W-1:0] axi_awaddr;
  input wire [AXI_LEN_W-1:0] axi_awlen;
  input wire [AXI_SIZE_W-1:0] axi_awsize;
  input wire [AXI_BURST_W-1:0] axi_awburst;
  input wire axi_awvalid;
  output wire axi_awready;

  // Write data
  input wire [AXI_DATA_W-1:0] axi_wdata;
  input wire [AXI_STRB_W-1:0] axi_wstrb;
  input wire axi_wvalid;
  output wire axi_wready;

  // Write response
  output wire [AXI_ID_W-1:0] axi_bid;
  output wire [AXI_RESP_W-1:0] axi_bresp;
  output wire axi_bvalid;
  input wire axi_bready;

  // Write beats to pipeline 0
  output wire wr0_valid;
  input wire wr0_ready;
  output wire [SUB_LINE_W-1:0] wr0_line;
  output wire [LINE_W-1:0] wr0_data;
  output wire [STRB_W-1:0] wr0_strb;
  input wire wr0_accept;

  // Write beats to pipeline 1
  output wire wr1_valid;
  input wire wr1_ready;
  output wire [SUB_LINE_W-1:0] wr1_line;
  output wire [LINE_W-1:0] wr1_data;
  output wire [STRB_W-1:0] wr1_strb;
  input wire wr1_accept;

  localparam BURSTS = 16;
  localparam BURST_W = 4;
  localparam COUNT_W = BURST_W + 1;
  localparam LEFT_W = AXI_LEN_W + 1;
  localparam DISPATCH_DEPTH = 2;
  localparam DISPATCH_W = SUB_LINE_W + LINE_W + STRB_W;
  localparam TRACK_DEPTH = 16;
  localparam DISPATCH_CNT_W = $clog2(DISPATCH_DEPTH + 1);
  localparam TRACK_CNT_W = $clog2(TRACK_DEPTH + 1);

  // Burst ring in AW order. Entries from head to gen have all their W
  // beats, entries from gen to tail still wait for them.
  reg [   AXI_ID_W-1:0] axw_id_q    [0:BURSTS-1];
  reg [     ADDR_W-1:0] axw_addr_q  [0:BURSTS-1];
  reg [  AXI_LEN_W-1:0] axw_len_q   [0:BURSTS-1];
  reg [ AXI_SIZE_W-1:0] axw_size_q  [0:BURSTS-1];
  reg [AXI_BURST_W-1:0] axw_type_q  [0:BURSTS-1];
  reg [     LEFT_W-1:0] axw_left_q  [0:BURSTS-1];

  reg [    BURST_W-1:0] axw_head_q;
  reg [    BURST_W-1:0] axw_gen_q;
  reg [    BURST_W-1:0] axw_tail_q;
  reg [    COUNT_W-1:0] axw_count_q;
  reg [    COUNT_W-1:0] axw_wait_q;

  // ==========================================================================
  // AW intake
  // ==========================================================================

  // Ready rises at the first clock edge after the reset release
  reg                   axw_live_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      axw_live_q <= 1'b0;
    end else begin
      axw_live_q <= 1'b1;
    end
  end

  assign axi_awready = axw_live_q && (axw_count_q != BURSTS[COUNT_W-1:0]);

  wire axw_accept = axi_awvalid && axi_awready;
  wire axw_b_fire = axi_bvalid && axi_bready;

  // ==========================================================================
  // W beats
  // ==========================================================================

  reg [AXI_LEN_W-1:0] axw_beat_q;
  reg [ADDR_W-1:0] axw_addr_next_q;
  wire [ADDR_W-1:0] axw_next;
  wire axw_disp0_ready;
  wire axw_disp1_ready;
  wire axw_track0_ready;
  wire axw_track1_ready;

  wire axw_first_beat = axw_beat_q == {AXI_LEN_W{1'b0}};
  wire [ADDR_W-1:0] axw_beat_addr = axw_first_beat ? axw_addr_q[axw_gen_q] : axw_addr_next_q;
  wire axw_beat_pipe = axw_beat_addr[SUB_SEL_BIT];
  wire axw_last_beat = axw_beat_q == axw_len_q[axw_gen_q];
  wire axw_room = axw_beat_pipe ? (axw_disp1_ready && axw_track1_ready) : (axw_disp0_ready && axw_track0_ready);

  // W is taken only for an accepted AW, so W never runs ahead of its burst
  assign axi_wready = axw_live_q && (axw_wait_q != {COUNT_W{1'b0}}) && axw_room;

  wire axw_w_fire = axi_wvalid && axi_wready;
  wire axw_w_end = axw_w_fire && axw_last_beat;

  snd_axi_burst u_beat_addr (
      .burst_addr(axw_beat_addr),
      .burst_size(axw_size_q[axw_gen_q]),
      .burst_len (axw_len_q[axw_gen_q]),
      .burst_type(axw_type_q[axw_gen_q]),
      .burst_next(axw_next)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      axw_beat_q      <= {AXI_LEN_W{1'b0}};
      axw_addr_next_q <= {ADDR_W{1'b0}};
    end else if (axw_w_fire) begin
      axw_beat_q      <= axw_w_end ? {AXI_LEN_W{1'b0}} : axw_beat_q + 1'b1;
      axw_addr_next_q <= axw_next;
    end
  end

  // Beats to the pipelines, in AW and W order for each
  wire [DISPATCH_CNT_W-1:0] axw_disp0_count_unused;
  wire [DISPATCH_CNT_W-1:0] axw_disp1_count_unused;
  wire [DISPATCH_W-1:0] axw_disp_in = {axw_beat_addr[ADDR_W-1:SUB_SEL_BIT+1], axi_wdata, axi_wstrb};
  wire [DISPATCH_W-1:0] axw_disp0_data;
  wire [DISPATCH_W-1:0] axw_disp1_data;

  snd_fifo #(
      .WIDTH(DISPATCH_W),
      .DEPTH(DISPATCH_DEPTH)
  ) u_disp0 (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (axw_w_fire && !axw_beat_pipe),
      .in_ready (axw_disp0_ready),
      .in_data  (axw_disp_in),
      .out_valid(wr0_valid),
      .out_ready(wr0_ready),
      .out_data (axw_disp0_data),
      .count    (axw_disp0_count_unused)
  );

  snd_fifo #(
      .WIDTH(DISPATCH_W),
      .DEPTH(DISPATCH_DEPTH)
  ) u_disp1 (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (axw_w_fire && axw_beat_pipe),
      .in_ready (axw_disp1_ready),
      .in_data  (axw_disp_in),
      .out_valid(wr1_valid),
      .out_ready(wr1_ready),
      .out_data (axw_disp1_data),
      .count    (axw_disp1_count_unused)
  );

  assign {wr0_line, wr0_data, wr0_strb} = axw_disp0_data;
  assign {wr1_line, wr1_data, wr1_strb} = axw_disp1_data;

  // ==========================================================================
  // Tracker accepts
  // ==========================================================================

  // The accepts come late in their cycle from the tracker, so they are
  // registered before they count down a burst. B then follows the acceptance
  // of the last beat by 2 cycles.
  reg axw_acc0_q;
  reg axw_acc1_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      axw_acc0_q <= 1'b0;
      axw_acc1_q <= 1'b0;
    end else begin
      axw_acc0_q <= wr0_accept;
      axw_acc1_q <= wr1_accept;
    end
  end

  // Burst of each beat handed to a pipeline, popped by its registered accept
  // pulses. The entry is pushed with the W beat, ahead of the dispatch, so an
  // accept can never overtake it.
  wire [    BURST_W-1:0] axw_acc0_burst;
  wire [    BURST_W-1:0] axw_acc1_burst;
  wire                   axw_track0_valid_unused;
  wire                   axw_track1_valid_unused;
  wire [TRACK_CNT_W-1:0] axw_track0_count_unused;
  wire [TRACK_CNT_W-1:0] axw_track1_count_unused;

  snd_fifo #(
      .WIDTH(BURST_W),
      .DEPTH(TRACK_DEPTH)
  ) u_track0 (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (axw_w_fire && !axw_beat_pipe),
      .in_ready (axw_track0_ready),
      .in_data  (axw_gen_q),
      .out_valid(axw_track0_valid_unused),
      .out_ready(axw_acc0_q),
      .out_data (axw_acc0_burst),
      .count    (axw_track0_count_unused)
  );

  snd_fifo #(
      .WIDTH(BURST_W),
      .DEPTH(TRACK_DEPTH)
  ) u_track1 (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (axw_w_fire && axw_beat_pipe),
      .in_ready (axw_track1_ready),
      .in_data  (axw_gen_q),
      .out_valid(axw_track1_valid_unused),
      .out_ready(axw_acc1_q),
      .out_data (axw_acc1_burst),
      .count    (axw_track1_count_unused)
  );

  // ==========================================================================
  // Burst ring
  // ==========================================================================

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      axw_head_q  <= {BURST_W{1'b0}};
      axw_gen_q   <= {BURST_W{1'b0}};
      axw_tail_q  <= {BURST_W{1'b0}};
      axw_count_q <= {COUNT_W{1'b0}};
      axw_wait_q  <= {COUNT_W{1'b0}};
    end else begin
      if (axw_accept) begin
        axw_tail_q <= axw_tail_q + 1'b1;
      end
      if (axw_w_end) begin
        axw_gen_q <= axw_gen_q + 1'b1;
      end
      if (axw_b_fire) begin
        axw_head_q <= axw_head_q + 1'b1;
      end
      if (axw_accept && !axw_b_fire) begin
        axw_count_q <= axw_count_q + 1'b1;
      end else if (axw_b_fire && !axw_accept) begin
        axw_count_q <= axw_count_q - 1'b1;
      end
      if (axw_accept && !axw_w_end) begin
        axw_wait_q <= axw_wait_q + 1'b1;
      end else if (axw_w_end && !axw_accept) begin
        axw_wait_q <= axw_wait_q - 1'b1;
      end
    end
  end

  // Beats still to be accepted, per burst
  genvar b;
  generate
    for (b = 0; b < BURSTS; b = b + 1) begin : g_burst
      wire open = axw_accept && (axw_tail_q == b);
      wire take0 = axw_acc0_q && (axw_acc0_burst == b);
      wire take1 = axw_acc1_q && (axw_acc1_burst == b);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          axw_left_q[b] <= {LEFT_W{1'b0}};
        end else if (open) begin
          axw_left_q[b] <= {1'b0, axi_awlen} + 1'b1;
        end else begin
          axw_left_q[b] <= axw_left_q[b] - {{(LEFT_W - 1) {1'b0}}, take0} - {{(LEFT_W - 1) {1'b0}}, take1};
        end
      end

      always @(posedge clk) begin
        if (open) begin
          axw_id_q[b]   <= axi_awid;
          axw_addr_q[b] <= axi_awaddr;
          axw_len_q[b]  <= axi_awlen;
          axw_size_q[b] <= axi_awsize;
          axw_type_q[b] <= axi_awburst;
        end
      end
    end
  endgenerate

  // ==========================================================================
  // Write response
  // ==========================================================================

  assign axi_bvalid = (axw_count_q != {COUNT_W{1'b0}}) && (axw_left_q[axw_head_q] == {LEFT_W{1'b0}});
  assign axi_bid    = axw_id_q[axw_head_q];
  assign axi_bresp  = RESP_OKAY;

endmodule
