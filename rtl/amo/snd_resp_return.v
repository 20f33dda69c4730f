// ============================================================================
// snd_resp_return.v : atomic response merge onto the tagged channel
// ============================================================================

module snd_resp_return (
    clk,
    rst_n,
    rsp0_valid,
    rsp0_ready,
    rsp0_tag,
    rsp0_data,
    rsp0_status,
    pipe0_rsp_src,
    pipe0_rsp_class,
    rsp1_valid,
    rsp1_ready,
    rsp1_tag,
    rsp1_data,
    rsp1_status,
    pipe1_rsp_src,
    pipe1_rsp_class,
    decerr_valid,
    decerr_ready,
    decerr_tag,
    decerr_src,
    decerr_class,
    decerr_counted,
    amo_rsp_valid,
    amo_rsp_ready,
    amo_rsp_tag,
    amo_rsp_data,
    amo_rsp_status,
    done_valid,
    done_src,
    done_class
);

  // The shared include files hold more constants than this module uses
  /* verilator lint_off UNUSEDPARAM */
  `include "snd_params.vh"
  `include "snd_ops.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;

  // Pipeline 0 responses
  input wire rsp0_valid;
  output wire rsp0_ready;
  input wire [TAG_W-1:0] rsp0_tag;
  input wire [OPND_W-1:0] rsp0_data;
  input wire [STATUS_W-1:0] rsp0_status;
  input wire [SRC_W-1:0] pipe0_rsp_src;
  input wire [CLASS_W-1:0] pipe0_rsp_class;

  // Pipeline 1 responses
  input wire rsp1_valid;
  output wire rsp1_ready;
  input wire [TAG_W-1:0] rsp1_tag;
  input wire [OPND_W-1:0] rsp1_data;
  input wire [STATUS_W-1:0] rsp1_status;
  input wire [SRC_W-1:0] pipe1_rsp_src;
  input wire [CLASS_W-1:0] pipe1_rsp_class;

  // Decode errors from the port
  input wire decerr_valid;
  output wire decerr_ready;
  input wire [TAG_W-1:0] decerr_tag;
  input wire [SRC_W-1:0] decerr_src;
  input wire [CLASS_W-1:0] decerr_class;
  input wire decerr_counted;

  // Atomic response channel
  output wire amo_rsp_valid;
  input wire amo_rsp_ready;
  output wire [TAG_W-1:0] amo_rsp_tag;
  output wire [OPND_W-1:0] amo_rsp_data;
  output wire [STATUS_W-1:0] amo_rsp_status;

  // Response handshake of a counted request
  output wire done_valid;
  output wire [SRC_W-1:0] done_src;
  output wire [CLASS_W-1:0] done_class;

  localparam RSP_DEPTH = 4;
  localparam COUNT_W = $clog2(RSP_DEPTH + 1);
  localparam CHANNEL_W = TAG_W + OPND_W + STATUS_W;

  // Every response carries the requester and class it was counted under,
  // and whether it was counted at all
  localparam RSP_W = CHANNEL_W + SRC_W + CLASS_W + 1;
  localparam SOURCES = 3;
  localparam SRC_PIPE0 = 0;
  localparam SRC_PIPE1 = 1;
  localparam SRC_DECERR = 2;

  // ==========================================================================
  // Response queues, one per pipeline
  // ==========================================================================

  // Readies rise at the first clock edge after the reset release
  reg rtn_live_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rtn_live_q <= 1'b0;
    end else begin
      rtn_live_q <= 1'b1;
    end
  end

  wire rtn_room0;
  wire rtn_room1;

  assign rsp0_ready = rtn_live_q && rtn_room0;
  assign rsp1_ready = rtn_live_q && rtn_room1;

  wire [SOURCES-1:0] rtn_head_valid;
  wire [SOURCES-1:0] rtn_pop;
  wire [  RSP_W-1:0] rtn_head0;
  wire [  RSP_W-1:0] rtn_head1;
  wire [  RSP_W-1:0] rtn_head_decerr;

  // Occupancy is read through the ready flags
  /* verilator lint_off UNUSEDSIGNAL */
  wire [COUNT_W-1:0] rtn_count0;
  wire [COUNT_W-1:0] rtn_count1;
  /* verilator lint_on UNUSEDSIGNAL */

  snd_fifo #(
      .WIDTH(RSP_W),
      .DEPTH(RSP_DEPTH)
  ) u_pipe0_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (rsp0_valid && rtn_live_q),
      .in_ready (rtn_room0),
      .in_data  ({rsp0_tag, rsp0_data, rsp0_status, pipe0_rsp_src, pipe0_rsp_class, 1'b1}),
      .out_valid(rtn_head_valid[SRC_PIPE0]),
      .out_ready(rtn_pop[SRC_PIPE0]),
      .out_data (rtn_head0),
      .count    (rtn_count0)
  );

  snd_fifo #(
      .WIDTH(RSP_W),
      .DEPTH(RSP_DEPTH)
  ) u_pipe1_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (rsp1_valid && rtn_live_q),
      .in_ready (rtn_room1),
      .in_data  ({rsp1_tag, rsp1_data, rsp1_status, pipe1_rsp_src, pipe1_rsp_class, 1'b1}),
      .out_valid(rtn_head_valid[SRC_PIPE1]),
      .out_ready(rtn_pop[SRC_PIPE1]),
      .out_data (rtn_head1),
      .count    (rtn_count1)
  );

  // Decode errors already wait in the port's queue
  assign rtn_head_valid[SRC_DECERR] = decerr_valid;
  assign rtn_head_decerr            = {decerr_tag, {OPND_W{1'b0}}, ST_DECERR, decerr_src, decerr_class, decerr_counted};
  assign decerr_ready               = rtn_pop[SRC_DECERR];

  // ==========================================================================
  // Round-robin among the three sources
  // ==========================================================================

  // While the channel stalls, the arbiter sees only the source it granted,
  // so the response on the channel cannot be replaced by a newer one.
  reg                rtn_hold_q;
  reg  [SOURCES-1:0] rtn_held_q;
  wire [SOURCES-1:0] rtn_grant;
  wire [SOURCES-1:0] rtn_request = rtn_hold_q ? rtn_held_q : rtn_head_valid;
  wire               rtn_fire = amo_rsp_valid && amo_rsp_ready;

  snd_rr_arbiter #(
      .N(SOURCES)
  ) u_arbiter (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (rtn_request),
      .advance(rtn_fire),
      .grant  (rtn_grant)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rtn_hold_q <= 1'b0;
      rtn_held_q <= {SOURCES{1'b0}};
    end else begin
      rtn_hold_q <= amo_rsp_valid && !amo_rsp_ready;
      rtn_held_q <= rtn_grant;
    end
  end

  assign rtn_pop = rtn_grant & {SOURCES{amo_rsp_ready}};

  // ==========================================================================
  // Channel
  // ==========================================================================

  wire [RSP_W-1:0] rtn_response = ({RSP_W{rtn_grant[SRC_PIPE0]}} & rtn_head0) |
                                  ({RSP_W{rtn_grant[SRC_PIPE1]}} & rtn_head1) |
                                  ({RSP_W{rtn_grant[SRC_DECERR]}} & rtn_head_decerr);

  wire rtn_counted = rtn_response[0];

  assign amo_rsp_valid                               = |rtn_request;
  assign {amo_rsp_tag, amo_rsp_data, amo_rsp_status} = rtn_response[RSP_W-1-:CHANNEL_W];

  // A counted response releases its requester and class as it is taken
  assign {done_src, done_class}                      = rtn_response[SRC_W+CLASS_W:1];
  assign done_valid                                  = rtn_fire && rtn_counted;

endmodule
