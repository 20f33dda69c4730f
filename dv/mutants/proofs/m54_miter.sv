// ============================================================================
// m54_miter.sv : retain write against its M54 copy, from reset
// ============================================================================

// The core is built by the script of m54.sby: both pipelines flattened and
// cut down to the retain write, with its go flag and the encoder inputs as
// outputs, and a miter whose trigger is set when any output of the two
// differs.
module m54_miter (
    input logic clk,
    input logic rst_n
);

  logic trigger;
  logic rt_go;

  m54_core u_core (
      .in_clk     (clk),
      .in_rst_n   (rst_n),
      .gold_rt_go (rt_go),
      .trigger    (trigger)
  );

  // --------------------------------------------------------------------------
  // Start in reset, every other input free
  // --------------------------------------------------------------------------

  logic init = 1'b1;
  always_ff @(posedge clk) init <= 1'b0;

  always_comb begin
    if (init) begin
      assume (!rst_n);
    end
  end

  // --------------------------------------------------------------------------
  // Equal encoder inputs at every cycle
  // --------------------------------------------------------------------------

  always_comb begin
    assert (!trigger);
  end

  // Both copies leave reset and take a retain write
  always_comb begin
    if (!init) begin
      cover (rst_n && rt_go);
    end
  end

endmodule
