// ============================================================================
// snd_rr_arbiter_harness.sv : one arbiter width with driver and model
// ============================================================================

module snd_rr_arbiter_harness #(
    parameter int N = 4
) (
    input  logic clk,
    input  logic rst_n,
    output int   errors,
    output int   grants
);

  logic [N-1:0] req;
  logic         advance;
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

  // Model: the search starts just above the last index granted
  int last;

  function automatic logic [N-1:0] expected_grant();
    for (int k = 1; k <= N; k++) begin
      int i = (last + k) % N;
      if (req[i]) return N'(1) << i;
    end
    return '0;
  endfunction

  initial begin
    errors  = 0;
    grants  = 0;
    req     = '0;
    advance = 1'b0;
  end

  // Requesters hold until served on an advance, then drop or ask again
  always @(negedge clk) begin
    for (int i = 0; i < N; i++) begin
      if (!rst_n) begin
        req[i] <= 1'b0;
      end else if (!req[i] || (advance && grant[i])) begin
        req[i] <= ($urandom % 100) < 60;
      end
    end
    advance <= ($urandom % 100) < 70;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last <= N - 1;
    end else begin
      if (grant !== expected_grant()) begin
        errors++;
        if (errors <= 5)
          $display("ERROR N=%0d at %0t: req %b grant %b, expected %b", N, $time, req, grant, expected_grant());
      end
      if (advance && req != '0) begin
        for (int i = 0; i < N; i++) if (expected_grant() == (N'(1) << i)) last <= i;
        grants++;
      end
    end
  end

endmodule
