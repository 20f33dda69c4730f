// ============================================================================
// snd_top.v : Soundings-AMO engine top level
// ============================================================================

module snd_top (
    input  wire         clk,
    input  wire         rst_n,

    // AXI4 slave, write address
    input  wire [  7:0] axi_awid,
    input  wire [ 39:0] axi_awaddr,
    input  wire [  7:0] axi_awlen,
    input  wire [  2:0] axi_awsize,
    input  wire [  1:0] axi_awburst,
    input  wire         axi_awlock,
    input  wire [  3:0] axi_awcache,
    input  wire [  2:0] axi_awprot,
    input  wire [  3:0] axi_awqos,
    input  wire         axi_awvalid,
    output wire         axi_awready,

    // AXI4 slave, write data
    input  wire [511:0] axi_wdata,
    input  wire [ 63:0] axi_wstrb,
    input  wire         axi_wlast,
    input  wire         axi_wvalid,
    output wire         axi_wready,

    // AXI4 slave, write response
    output wire [  7:0] axi_bid,
    output wire [  1:0] axi_bresp,
    output wire         axi_bvalid,
    input  wire         axi_bready,

    // AXI4 slave, read address
    input  wire [  7:0] axi_arid,
    input  wire [ 39:0] axi_araddr,
    input  wire [  7:0] axi_arlen,
    input  wire [  2:0] axi_arsize,
    input  wire [  1:0] axi_arburst,
    input  wire         axi_arlock,
    input  wire [  3:0] axi_arcache,
    input  wire [  2:0] axi_arprot,
    input  wire [  3:0] axi_arqos,
    input  wire         axi_arvalid,
    output wire         axi_arready,

    // AXI4 slave, read data
    output wire [  7:0] axi_rid,
    output wire [511:0] axi_rdata,
    output wire [  1:0] axi_rresp,
    output wire         axi_rlast,
    output wire         axi_ruser,
    output wire         axi_rvalid,
    input  wire         axi_rready,

    // Atomic requests
    input  wire         amo_req_valid,
    output wire         amo_req_ready,
    input  wire [  9:0] amo_req_tag,
    input  wire [  3:0] amo_req_op,
    input  wire [  2:0] amo_req_size,
    input  wire [ 39:0] amo_req_addr,
    input  wire [127:0] amo_req_operand0,
    input  wire [127:0] amo_req_operand1,

    // Atomic responses
    output wire         amo_rsp_valid,
    input  wire         amo_rsp_ready,
    output wire [  9:0] amo_rsp_tag,
    output wire [127:0] amo_rsp_data,
    output wire [  1:0] amo_rsp_status,

    // Scheduler, subchannel 0
    output wire         sch0_rd_cmd_valid,
    output wire [ 32:0] sch0_rd_cmd_addr,
    output wire [  6:0] sch0_rd_cmd_id,
    input  wire         sch0_rd_credit,
    output wire         sch0_wr_cmd_valid,
    output wire [ 32:0] sch0_wr_cmd_addr,
    output wire [  6:0] sch0_wr_cmd_id,
    output wire [639:0] sch0_wr_cmd_data,
    input  wire         sch0_wr_credit,
    input  wire         sch0_rd_data_valid,
    input  wire [  6:0] sch0_rd_data_id,
    input  wire [639:0] sch0_rd_data,
    input  wire         sch0_wr_done_valid,
    input  wire [  6:0] sch0_wr_done_id,

    // Scheduler, subchannel 1
    output wire         sch1_rd_cmd_valid,
    output wire [ 32:0] sch1_rd_cmd_addr,
    output wire [  6:0] sch1_rd_cmd_id,
    input  wire         sch1_rd_credit,
    output wire         sch1_wr_cmd_valid,
    output wire [ 32:0] sch1_wr_cmd_addr,
    output wire [  6:0] sch1_wr_cmd_id,
    output wire [639:0] sch1_wr_cmd_data,
    input  wire         sch1_wr_credit,
    input  wire         sch1_rd_data_valid,
    input  wire [  6:0] sch1_rd_data_id,
    input  wire [639:0] sch1_rd_data,
    input  wire         sch1_wr_done_valid,
    input  wire [  6:0] sch1_wr_done_id,

    // APB4 registers
    input  wire         apb_psel,
    input  wire         apb_penable,
    input  wire         apb_pwrite,
    input  wire [ 11:0] apb_paddr,
    input  wire [ 31:0] apb_pwdata,
    input  wire [  3:0] apb_pstrb,
    input  wire [  2:0] apb_pprot,
    output wire         apb_pready,
    output wire [ 31:0] apb_prdata,
    output wire         apb_pslverr,

    // Interrupt
    output wire         irq
);

  `include "snd_params.vh"

  // ==========================================================================
  // Configuration
  // ==========================================================================

  wire         cfg_strict;
  wire         cfg_ue_error;
  wire         cfg_demand_scrub;
  wire [ 15:0] cfg_wb_delay;

  snd_regs u_regs (
      .clk             (clk),
      .rst_n           (rst_n),
      .apb_psel        (apb_psel),
      .apb_penable     (apb_penable),
      .apb_pwrite      (apb_pwrite),
      .apb_paddr       (apb_paddr),
      .apb_pwdata      (apb_pwdata),
      .apb_pstrb       (apb_pstrb),
      .apb_pready      (regs_pready),
      .apb_prdata      (apb_prdata),
      .apb_pslverr     (apb_pslverr),
      .cfg_strict      (cfg_strict),
      .cfg_ue_error    (cfg_ue_error),
      .cfg_demand_scrub(cfg_demand_scrub),
      .cfg_wb_delay    (cfg_wb_delay)
  );

  wire regs_pready;
  assign apb_pready = regs_pready & rst_n;
  assign irq        = 1'b0;


endmodule
