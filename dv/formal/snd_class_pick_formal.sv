// ============================================================================
// snd_class_pick_formal.sv : formal wrapper of the class intake pick
// ============================================================================

module snd_class_pick_formal #(
    parameter int N = 4
) (
    input logic         clk,
    input logic         rst_n,
    input logic [N-1:0] elig,
    input logic         advance
);

  logic [N-1:0] grant;

  // Connected as the atomic source of a pipeline connects its class pick. A
  // class is eligible while its intake holds a request and it is not left
  // out, and the pointer advances when the atomic source is granted.
  snd_rr_arbiter #(
      .N(N)
  ) u_class_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (elig),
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
  // Turns of other classes while a class waits
  // --------------------------------------------------------------------------

  // turn_q[c][d] is set once class d has had a turn since class c became
  // eligible without a turn of its own. A class that is left out stops
  // waiting, and its wait starts again when it is back.
  wire [N-1:0] turn = advance ? grant : '0;

  logic [N-1:0][N-1:0] turn_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      turn_q <= '0;
    end else begin
      for (int c = 0; c < N; c++) begin
        if (!elig[c] || turn[c]) turn_q[c] <= '0;
        else turn_q[c] <= turn_q[c] | turn;
      end
    end
  end

  logic [N-1:0] second_turn;
  logic [N-1:0] skipped;

  always @(*) begin
    for (int c = 0; c < N; c++) begin
      second_turn[c] = elig[c] && ((turn & turn_q[c]) != '0);
      skipped[c] = elig[c] && advance && !grant[c] && turn_q[c] == ~(N'(1) << c);
    end
  end

  // --------------------------------------------------------------------------
  // Properties
  // --------------------------------------------------------------------------

  f_cpick_one_turn : assert property (@(posedge clk) !rst_n || second_turn == '0);
  f_cpick_next : assert property (@(posedge clk) !rst_n || skipped == '0);
  f_cpick_granted : assert property (@(posedge clk) !rst_n || ((grant & ~elig) == '0 &&
      (grant & (grant - 1'b1)) == '0 && (elig == '0 || grant != '0)));

endmodule
