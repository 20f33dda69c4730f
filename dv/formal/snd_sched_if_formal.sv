// ============================================================================
// snd_sched_if_formal.sv : formal wrapper of the scheduler interface
// ============================================================================

module snd_sched_if_formal (
    input logic         clk,
    input logic         rst_n,
    input logic         rd_valid,
    input logic [ 32:0] rd_line,
    input logic [  6:0] rd_id,
    input logic         rd_patrol,
    input logic         rd_held,
    input logic         lk_hit,
    input logic         lk_hold,
    input logic         wr_valid,
    input logic [ 32:0] wr_line,
    input logic [  6:0] wr_id,
    input logic [639:0] wr_codeword,
    input logic         sch_rd_credit,
    input logic         sch_rd_data_valid,
    input logic         sch_wr_credit
);

  localparam int CREDIT_W = 8;
  localparam int SHADOW_W = CREDIT_W + 2;
  localparam logic [SHADOW_W-1:0] CREDIT_MAX = SHADOW_W'((1 << CREDIT_W) - 1);

  logic rd_ready;
  logic wr_ready;
  logic sch_rd_cmd_valid;
  logic sch_wr_cmd_valid;
  logic lk_take;
  logic lk_lookup;

  // Addresses, IDs and codewords are not observed, so synthesis of
  // the model drops their registers
  snd_sched_if u_sched_if (
      .clk              (clk),
      .rst_n            (rst_n),
      .rd_valid         (rd_valid),
      .rd_ready         (rd_ready),
      .rd_line          (rd_line),
      .rd_id            (rd_id),
      .rd_patrol        (rd_patrol),
      .rd_held          (rd_held),
      .lk_valid         (),
      .lk_line          (),
      .lk_id            (),
      .lk_hit           (lk_hit),
      .lk_hold          (lk_hold),
      .lk_take          (lk_take),
      .lk_lookup        (lk_lookup),
      .srv_codeword     (640'd0),
      .wr_valid         (wr_valid),
      .wr_ready         (wr_ready),
      .wr_line          (wr_line),
      .wr_id            (wr_id),
      .wr_codeword      (wr_codeword),
      .fill_valid       (),
      .fill_id          (),
      .fill_codeword    (),
      .srv_fill_valid   (),
      .srv_fill_id      (),
      .srv_fill_held    (),
      .done_valid       (),
      .done_id          (),
      .sch_rd_cmd_valid (sch_rd_cmd_valid),
      .sch_rd_cmd_addr  (),
      .sch_rd_cmd_id    (),
      .sch_rd_credit    (sch_rd_credit),
      .sch_wr_cmd_valid (sch_wr_cmd_valid),
      .sch_wr_cmd_addr  (),
      .sch_wr_cmd_id    (),
      .sch_wr_cmd_data  (),
      .sch_wr_credit    (sch_wr_credit),
      .sch_rd_data_valid(sch_rd_data_valid),
      .sch_rd_data_id   (7'd0),
      .sch_rd_data      (640'd0),
      .sch_wr_done_valid(1'b0),
      .sch_wr_done_id   (7'd0)
  );

  // --------------------------------------------------------------------------
  // Start in reset
  // --------------------------------------------------------------------------

  logic first_q = 1'b1;

  always @(posedge clk) first_q <= 1'b0;

  always @(*) begin
    if (first_q) assume (!rst_n);
  end

  // --------------------------------------------------------------------------
  // Credits granted less commands seen, both before this cycle
  // --------------------------------------------------------------------------

  logic [SHADOW_W-1:0] rd_shadow_q;
  logic [SHADOW_W-1:0] wr_shadow_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_shadow_q <= '0;
      wr_shadow_q <= '0;
    end else begin
      rd_shadow_q <= rd_shadow_q + SHADOW_W'(sch_rd_credit) - SHADOW_W'(sch_rd_cmd_valid);
      wr_shadow_q <= wr_shadow_q + SHADOW_W'(sch_wr_credit) - SHADOW_W'(sch_wr_cmd_valid);
    end
  end

  // Credits the engine holds, counted from the ports
  wire [SHADOW_W-1:0] rd_in_hand = rd_shadow_q - SHADOW_W'(sch_rd_cmd_valid);
  wire [SHADOW_W-1:0] wr_in_hand = wr_shadow_q - SHADOW_W'(sch_wr_cmd_valid);

  // The scheduler never lets the engine hold more than 255 credits of a kind
  always @(*) begin
    if (rst_n && sch_rd_credit) assume (rd_in_hand < CREDIT_MAX);
    if (rst_n && sch_wr_credit) assume (wr_in_hand < CREDIT_MAX);
  end

  // --------------------------------------------------------------------------
  // Properties
  // --------------------------------------------------------------------------

  wire [CREDIT_W-1:0] rd_count = u_sched_if.sif_rd_credit_q;
  wire [CREDIT_W-1:0] wr_count = u_sched_if.sif_wr_credit_q;

  f_sif_rd_cmd_credit : assert property (@(posedge clk) !rst_n || !sch_rd_cmd_valid || rd_shadow_q != '0);
  f_sif_wr_cmd_credit : assert property (@(posedge clk) !rst_n || !sch_wr_cmd_valid || wr_shadow_q != '0);
  f_sif_rd_count : assert property (@(posedge clk) !rst_n || SHADOW_W'(rd_count) == rd_in_hand);
  f_sif_wr_count : assert property (@(posedge clk) !rst_n || SHADOW_W'(wr_count) == wr_in_hand);
  f_sif_rd_no_underflow : assert property (@(posedge clk) !rst_n || !u_sched_if.sif_rd_issue || rd_count != '0);
  f_sif_wr_no_underflow : assert property (@(posedge clk) !rst_n || !u_sched_if.sif_wr_issue || wr_count != '0);
  f_sif_rd_no_overflow : assert property (@(posedge clk)
      !rst_n || !sch_rd_credit || u_sched_if.sif_rd_issue || rd_count != '1);
  f_sif_wr_no_overflow : assert property (@(posedge clk)
      !rst_n || !sch_wr_credit || u_sched_if.sif_wr_issue || wr_count != '1);

  // Served codewords: the queue never overflows, and no read command goes
  // out while one waits. The cache's hit is a free input here.
  f_sif_srvq_room : assert property (@(posedge clk) !rst_n || !u_sched_if.sif_srv_push || u_sched_if.sif_srvq_ready);
  f_sif_srv_quiet : assert property (@(posedge clk) !rst_n || !u_sched_if.sif_srvq_valid || !sch_rd_cmd_valid);

  // The store is left to a patrol check in its cycle
  f_sif_hold : assert property (@(posedge clk) !rst_n || !lk_hold || !lk_take);

  // A held read never loads the read command register and is neither
  // looked up nor served by the cache. Its credit is covered by the counts
  // above, which follow the commands alone.
  f_sif_held_no_cmd : assert property (@(posedge clk)
      !rst_n || !u_sched_if.sif_rd_load || !u_sched_if.sif_rd_head_held);
  f_sif_held_no_lookup : assert property (@(posedge clk)
      !rst_n || !u_sched_if.sif_rd_serve_held || (!lk_take && !lk_lookup));

endmodule
