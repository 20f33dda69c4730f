// ============================================================================
// snd_rsp_queue.v : atomic response queue with two push ports
// ============================================================================

module snd_rsp_queue #(
    parameter WIDTH = 140,
    parameter DEPTH = 8,
    parameter CNT_W = 4
) (
    input wire clk,
    input wire rst_n,

    // Integer results push on port a, FP results on port b
    input wire             a_valid,
    input wire [WIDTH-1:0] a_data,
    input wire             b_valid,
    input wire [WIDTH-1:0] b_data,

    output wire             out_valid,
    input  wire             out_ready,
    output wire [WIDTH-1:0] out_data,
    output wire [CNT_W-1:0] count
);

  localparam PTR_W = $clog2(DEPTH);

  reg  [WIDTH-1:0] rq_mem_q                                                 [0:DEPTH-1];
  reg  [PTR_W-1:0] rq_wr_ptr_q;
  reg  [PTR_W-1:0] rq_rd_ptr_q;
  reg  [CNT_W-1:0] rq_count_q;

  wire             rq_pop = out_valid && out_ready;
  wire [PTR_W-1:0] rq_b_ptr = rq_wr_ptr_q + {{(PTR_W - 1) {1'b0}}, a_valid};

  assign out_valid = (rq_count_q != {CNT_W{1'b0}});
  assign out_data  = rq_mem_q[rq_rd_ptr_q];
  assign count     = rq_count_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rq_wr_ptr_q <= {PTR_W{1'b0}};
      rq_rd_ptr_q <= {PTR_W{1'b0}};
      rq_count_q  <= {CNT_W{1'b0}};
    end else begin
      rq_wr_ptr_q <= rq_wr_ptr_q + {{(PTR_W - 1) {1'b0}}, a_valid} + {{(PTR_W - 1) {1'b0}}, b_valid};
      if (rq_pop) begin
        rq_rd_ptr_q <= rq_rd_ptr_q + 1'b1;
      end
      rq_count_q <= rq_count_q + {{(CNT_W - 1) {1'b0}}, a_valid} + {{(CNT_W - 1) {1'b0}}, b_valid} -
          {{(CNT_W - 1) {1'b0}}, rq_pop};
    end
  end

  always @(posedge clk) begin
    if (a_valid) begin
      rq_mem_q[rq_wr_ptr_q] <= a_data;
    end
    if (b_valid) begin
      rq_mem_q[rq_b_ptr] <= b_data;
    end
  end

endmodule
