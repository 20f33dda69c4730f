// ============================================================================
// snd_ecc_encoder.v : RS(10,8) line encoder with poison pattern
// ============================================================================

module snd_ecc_encoder #(
    parameter META_W = 8
) (
    input  wire              clk,
    input  wire              rst_n,
    input  wire              in_valid,
    input  wire [     511:0] in_line,
    input  wire              in_poison,
    input  wire [META_W-1:0] in_meta,
    output wire              out_valid,
    output wire [     639:0] out_codeword,
    output wire [META_W-1:0] out_meta
);

endmodule
