// ============================================================================
// snd_gf_mul_const.v : GF(2^8) multiply by a constant
// ============================================================================

module snd_gf_mul_const #(
    parameter [7:0] FACTOR = 8'h01
) (
    input  wire [7:0] in_symbol,
    output wire [7:0] out_symbol
);

  // The shared include files hold more constants than this module uses
  /* verilator lint_off UNUSEDPARAM */
  `include "snd_ecc.vh"
  `include "snd_gf.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam [63:0] COLUMNS = gf_columns(FACTOR);

  // XOR of the columns picked by the input bits
  reg [7:0] product;
  integer column;
  always @* begin
    product = 8'h00;
    for (column = 0; column < 8; column = column + 1) begin
      product = product ^ ({8{in_symbol[column]}} & COLUMNS[8*column+:8]);
    end
  end

  assign out_symbol = product;

endmodule
