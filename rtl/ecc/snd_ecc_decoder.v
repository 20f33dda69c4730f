// ============================================================================
// snd_ecc_decoder.v : fixed-latency chipkill line decoder
// ============================================================================

module snd_ecc_decoder #(
    parameter META_W = 8
) (
    input  wire              clk,
    input  wire              rst_n,
    input  wire              in_valid,
    input  wire [     639:0] in_codeword,
    input  wire [META_W-1:0] in_meta,
    input  wire              mark_valid,
    input  wire [       3:0] mark_device,
    output wire              out_valid,
    output wire [     511:0] out_line,
    output wire [       1:0] out_status,
    output wire [       3:0] out_device,
    output wire              out_marked,
    output wire [META_W-1:0] out_meta
);

endmodule
