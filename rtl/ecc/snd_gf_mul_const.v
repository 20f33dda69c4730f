// ============================================================================
// snd_gf_mul_const.v : GF(2^8) multiply by a constant
// ============================================================================

module snd_gf_mul_const #(
    parameter [7:0] FACTOR = 8'h01
) (
    in_symbol,
    out_symbol
);

  // The shared include files hold more constants than this module uses
  /* verilator lint_off UNUSEDPARAM */
  `include "snd_ecc.vh"
  `include "snd_gf.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire [SYM_W-1:0] in_symbol;
  output wire [SYM_W-1:0] out_symbol;

  localparam [SYM_W*SYM_W-1:0] COLUMNS = gf_columns(FACTOR);

  // XOR of the columns picked by the input bits
  reg [SYM_W-1:0] product;
  integer column;
  always @* begin
    product = {SYM_W{1'b0}};
    for (column = 0; column < SYM_W; column = column + 1) begin
      product = product ^ ({SYM_W{in_symbol[column]}} & COLUMNS[SYM_W*column+:SYM_W]);
    end
  end

  assign out_symbol = product;

endmodule
