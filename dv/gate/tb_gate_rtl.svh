// ============================================================================
// tb_gate_rtl.svh : RTL copy beside the netlist, compared at the ports
// ============================================================================

// The netlist is flat and keeps neither the accept interface nor the error
// event outputs of the pipelines. An RTL copy therefore runs on the same
// inputs under the name dut, where the monitors find the pipeline signals
// they observe, and every output of the netlist is compared with it.

wire          rtl_axi_awready;
wire          rtl_axi_wready;
wire  [  7:0] rtl_axi_bid;
wire  [  1:0] rtl_axi_bresp;
wire          rtl_axi_bvalid;
wire          rtl_axi_arready;
wire  [  7:0] rtl_axi_rid;
wire  [511:0] rtl_axi_rdata;
wire  [  1:0] rtl_axi_rresp;
wire          rtl_axi_rlast;
wire          rtl_axi_ruser;
wire          rtl_axi_rvalid;
wire          rtl_amo_req_ready;
wire          rtl_amo_rsp_valid;
wire  [  9:0] rtl_amo_rsp_tag;
wire  [127:0] rtl_amo_rsp_data;
wire  [  1:0] rtl_amo_rsp_status;
wire  [255:0] rtl_amo_req_admit;
wire          rtl_sch_rd_cmd_valid[2];
wire  [ 32:0] rtl_sch_rd_cmd_addr [2];
wire  [  6:0] rtl_sch_rd_cmd_id   [2];
wire          rtl_sch_wr_cmd_valid[2];
wire  [ 32:0] rtl_sch_wr_cmd_addr [2];
wire  [  6:0] rtl_sch_wr_cmd_id   [2];
wire  [639:0] rtl_sch_wr_cmd_data [2];
wire          rtl_apb_pready;
wire  [ 31:0] rtl_apb_prdata;
wire          rtl_apb_pslverr;
wire          rtl_irq;

snd_top dut (
    .clk               (clk),
    .rst_n             (rst_n),
    .axi_awid          (axi_awid),
    .axi_awaddr        (axi_awaddr),
    .axi_awlen         (axi_awlen),
    .axi_awsize        (axi_awsize),
    .axi_awburst       (axi_awburst),
    .axi_awlock        (axi_awlock),
    .axi_awcache       (axi_awcache),
    .axi_awprot        (axi_awprot),
    .axi_awqos         (axi_awqos),
    .axi_awvalid       (axi_awvalid),
    .axi_awready       (rtl_axi_awready),
    .axi_wdata         (axi_wdata),
    .axi_wstrb         (axi_wstrb),
    .axi_wlast         (axi_wlast),
    .axi_wvalid        (axi_wvalid),
    .axi_wready        (rtl_axi_wready),
    .axi_bid           (rtl_axi_bid),
    .axi_bresp         (rtl_axi_bresp),
    .axi_bvalid        (rtl_axi_bvalid),
    .axi_bready        (axi_bready),
    .axi_arid          (axi_arid),
    .axi_araddr        (axi_araddr),
    .axi_arlen         (axi_arlen),
    .axi_arsize        (axi_arsize),
    .axi_arburst       (axi_arburst),
    .axi_arlock        (axi_arlock),
    .axi_arcache       (axi_arcache),
    .axi_arprot        (axi_arprot),
    .axi_arqos         (axi_arqos),
    .axi_arvalid       (axi_arvalid),
    .axi_arready       (rtl_axi_arready),
    .axi_rid           (rtl_axi_rid),
    .axi_rdata         (rtl_axi_rdata),
    .axi_rresp         (rtl_axi_rresp),
    .axi_rlast         (rtl_axi_rlast),
    .axi_ruser         (rtl_axi_ruser),
    .axi_rvalid        (rtl_axi_rvalid),
    .axi_rready        (axi_rready),
    .amo_req_valid     (amo_req_valid),
    .amo_req_ready     (rtl_amo_req_ready),
    .amo_req_tag       (amo_req_tag),
    .amo_req_op        (amo_req_op),
    .amo_req_size      (amo_req_size),
    .amo_req_addr      (amo_req_addr),
    .amo_req_operand0  (amo_req_operand0),
    .amo_req_operand1  (amo_req_operand1),
    .amo_req_operand2  (amo_req_operand2),
    .amo_req_operand3  (amo_req_operand3),
    .amo_req_src       (amo_req_src),
    .amo_req_admit     (rtl_amo_req_admit),
    .amo_rsp_valid     (rtl_amo_rsp_valid),
    .amo_rsp_ready     (amo_rsp_ready),
    .amo_rsp_tag       (rtl_amo_rsp_tag),
    .amo_rsp_data      (rtl_amo_rsp_data),
    .amo_rsp_status    (rtl_amo_rsp_status),
    .sch0_rd_cmd_valid (rtl_sch_rd_cmd_valid[0]),
    .sch0_rd_cmd_addr  (rtl_sch_rd_cmd_addr[0]),
    .sch0_rd_cmd_id    (rtl_sch_rd_cmd_id[0]),
    .sch0_rd_credit    (sch_rd_credit[0]),
    .sch0_wr_cmd_valid (rtl_sch_wr_cmd_valid[0]),
    .sch0_wr_cmd_addr  (rtl_sch_wr_cmd_addr[0]),
    .sch0_wr_cmd_id    (rtl_sch_wr_cmd_id[0]),
    .sch0_wr_cmd_data  (rtl_sch_wr_cmd_data[0]),
    .sch0_wr_credit    (sch_wr_credit[0]),
    .sch0_rd_data_valid(sch_rd_data_valid[0]),
    .sch0_rd_data_id   (sch_rd_data_id[0]),
    .sch0_rd_data      (sch_rd_data[0]),
    .sch0_wr_done_valid(sch_wr_done_valid[0]),
    .sch0_wr_done_id   (sch_wr_done_id[0]),
    .sch1_rd_cmd_valid (rtl_sch_rd_cmd_valid[1]),
    .sch1_rd_cmd_addr  (rtl_sch_rd_cmd_addr[1]),
    .sch1_rd_cmd_id    (rtl_sch_rd_cmd_id[1]),
    .sch1_rd_credit    (sch_rd_credit[1]),
    .sch1_wr_cmd_valid (rtl_sch_wr_cmd_valid[1]),
    .sch1_wr_cmd_addr  (rtl_sch_wr_cmd_addr[1]),
    .sch1_wr_cmd_id    (rtl_sch_wr_cmd_id[1]),
    .sch1_wr_cmd_data  (rtl_sch_wr_cmd_data[1]),
    .sch1_wr_credit    (sch_wr_credit[1]),
    .sch1_rd_data_valid(sch_rd_data_valid[1]),
    .sch1_rd_data_id   (sch_rd_data_id[1]),
    .sch1_rd_data      (sch_rd_data[1]),
    .sch1_wr_done_valid(sch_wr_done_valid[1]),
    .sch1_wr_done_id   (sch_wr_done_id[1]),
    .apb_psel          (apb_psel),
    .apb_penable       (apb_penable),
    .apb_pwrite        (apb_pwrite),
    .apb_paddr         (apb_paddr),
    .apb_pwdata        (apb_pwdata),
    .apb_pstrb         (apb_pstrb),
    .apb_pprot         (apb_pprot),
    .apb_pready        (rtl_apb_pready),
    .apb_prdata        (rtl_apb_prdata),
    .apb_pslverr       (rtl_apb_pslverr),
    .irq               (rtl_irq)
);

// ----------------------------------------------------------------------------
// Comparison on the falling edge
// ----------------------------------------------------------------------------

// Every valid, ready, admit bit and irq is compared in every cycle, reset
// included, so an unknown control output of the netlist fails at once. A payload is
// compared while its valid is high, PSLVERR in access phases.
longint gate_cycles = 0;
int     gate_mismatches = 0;

function automatic void gate_compare(string port, logic [639:0] netlist, logic [639:0] rtl);
  if (netlist !== rtl) begin
    gate_mismatches++;
    fail($sformatf("netlist %s is %0h, RTL %0h", port, netlist, rtl));
  end
endfunction

always @(negedge clk) begin
  gate_cycles++;
  gate_compare("axi_awready", axi_awready, rtl_axi_awready);
  gate_compare("axi_wready", axi_wready, rtl_axi_wready);
  gate_compare("axi_arready", axi_arready, rtl_axi_arready);
  gate_compare("axi_bvalid", axi_bvalid, rtl_axi_bvalid);
  gate_compare("axi_rvalid", axi_rvalid, rtl_axi_rvalid);
  gate_compare("amo_req_ready", amo_req_ready, rtl_amo_req_ready);
  gate_compare("amo_rsp_valid", amo_rsp_valid, rtl_amo_rsp_valid);
  gate_compare("amo_req_admit", amo_req_admit, rtl_amo_req_admit);
  gate_compare("apb_pready", apb_pready, rtl_apb_pready);
  gate_compare("apb_prdata", apb_prdata, rtl_apb_prdata);
  gate_compare("irq", irq, rtl_irq);
  for (int s = 0; s < 2; s++) begin
    gate_compare($sformatf("sch%0d_rd_cmd_valid", s), sch_rd_cmd_valid[s], rtl_sch_rd_cmd_valid[s]);
    gate_compare($sformatf("sch%0d_wr_cmd_valid", s), sch_wr_cmd_valid[s], rtl_sch_wr_cmd_valid[s]);
  end

  if (apb_psel && apb_penable) gate_compare("apb_pslverr", apb_pslverr, rtl_apb_pslverr);
  if (rtl_axi_bvalid) begin
    gate_compare("axi_bid", axi_bid, rtl_axi_bid);
    gate_compare("axi_bresp", axi_bresp, rtl_axi_bresp);
  end
  if (rtl_axi_rvalid) begin
    gate_compare("axi_rid", axi_rid, rtl_axi_rid);
    gate_compare("axi_rdata", axi_rdata, rtl_axi_rdata);
    gate_compare("axi_rresp", axi_rresp, rtl_axi_rresp);
    gate_compare("axi_rlast", axi_rlast, rtl_axi_rlast);
    gate_compare("axi_ruser", axi_ruser, rtl_axi_ruser);
  end
  if (rtl_amo_rsp_valid) begin
    gate_compare("amo_rsp_tag", amo_rsp_tag, rtl_amo_rsp_tag);
    gate_compare("amo_rsp_data", amo_rsp_data, rtl_amo_rsp_data);
    gate_compare("amo_rsp_status", amo_rsp_status, rtl_amo_rsp_status);
  end
  for (int s = 0; s < 2; s++) begin
    if (rtl_sch_rd_cmd_valid[s]) begin
      gate_compare($sformatf("sch%0d_rd_cmd_addr", s), sch_rd_cmd_addr[s], rtl_sch_rd_cmd_addr[s]);
      gate_compare($sformatf("sch%0d_rd_cmd_id", s), sch_rd_cmd_id[s], rtl_sch_rd_cmd_id[s]);
    end
    if (rtl_sch_wr_cmd_valid[s]) begin
      gate_compare($sformatf("sch%0d_wr_cmd_addr", s), sch_wr_cmd_addr[s], rtl_sch_wr_cmd_addr[s]);
      gate_compare($sformatf("sch%0d_wr_cmd_id", s), sch_wr_cmd_id[s], rtl_sch_wr_cmd_id[s]);
      gate_compare($sformatf("sch%0d_wr_cmd_data", s), sch_wr_cmd_data[s], rtl_sch_wr_cmd_data[s]);
    end
  end
end

final $display("summary: netlist against RTL over %0d cycles, %0d mismatches", gate_cycles, gate_mismatches);

// ----------------------------------------------------------------------------
// Tests of the netlist
// ----------------------------------------------------------------------------

`include "tb_gate_tests.svh"
