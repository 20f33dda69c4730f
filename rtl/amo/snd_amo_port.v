// ============================================================================
// snd_amo_port.v : atomic request intake, decode and routing
// ============================================================================

module snd_amo_port (
    input  wire         clk,
    input  wire         rst_n,

    // Atomic request channel
    input  wire         amo_req_valid,
    output wire         amo_req_ready,
    input  wire [  9:0] amo_req_tag,
    input  wire [  3:0] amo_req_op,
    input  wire [  2:0] amo_req_size,
    input  wire [ 39:0] amo_req_addr,
    input  wire [127:0] amo_req_operand0,
    input  wire [127:0] amo_req_operand1,

    // Legal requests to pipeline 0
    output wire         amo0_valid,
    input  wire         amo0_ready,
    output wire [ 32:0] amo0_line,
    output wire [  5:0] amo0_offset,
    output wire [  3:0] amo0_op,
    output wire [  2:0] amo0_size,
    output wire [  9:0] amo0_tag,
    output wire [127:0] amo0_operand0,
    output wire [127:0] amo0_operand1,

    // Legal requests to pipeline 1
    output wire         amo1_valid,
    input  wire         amo1_ready,
    output wire [ 32:0] amo1_line,
    output wire [  5:0] amo1_offset,
    output wire [  3:0] amo1_op,
    output wire [  2:0] amo1_size,
    output wire [  9:0] amo1_tag,
    output wire [127:0] amo1_operand0,
    output wire [127:0] amo1_operand1,

    // Decode errors to the response return
    output wire         decerr_valid,
    input  wire         decerr_ready,
    output wire [  9:0] decerr_tag
);

endmodule
