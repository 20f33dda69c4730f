// ============================================================================
// snd_fp_add.v : three-stage FP32 and FP64 adder
// ============================================================================

module snd_fp_add #(
    parameter META_W = 16
) (
    input  wire              clk,
    input  wire              rst_n,
    input  wire              in_valid,
    input  wire              in_double,
    input  wire [      63:0] in_a,
    input  wire [      63:0] in_b,
    input  wire [META_W-1:0] in_meta,
    output wire              out_valid,
    output wire [      63:0] out_result,
    output wire [META_W-1:0] out_meta
);

endmodule
