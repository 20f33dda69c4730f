// ============================================================================
// snd_rr_pick_formal.sv : formal wrapper of the wide round-robin pick
// ============================================================================

module snd_rr_pick_formal #(
    parameter int N = 4,
    parameter int W = 2
) (
    input logic         clk,
    input logic         rst_n,
    input logic [N-1:0] req,
    input logic         advance
);

  localparam int PASS_W = $clog2(N + 1);

  logic         valid;
  logic [W-1:0] index;

  snd_rr_pick #(
      .N(N),
      .W(W)
  ) u_pick (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (req),
      .advance(advance),
      .valid  (valid),
      .index  (index)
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
  // Picks taken by others while a request is held
  // --------------------------------------------------------------------------

  logic [N-1:0][PASS_W-1:0] passed_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      passed_q <= '0;
    end else begin
      for (int i = 0; i < N; i++) begin
        if (!req[i] || (advance && valid && (index == W'(i)))) begin
          passed_q[i] <= '0;
        end else if (advance && valid) begin
          passed_q[i] <= passed_q[i] + 1'b1;
        end
      end
    end
  end

  wire [N-1:0] starved;

  for (genvar i = 0; i < N; i++) begin : g_starved
    assign starved[i] = passed_q[i] > PASS_W'(N - 1);
  end

  // --------------------------------------------------------------------------
  // Properties
  // --------------------------------------------------------------------------

  f_pick_valid : assert property (@(posedge clk) !rst_n || valid == (req != '0));
  f_pick_requested : assert property (@(posedge clk) !rst_n || !valid || (int'(index) < N && req[index]));
  f_pick_no_starve : assert property (@(posedge clk) !rst_n || starved == '0);

endmodule
