// ============================================================================
// snd_axi_front.v : AXI4 slave, burst split and per-ID response order
// ============================================================================

module snd_axi_front (
    input  wire         clk,
    input  wire         rst_n,

    // Write address
    input  wire [  7:0] axi_awid,
    input  wire [ 39:0] axi_awaddr,
    input  wire [  7:0] axi_awlen,
    input  wire [  2:0] axi_awsize,
    input  wire [  1:0] axi_awburst,
    input  wire         axi_awlock,
    input  wire         axi_awvalid,
    output wire         axi_awready,

    // Write data
    input  wire [511:0] axi_wdata,
    input  wire [ 63:0] axi_wstrb,
    input  wire         axi_wlast,
    input  wire         axi_wvalid,
    output wire         axi_wready,

    // Write response
    output wire [  7:0] axi_bid,
    output wire [  1:0] axi_bresp,
    output wire         axi_bvalid,
    input  wire         axi_bready,

    // Read address
    input  wire [  7:0] axi_arid,
    input  wire [ 39:0] axi_araddr,
    input  wire [  7:0] axi_arlen,
    input  wire [  2:0] axi_arsize,
    input  wire [  1:0] axi_arburst,
    input  wire         axi_arlock,
    input  wire         axi_arvalid,
    output wire         axi_arready,

    // Read data
    output wire [  7:0] axi_rid,
    output wire [511:0] axi_rdata,
    output wire [  1:0] axi_rresp,
    output wire         axi_rlast,
    output wire         axi_ruser,
    output wire         axi_rvalid,
    input  wire         axi_rready,

    // Read beats to pipeline 0
    output wire         rd0_valid,
    input  wire         rd0_ready,
    output wire [ 32:0] rd0_line,
    output wire [  6:0] rd0_rob,

    // Read beats to pipeline 1
    output wire         rd1_valid,
    input  wire         rd1_ready,
    output wire [ 32:0] rd1_line,
    output wire [  6:0] rd1_rob,

    // Write beats to pipeline 0
    output wire         wr0_valid,
    input  wire         wr0_ready,
    output wire [ 32:0] wr0_line,
    output wire [511:0] wr0_data,
    output wire [ 63:0] wr0_strb,
    input  wire         wr0_accept,

    // Write beats to pipeline 1
    output wire         wr1_valid,
    input  wire         wr1_ready,
    output wire [ 32:0] wr1_line,
    output wire [511:0] wr1_data,
    output wire [ 63:0] wr1_strb,
    input  wire         wr1_accept,

    // Read lines from pipeline 0
    input  wire         rob0_wr_valid,
    input  wire [  6:0] rob0_wr_slot,
    input  wire [511:0] rob0_wr_data,
    input  wire         rob0_wr_poison,
    input  wire         rob0_wr_error,

    // Read lines from pipeline 1
    input  wire         rob1_wr_valid,
    input  wire [  6:0] rob1_wr_slot,
    input  wire [511:0] rob1_wr_data,
    input  wire         rob1_wr_poison,
    input  wire         rob1_wr_error
);

endmodule
