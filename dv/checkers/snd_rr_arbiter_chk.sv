// ============================================================================
// snd_rr_arbiter_chk.sv : bound checks of the round-robin arbiter
// ============================================================================

module snd_rr_arbiter_chk #(
    parameter int N = 4
) (
    input logic         clk,
    input logic         rst_n,
    input logic [N-1:0] req,
    input logic         advance,
    input logic [N-1:0] grant
);

  localparam int WAIT_W = $clog2(N + 1);

  // --------------------------------------------------------------------------
  // Grant shape
  // --------------------------------------------------------------------------

  a_grant_onehot : assert property (@(posedge clk) disable iff (!rst_n) $onehot0(grant))
  else $error("snd_rr_arbiter_chk %m: grant %b is not one-hot", grant);

  a_grant_requested : assert property (@(posedge clk) disable iff (!rst_n) (grant & ~req) == '0)
  else $error("snd_rr_arbiter_chk %m: grant %b to a requester that is idle (req %b)", grant, req);

  a_grant_when_asked : assert property (@(posedge clk) disable iff (!rst_n) (req != '0) |-> (grant != '0))
  else $error("snd_rr_arbiter_chk %m: requests %b and no grant", req);

  a_grant_known : assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(grant))
  else $error("snd_rr_arbiter_chk %m: unknown grant");

  // --------------------------------------------------------------------------
  // Starvation
  // --------------------------------------------------------------------------

  // Grants taken by others while a requester holds its request. Round robin
  // lets at most N-1 of them pass before the holder is served.
  logic [WAIT_W-1:0] passed_q[N];

  for (genvar i = 0; i < N; i++) begin : g_wait
    always @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        passed_q[i] <= '0;
      end else if (!req[i] || (advance && grant[i])) begin
        passed_q[i] <= '0;
      end else if (advance && (grant != '0)) begin
        passed_q[i] <= passed_q[i] + 1'b1;
      end
    end

    a_no_starve : assert property (@(posedge clk) disable iff (!rst_n) passed_q[i] <= WAIT_W'(N - 1))
    else $error("snd_rr_arbiter_chk %m: requester %0d passed over %0d times", i, passed_q[i]);
  end

endmodule
