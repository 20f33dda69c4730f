// ============================================================================
// snd_rr_arbiter_formal.sv : formal wrapper of the round-robin arbiter
// ============================================================================

module snd_rr_arbiter_formal #(
    parameter int N = 4
) (
    input logic         clk,
    input logic         rst_n,
    input logic [N-1:0] req,
    input logic         advance
);

  localparam int WAIT_W = $clog2(N + 1);

  logic [N-1:0] grant;

  snd_rr_arbiter #(
      .N(N)
  ) u_arbiter (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (req),
      .advance(advance),
      .grant  (grant)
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
  // Grants taken by others while a request is held
  // --------------------------------------------------------------------------

  logic [N-1:0][WAIT_W-1:0] passed_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      passed_q <= '0;
    end else begin
      for (int i = 0; i < N; i++) begin
        if (!req[i] || (advance && grant[i])) begin
          passed_q[i] <= '0;
        end else if (advance && (grant != '0)) begin
          passed_q[i] <= passed_q[i] + 1'b1;
        end
      end
    end
  end

  wire [N-1:0] starved;

  for (genvar i = 0; i < N; i++) begin : g_starved
    assign starved[i] = passed_q[i] > WAIT_W'(N - 1);
  end

  // --------------------------------------------------------------------------
  // Properties
  // --------------------------------------------------------------------------

  f_arb_onehot : assert property (@(posedge clk) !rst_n || (grant & (grant - 1'b1)) == '0);
  f_arb_requested : assert property (@(posedge clk) !rst_n || (grant & ~req) == '0);
  f_arb_grant_when_asked : assert property (@(posedge clk) !rst_n || req == '0 || grant != '0);
  f_arb_no_starve : assert property (@(posedge clk) !rst_n || starved == '0);

endmodule
