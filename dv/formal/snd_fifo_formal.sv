// ============================================================================
// snd_fifo_formal.sv : formal wrapper of the flop FIFO
// ============================================================================

module snd_fifo_formal #(
    parameter int WIDTH = 2,
    parameter int DEPTH = 3
) (
    input logic             clk,
    input logic             rst_n,
    input logic             in_valid,
    input logic [WIDTH-1:0] in_data,
    input logic             out_ready
);

  localparam int CNT_W = $clog2(DEPTH + 1);

  logic             in_ready;
  logic             out_valid;
  logic [WIDTH-1:0] out_data;
  logic [CNT_W-1:0] count;

  snd_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_ready (in_ready),
      .in_data  (in_data),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data (out_data),
      .count    (count)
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
  // Reference queue, head in entry 0
  // --------------------------------------------------------------------------

  wire              push = in_valid && in_ready;
  wire              pop = out_valid && out_ready;

  logic [DEPTH-1:0][WIDTH-1:0] ref_q;
  logic [CNT_W-1:0] ref_count_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_count_q <= '0;
    end else begin
      ref_count_q <= ref_count_q + CNT_W'(push) - CNT_W'(pop);
    end
  end

  always @(posedge clk) begin
    for (int i = 0; i < DEPTH; i++) begin
      if (push && (i == int'(ref_count_q) - int'(pop))) begin
        ref_q[i] <= in_data;
      end else if (pop && (i + 1 < DEPTH)) begin
        ref_q[i] <= ref_q[i+1];
      end
    end
  end

  // --------------------------------------------------------------------------
  // Properties
  // --------------------------------------------------------------------------

  f_fifo_count : assert property (@(posedge clk) !rst_n || count == ref_count_q);
  f_fifo_bound : assert property (@(posedge clk) !rst_n || count <= CNT_W'(DEPTH));
  f_fifo_in_ready : assert property (@(posedge clk) !rst_n || in_ready == (ref_count_q != CNT_W'(DEPTH)));
  f_fifo_out_valid : assert property (@(posedge clk) !rst_n || out_valid == (ref_count_q != '0));
  f_fifo_head : assert property (@(posedge clk) !rst_n || !out_valid || out_data == ref_q[0]);

endmodule
