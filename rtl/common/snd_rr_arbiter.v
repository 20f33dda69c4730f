// ============================================================================
// snd_rr_arbiter.v : round-robin arbiter with one-hot grant
// ============================================================================

module snd_rr_arbiter #(
    parameter N = 4
) (
    input  wire         clk,
    input  wire         rst_n,
    input  wire [N-1:0] req,
    input  wire         advance,
    output wire [N-1:0] grant
);

  reg  [  N-1:0] last_q;
  wire [2*N-1:0] req_twice = {req, req};
  wire [2*N-1:0] after_last;
  wire [2*N-1:0] pick;

  // Priority starts just above the last grant
  genvar i;
  generate
    for (i = 0; i < 2 * N; i = i + 1) begin : g_after
      if (i == 0) begin : g_first
        assign after_last[i] = 1'b0;
      end else begin : g_rest
        assign after_last[i] = after_last[i-1] | last_q[(i-1)%N];
      end
    end
  endgenerate

  // First request at or above the start point
  wire [2*N-1:0] masked = req_twice & after_last;
  assign pick  = masked & ~(masked - 1'b1);
  assign grant = pick[N-1:0] | pick[2*N-1:N];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_q <= {{(N - 1) {1'b0}}, 1'b1} << (N - 1);
    end else if (advance && (req != {N{1'b0}})) begin
      last_q <= grant;
    end
  end

endmodule
