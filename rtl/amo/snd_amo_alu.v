// ============================================================================
// snd_amo_alu.v : single-cycle integer and compare-and-swap unit
// ============================================================================

module snd_amo_alu (
    input  wire [  3:0] op,
    input  wire [  2:0] size,
    input  wire [127:0] old_value,
    input  wire [127:0] operand0,
    input  wire [127:0] operand1,
    output wire [127:0] result,
    output wire         write
);

endmodule
