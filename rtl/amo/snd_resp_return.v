// ============================================================================
// snd_resp_return.v : atomic response merge onto the tagged channel
// ============================================================================

module snd_resp_return (
    input  wire         clk,
    input  wire         rst_n,

    // Pipeline 0 responses
    input  wire         rsp0_valid,
    output wire         rsp0_ready,
    input  wire [  9:0] rsp0_tag,
    input  wire [127:0] rsp0_data,
    input  wire [  1:0] rsp0_status,

    // Pipeline 1 responses
    input  wire         rsp1_valid,
    output wire         rsp1_ready,
    input  wire [  9:0] rsp1_tag,
    input  wire [127:0] rsp1_data,
    input  wire [  1:0] rsp1_status,

    // Decode errors from the port
    input  wire         decerr_valid,
    output wire         decerr_ready,
    input  wire [  9:0] decerr_tag,

    // Atomic response channel
    output wire         amo_rsp_valid,
    input  wire         amo_rsp_ready,
    output wire [  9:0] amo_rsp_tag,
    output wire [127:0] amo_rsp_data,
    output wire [  1:0] amo_rsp_status
);

endmodule
