// ============================================================================
// snd_rr_pick_chk.sv : bound checks of the wide round-robin pick
// ============================================================================

module snd_rr_pick_chk #(
    parameter int N = 128,
    parameter int W = 7
) (
    input logic         clk,
    input logic         rst_n,
    input logic [N-1:0] req,
    input logic         advance,
    input logic         valid,
    input logic [W-1:0] index
);

  localparam int PASS_W = $clog2(N + 1);

  // --------------------------------------------------------------------------
  // Pick shape
  // --------------------------------------------------------------------------

  a_valid_any : assert property (@(posedge clk) disable iff (!rst_n) valid == (req != '0))
  else $error("snd_rr_pick_chk %m: valid %0d with requests %h", $sampled(valid), $sampled(req));

  a_index_requested : assert property (@(posedge clk) disable iff (!rst_n) valid |-> req[index])
  else $error("snd_rr_pick_chk %m: index %0d picked with no request", $sampled(index));

  a_index_known : assert property (@(posedge clk) disable iff (!rst_n) valid |-> !$isunknown(index))
  else $error("snd_rr_pick_chk %m: unknown index");

  // --------------------------------------------------------------------------
  // Fairness
  // --------------------------------------------------------------------------

  // Picks taken by others while a requester holds its request. Round robin
  // lets at most N-1 of them pass before the holder is picked.
  logic [PASS_W-1:0] passed_q[N];

  for (genvar i = 0; i < N; i++) begin : g_fair
    always @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        passed_q[i] <= '0;
      end else if (!req[i] || (advance && valid && index == W'(i))) begin
        passed_q[i] <= '0;
      end else if (advance && valid && passed_q[i] != '1) begin
        passed_q[i] <= passed_q[i] + 1'b1;
      end
    end

    a_fair : assert property (@(posedge clk) disable iff (!rst_n) passed_q[i] <= PASS_W'(N - 1))
    else $error("snd_rr_pick_chk %m: requester %0d passed over %0d times", i, $sampled(passed_q[i]));
  end

endmodule
