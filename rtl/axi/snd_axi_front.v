// ============================================================================
// snd_axi_front.v : AXI4 slave, burst split and per-ID response order
// ============================================================================

module snd_axi_front (
    clk,
    rst_n,
    axi_awid,
    axi_awaddr,
    axi_awlen,
    axi_awsize,
    axi_awburst,
    axi_awlock,
    axi_awvalid,
    axi_awready,
    axi_wdata,
    axi_wstrb,
    axi_wlast,
    axi_wvalid,
    axi_wready,
    axi_bid,
    axi_bresp,
    axi_bvalid,
    axi_bready,
    axi_arid,
    axi_araddr,
    axi_arlen,
    axi_arsize,
    axi_arburst,
    axi_arlock,
    axi_arvalid,
    axi_arready,
    axi_rid,
    axi_rdata,
    axi_rresp,
    axi_rlast,
    axi_ruser,
    axi_rvalid,
    axi_rready,
    rd0_valid,
    rd0_ready,
    rd0_line,
    rd0_rob,
    rd1_valid,
    rd1_ready,
    rd1_line,
    rd1_rob,
    wr0_valid,
    wr0_ready,
    wr0_line,
    wr0_data,
    wr0_strb,
    wr0_accept,
    wr1_valid,
    wr1_ready,
    wr1_line,
    wr1_data,
    wr1_strb,
    wr1_accept,
    rob0_wr_valid,
    rob0_wr_slot,
    rob0_wr_data,
    rob0_wr_poison,
    rob0_wr_error,
    rob0_wr_keep,
    rob0_back_valid,
    rob0_back_slot,
    rob0_back_data,
    rob1_wr_valid,
    rob1_wr_slot,
    rob1_wr_data,
    rob1_wr_poison,
    rob1_wr_error,
    rob1_wr_keep,
    rob1_back_valid,
    rob1_back_slot,
    rob1_back_data
);

  `include "snd_params.vh"

  input wire clk;
  input wire rst_n;

  // Write address
  input wire [AXI_ID_W-1:0] axi_awid;
  input wire [ADDR_W-1:0] axi_awaddr;
  input wire [AXI_LEN_W-1:0] axi_awlen;
  input wire [AXI_SIZE_W-1:0] axi_awsize;
  input wire [AXI_BURST_W-1:0] axi_awburst;
  input wire axi_awlock;
  input wire axi_awvalid;
  output wire axi_awready;

  // Write data
  input wire [AXI_DATA_W-1:0] axi_wdata;
  input wire [AXI_STRB_W-1:0] axi_wstrb;
  input wire axi_wlast;
  input wire axi_wvalid;
  output wire axi_wready;

  // Write response
  output wire [AXI_ID_W-1:0] axi_bid;
  output wire [AXI_RESP_W-1:0] axi_bresp;
  output wire axi_bvalid;
  input wire axi_bready;

  // Read address
  input wire [AXI_ID_W-1:0] axi_arid;
  input wire [ADDR_W-1:0] axi_araddr;
  input wire [AXI_LEN_W-1:0] axi_arlen;
  input wire [AXI_SIZE_W-1:0] axi_arsize;
  input wire [AXI_BURST_W-1:0] axi_arburst;
  input wire axi_arlock;
  input wire axi_arvalid;
  output wire axi_arready;

  // Read data
  output wire [AXI_ID_W-1:0] axi_rid;
  output wire [AXI_DATA_W-1:0] axi_rdata;
  output wire [AXI_RESP_W-1:0] axi_rresp;
  output wire axi_rlast;
  output wire axi_ruser;
  output wire axi_rvalid;
  input wire axi_rready;

  // Read beats to pipeline 0
  output wire rd0_valid;
  input wire rd0_ready;
  output wire [SUB_LINE_W-1:0] rd0_line;
  output wire [ROB_W-1:0] rd0_rob;

  // Read beats to pipeline 1
  output wire rd1_valid;
  input wire rd1_ready;
  output wire [SUB_LINE_W-1:0] rd1_line;
  output wire [ROB_W-1:0] rd1_rob;

  // Write beats to pipeline 0
  output wire wr0_valid;
  input wire wr0_ready;
  output wire [SUB_LINE_W-1:0] wr0_line;
  output wire [LINE_W-1:0] wr0_data;
  output wire [STRB_W-1:0] wr0_strb;
  input wire wr0_accept;

  // Write beats to pipeline 1
  output wire wr1_valid;
  input wire wr1_ready;
  output wire [SUB_LINE_W-1:0] wr1_line;
  output wire [LINE_W-1:0] wr1_data;
  output wire [STRB_W-1:0] wr1_strb;
  input wire wr1_accept;

  // Read lines from pipeline 0
  input wire rob0_wr_valid;
  input wire [ROB_W-1:0] rob0_wr_slot;
  input wire [LINE_W-1:0] rob0_wr_data;
  input wire rob0_wr_poison;
  input wire rob0_wr_error;
  input wire rob0_wr_keep;

  // Kept lines read back by pipeline 0
  input wire rob0_back_valid;
  input wire [ROB_W-1:0] rob0_back_slot;
  output wire [LINE_W-1:0] rob0_back_data;

  // Read lines from pipeline 1
  input wire rob1_wr_valid;
  input wire [ROB_W-1:0] rob1_wr_slot;
  input wire [LINE_W-1:0] rob1_wr_data;
  input wire rob1_wr_poison;
  input wire rob1_wr_error;
  input wire rob1_wr_keep;

  // Kept lines read back by pipeline 1
  input wire rob1_back_valid;
  input wire [ROB_W-1:0] rob1_back_slot;
  output wire [LINE_W-1:0] rob1_back_data;

  // Exclusive accesses run as normal accesses and are answered OKAY
  wire axi_lock_unused = axi_arlock | axi_awlock;

  // ==========================================================================
  // Read bursts
  // ==========================================================================

  snd_axi_read u_read (
      .clk            (clk),
      .rst_n          (rst_n),
      .axi_arid       (axi_arid),
      .axi_araddr     (axi_araddr),
      .axi_arlen      (axi_arlen),
      .axi_arsize     (axi_arsize),
      .axi_arburst    (axi_arburst),
      .axi_arvalid    (axi_arvalid),
      .axi_arready    (axi_arready),
      .axi_rid        (axi_rid),
      .axi_rdata      (axi_rdata),
      .axi_rresp      (axi_rresp),
      .axi_rlast      (axi_rlast),
      .axi_ruser      (axi_ruser),
      .axi_rvalid     (axi_rvalid),
      .axi_rready     (axi_rready),
      .rd0_valid      (rd0_valid),
      .rd0_ready      (rd0_ready),
      .rd0_line       (rd0_line),
      .rd0_rob        (rd0_rob),
      .rd1_valid      (rd1_valid),
      .rd1_ready      (rd1_ready),
      .rd1_line       (rd1_line),
      .rd1_rob        (rd1_rob),
      .rob0_wr_valid  (rob0_wr_valid),
      .rob0_wr_slot   (rob0_wr_slot),
      .rob0_wr_data   (rob0_wr_data),
      .rob0_wr_poison (rob0_wr_poison),
      .rob0_wr_error  (rob0_wr_error),
      .rob0_wr_keep   (rob0_wr_keep),
      .rob0_back_valid(rob0_back_valid),
      .rob0_back_slot (rob0_back_slot),
      .rob0_back_data (rob0_back_data),
      .rob1_wr_valid  (rob1_wr_valid),
      .rob1_wr_slot   (rob1_wr_slot),
      .rob1_wr_data   (rob1_wr_data),
      .rob1_wr_poison (rob1_wr_poison),
      .rob1_wr_error  (rob1_wr_error),
      .rob1_wr_keep   (rob1_wr_keep),
      .rob1_back_valid(rob1_back_valid),
      .rob1_back_slot (rob1_back_slot),
      .rob1_back_data (rob1_back_data)
  );

  // ==========================================================================
  // Write bursts
  // ==========================================================================

  snd_axi_write u_write (
      .clk        (clk),
      .rst_n      (rst_n),
      .axi_awid   (axi_awid),
      .axi_awaddr (axi_awaddr),
      .axi_awlen  (axi_awlen),
      .axi_awsize (axi_awsize),
      .axi_awburst(axi_awburst),
      .axi_awvalid(axi_awvalid),
      .axi_awready(axi_awready),
      .axi_wdata  (axi_wdata),
      .axi_wstrb  (axi_wstrb),
      .axi_wvalid (axi_wvalid),
      .axi_wready (axi_wready),
      .axi_bid    (axi_bid),
      .axi_bresp  (axi_bresp),
      .axi_bvalid (axi_bvalid),
      .axi_bready (axi_bready),
      .wr0_valid  (wr0_valid),
      .wr0_ready  (wr0_ready),
      .wr0_line   (wr0_line),
      .wr0_data   (wr0_data),
      .wr0_strb   (wr0_strb),
      .wr0_accept (wr0_accept),
      .wr1_valid  (wr1_valid),
      .wr1_ready  (wr1_ready),
      .wr1_line   (wr1_line),
      .wr1_data   (wr1_data),
      .wr1_strb   (wr1_strb),
      .wr1_accept (wr1_accept)
  );

  // WLAST is implied by AWLEN, and the bound checker compares the two
  wire axi_wlast_unused = axi_wlast;

endmodule
