// ============================================================================
// snd_ecc_extract.v : line data of an encoder codeword
// ============================================================================

module snd_ecc_extract (
    in_codeword,
    in_poison,
    out_line
);

  // The shared include files hold more constants than this module uses
  /* verilator lint_off UNUSEDPARAM */
  `include "snd_params.vh"
  `include "snd_ecc.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire [CW_W-1:0] in_codeword;
  input wire in_poison;
  output wire [LINE_W-1:0] out_line;

  localparam DATA_DEVICES = SYMS - 2;
  localparam BEAT_DATA_W = DATA_DEVICES * DEV_W;

  // The codeword is taken as the encoder wrote it, with no error to find.
  // Its check devices are not read, and a poisoned codeword gives up the
  // device 0 share, as the decoder delivers a POISON line.
  genvar j;
  generate
    for (j = 0; j < CODEWORDS; j = j + 1) begin : g_codeword
      localparam [BEAT_DATA_W-1:0] LOW_SHARE = {{(BEAT_DATA_W - DEV_W) {1'b0}}, POISON_DEV0[SYM_W*j+:DEV_W]};
      localparam [BEAT_DATA_W-1:0] HIGH_SHARE = {{(BEAT_DATA_W - DEV_W) {1'b0}}, POISON_DEV0[SYM_W*j+DEV_W+:DEV_W]};

      assign out_line[BEAT_DATA_W*(2*j)+:BEAT_DATA_W] =
          in_codeword[BEAT_W*(2*j)+:BEAT_DATA_W] ^ ({BEAT_DATA_W{in_poison}} & LOW_SHARE);
      assign out_line[BEAT_DATA_W*(2*j+1)+:BEAT_DATA_W] =
          in_codeword[BEAT_W*(2*j+1)+:BEAT_DATA_W] ^ ({BEAT_DATA_W{in_poison}} & HIGH_SHARE);
    end
  endgenerate

endmodule
