// ============================================================================
// snd_rr_pick.v : wide round-robin pick returning an index
// ============================================================================

module snd_rr_pick #(
    parameter N = 128,
    parameter W = 7
) (
    clk,
    rst_n,
    req,
    advance,
    valid,
    index
);

  input wire clk;
  input wire rst_n;
  input wire [N-1:0] req;
  input wire advance;
  output wire valid;
  output wire [W-1:0] index;

  // The search starts at the index after the last pick. The lowest set bit
  // is found from a prefix OR in log2(N) doubling steps, which keeps the
  // loop from the pointer back to itself shallow for 128 requesters.
  reg [W-1:0] rp_ptr_q;
  reg [N-1:0] rp_from_ptr;
  reg [N-1:0] rp_prefix;

  integer i;
  always @(*) begin
    for (i = 0; i < N; i = i + 1) begin
      rp_from_ptr[i] = (i[W-1:0] >= rp_ptr_q);
    end
  end

  wire [N-1:0] rp_upper = req & rp_from_ptr;
  wire [N-1:0] rp_pool = (rp_upper != {N{1'b0}}) ? rp_upper : req;

  integer d;
  always @(*) begin
    rp_prefix = rp_pool;
    for (d = 1; d < N; d = d * 2) begin
      rp_prefix = rp_prefix | (rp_prefix << d);
    end
  end

  wire [N-1:0] rp_hot = rp_pool & ~(rp_prefix << 1);

  reg  [W-1:0] rp_index;
  always @(*) begin
    rp_index = {W{1'b0}};
    for (i = 0; i < N; i = i + 1) begin
      if (rp_hot[i]) begin
        rp_index = rp_index | i[W-1:0];
      end
    end
  end

  assign valid = (req != {N{1'b0}});
  assign index = rp_index;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rp_ptr_q <= {W{1'b0}};
    end else if (advance && valid) begin
      rp_ptr_q <= rp_index + 1'b1;
    end
  end

endmodule
