// ============================================================================
// m47_miter.sv : hazard tracker against its M47 copy, from reset
// ============================================================================

// The core is built by the script of m47.sby: both trackers flattened, every
// register but the fill buffer flags exposed as an output, and a miter whose
// trigger is set when any output of the two differs.
module m47_miter (
    input logic clk,
    input logic rst_n
);

  logic trigger;

  m47_core u_core (
      .in_clk  (clk),
      .in_rst_n(rst_n),
      .trigger (trigger)
  );

  // --------------------------------------------------------------------------
  // Start in reset, with every output and every register but the flags equal
  // --------------------------------------------------------------------------

  logic init = 1'b1;
  always_ff @(posedge clk) init <= 1'b0;

  always_comb begin
    if (init) begin
      assume (!rst_n);
      assume (!trigger);
    end
  end

  // --------------------------------------------------------------------------
  // Equal outputs and registers at every later cycle
  // --------------------------------------------------------------------------

  always_comb begin
    if (!init) begin
      assert (!trigger);
    end
  end

  // The start is satisfiable, and both copies leave reset
  always_comb begin
    if (!init) begin
      cover (rst_n);
    end
  end

endmodule
