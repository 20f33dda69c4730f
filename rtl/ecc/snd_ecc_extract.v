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
  `include "snd_poison.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire [CW_W-1:0] in_codeword;
  input wire in_poison;
  output wire [LINE_W-1:0] out_line;

  localparam DATA_DEVICES = SYMS - 2;
  localparam BEAT_DATA_W = DATA_DEVICES * DEV_W;

  // The codeword is taken as the encoder wrote it, with no error to find.
  // Its check devices are not read, and a poisoned codeword gives up its
  // data shares, as the decoder delivers a POISON line.
  wire [LINE_W-1:0] raw_line;

  genvar beat;
  generate
    for (beat = 0; beat < BEATS; beat = beat + 1) begin : g_beat
      assign raw_line[BEAT_DATA_W*beat+:BEAT_DATA_W] = in_codeword[BEAT_W*beat+:BEAT_DATA_W];
    end
  endgenerate

  assign out_line = raw_line ^ ({LINE_W{in_poison}} & POISON_LINE);

endmodule
