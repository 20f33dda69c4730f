// ============================================================================
// tb_gate_reset.sv : reset check of the synthesized netlist
// ============================================================================

`timescale 1ns / 1ps

module tb_gate_reset;

  // ==========================================================================
  // Clock, reset and ports
  // ==========================================================================

  localparam int RESET_CYCLES = 8;
  localparam int IDLE_CYCLES = 64;
  localparam int CONTROLS = 14;

  logic         clk = 0;
  logic         rst_n = 1'bx;

  always #1.5625 clk = ~clk;

  // Every handshake input idles low. The payloads are 0, or unknown with
  // +X_PAYLOAD, because their valids are low.
  logic         axi_awvalid = 0;
  logic         axi_wvalid = 0;
  logic         axi_bready = 0;
  logic         axi_arvalid = 0;
  logic         axi_rready = 0;
  logic         amo_req_valid = 0;
  logic         amo_rsp_ready = 0;
  logic         sch0_rd_credit = 0;
  logic         sch0_wr_credit = 0;
  logic         sch0_rd_data_valid = 0;
  logic         sch0_wr_done_valid = 0;
  logic         sch1_rd_credit = 0;
  logic         sch1_wr_credit = 0;
  logic         sch1_rd_data_valid = 0;
  logic         sch1_wr_done_valid = 0;
  logic         apb_psel = 0;
  logic         apb_penable = 0;

  logic [  7:0] axi_awid;
  logic [ 39:0] axi_awaddr;
  logic [  7:0] axi_awlen;
  logic [  2:0] axi_awsize;
  logic [  1:0] axi_awburst;
  logic         axi_awlock;
  logic [  3:0] axi_awcache;
  logic [  2:0] axi_awprot;
  logic [  3:0] axi_awqos;
  logic [511:0] axi_wdata;
  logic [ 63:0] axi_wstrb;
  logic         axi_wlast;
  logic [  7:0] axi_arid;
  logic [ 39:0] axi_araddr;
  logic [  7:0] axi_arlen;
  logic [  2:0] axi_arsize;
  logic [  1:0] axi_arburst;
  logic         axi_arlock;
  logic [  3:0] axi_arcache;
  logic [  2:0] axi_arprot;
  logic [  3:0] axi_arqos;
  logic [  9:0] amo_req_tag;
  logic [  3:0] amo_req_op;
  logic [  2:0] amo_req_size;
  logic [ 39:0] amo_req_addr;
  logic [127:0] amo_req_operand0;
  logic [127:0] amo_req_operand1;
  logic [127:0] amo_req_operand2;
  logic [127:0] amo_req_operand3;
  logic [  7:0] amo_req_src;
  logic [  6:0] sch0_rd_data_id;
  logic [639:0] sch0_rd_data;
  logic [  6:0] sch0_wr_done_id;
  logic [  6:0] sch1_rd_data_id;
  logic [639:0] sch1_rd_data;
  logic [  6:0] sch1_wr_done_id;
  logic         apb_pwrite;
  logic [ 11:0] apb_paddr;
  logic [ 31:0] apb_pwdata;
  logic [  3:0] apb_pstrb;
  logic [  2:0] apb_pprot;

  wire          axi_awready;
  wire          axi_wready;
  wire  [  7:0] axi_bid;
  wire  [  1:0] axi_bresp;
  wire          axi_bvalid;
  wire          axi_arready;
  wire  [  7:0] axi_rid;
  wire  [511:0] axi_rdata;
  wire  [  1:0] axi_rresp;
  wire          axi_rlast;
  wire          axi_ruser;
  wire          axi_rvalid;
  wire          amo_req_ready;
  wire  [255:0] amo_req_admit;
  wire          amo_rsp_valid;
  wire  [  9:0] amo_rsp_tag;
  wire  [127:0] amo_rsp_data;
  wire  [  1:0] amo_rsp_status;
  wire          sch0_rd_cmd_valid;
  wire  [ 32:0] sch0_rd_cmd_addr;
  wire  [  6:0] sch0_rd_cmd_id;
  wire          sch0_wr_cmd_valid;
  wire  [ 32:0] sch0_wr_cmd_addr;
  wire  [  6:0] sch0_wr_cmd_id;
  wire  [639:0] sch0_wr_cmd_data;
  wire          sch1_rd_cmd_valid;
  wire  [ 32:0] sch1_rd_cmd_addr;
  wire  [  6:0] sch1_rd_cmd_id;
  wire          sch1_wr_cmd_valid;
  wire  [ 32:0] sch1_wr_cmd_addr;
  wire  [  6:0] sch1_wr_cmd_id;
  wire  [639:0] sch1_wr_cmd_data;
  wire          apb_pready;
  wire  [ 31:0] apb_prdata;
  wire          apb_pslverr;
  wire          irq;

  // ==========================================================================
  // Netlist
  // ==========================================================================

  snd_top_gate dut (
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
      .axi_awready       (axi_awready),
      .axi_wdata         (axi_wdata),
      .axi_wstrb         (axi_wstrb),
      .axi_wlast         (axi_wlast),
      .axi_wvalid        (axi_wvalid),
      .axi_wready        (axi_wready),
      .axi_bid           (axi_bid),
      .axi_bresp         (axi_bresp),
      .axi_bvalid        (axi_bvalid),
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
      .axi_arready       (axi_arready),
      .axi_rid           (axi_rid),
      .axi_rdata         (axi_rdata),
      .axi_rresp         (axi_rresp),
      .axi_rlast         (axi_rlast),
      .axi_ruser         (axi_ruser),
      .axi_rvalid        (axi_rvalid),
      .axi_rready        (axi_rready),
      .amo_req_valid     (amo_req_valid),
      .amo_req_ready     (amo_req_ready),
      .amo_req_tag       (amo_req_tag),
      .amo_req_op        (amo_req_op),
      .amo_req_size      (amo_req_size),
      .amo_req_addr      (amo_req_addr),
      .amo_req_operand0  (amo_req_operand0),
      .amo_req_operand1  (amo_req_operand1),
      .amo_req_operand2  (amo_req_operand2),
      .amo_req_operand3  (amo_req_operand3),
      .amo_req_src       (amo_req_src),
      .amo_req_admit     (amo_req_admit),
      .amo_rsp_valid     (amo_rsp_valid),
      .amo_rsp_ready     (amo_rsp_ready),
      .amo_rsp_tag       (amo_rsp_tag),
      .amo_rsp_data      (amo_rsp_data),
      .amo_rsp_status    (amo_rsp_status),
      .sch0_rd_cmd_valid (sch0_rd_cmd_valid),
      .sch0_rd_cmd_addr  (sch0_rd_cmd_addr),
      .sch0_rd_cmd_id    (sch0_rd_cmd_id),
      .sch0_rd_credit    (sch0_rd_credit),
      .sch0_wr_cmd_valid (sch0_wr_cmd_valid),
      .sch0_wr_cmd_addr  (sch0_wr_cmd_addr),
      .sch0_wr_cmd_id    (sch0_wr_cmd_id),
      .sch0_wr_cmd_data  (sch0_wr_cmd_data),
      .sch0_wr_credit    (sch0_wr_credit),
      .sch0_rd_data_valid(sch0_rd_data_valid),
      .sch0_rd_data_id   (sch0_rd_data_id),
      .sch0_rd_data      (sch0_rd_data),
      .sch0_wr_done_valid(sch0_wr_done_valid),
      .sch0_wr_done_id   (sch0_wr_done_id),
      .sch1_rd_cmd_valid (sch1_rd_cmd_valid),
      .sch1_rd_cmd_addr  (sch1_rd_cmd_addr),
      .sch1_rd_cmd_id    (sch1_rd_cmd_id),
      .sch1_rd_credit    (sch1_rd_credit),
      .sch1_wr_cmd_valid (sch1_wr_cmd_valid),
      .sch1_wr_cmd_addr  (sch1_wr_cmd_addr),
      .sch1_wr_cmd_id    (sch1_wr_cmd_id),
      .sch1_wr_cmd_data  (sch1_wr_cmd_data),
      .sch1_wr_credit    (sch1_wr_credit),
      .sch1_rd_data_valid(sch1_rd_data_valid),
      .sch1_rd_data_id   (sch1_rd_data_id),
      .sch1_rd_data      (sch1_rd_data),
      .sch1_wr_done_valid(sch1_wr_done_valid),
      .sch1_wr_done_id   (sch1_wr_done_id),
      .apb_psel          (apb_psel),
      .apb_penable       (apb_penable),
      .apb_pwrite        (apb_pwrite),
      .apb_paddr         (apb_paddr),
      .apb_pwdata        (apb_pwdata),
      .apb_pstrb         (apb_pstrb),
      .apb_pprot         (apb_pprot),
      .apb_pready        (apb_pready),
      .apb_prdata        (apb_prdata),
      .apb_pslverr       (apb_pslverr),
      .irq               (irq)
  );

  // ==========================================================================
  // Control outputs
  // ==========================================================================

  wire [CONTROLS-1:0] control = {
    axi_awready,
    axi_wready,
    axi_arready,
    amo_req_ready,
    apb_pready,
    axi_bvalid,
    axi_rvalid,
    amo_rsp_valid,
    sch0_rd_cmd_valid,
    sch1_rd_cmd_valid,
    sch0_wr_cmd_valid,
    sch1_wr_cmd_valid,
    apb_pslverr,
    irq
  };

  string control_name[CONTROLS] = '{
    "irq",
    "apb_pslverr",
    "sch1_wr_cmd_valid",
    "sch0_wr_cmd_valid",
    "sch1_rd_cmd_valid",
    "sch0_rd_cmd_valid",
    "amo_rsp_valid",
    "axi_rvalid",
    "axi_bvalid",
    "apb_pready",
    "amo_req_ready",
    "axi_arready",
    "axi_wready",
    "axi_awready"
  };

  // The admit vector resets to all ones and stays so while idle, with
  // ENABLE at its reset value 0 and every class intake empty
  localparam int REQUESTERS = 256;

  // Readies that rise in cycle 1 after reset and stay high while idle.
  // PSLVERR is defined in access phases alone, so it must only be known here.
  localparam logic [CONTROLS-1:0] EARLY_READY = 14'b10_1110_0000_0000;
  localparam logic [CONTROLS-1:0] IDLE_CARE = 14'b11_1111_1111_1101;

  // ==========================================================================
  // Checks
  // ==========================================================================

  int    errors = 0;
  int    checks = 0;
  int    cycles = 0;
  bit    x_payload = 0;
  string phase = "start";

  function automatic string names_of(logic [CONTROLS-1:0] bits);
    string list = "";
    for (int i = 0; i < CONTROLS; i++)
      if (bits[i] !== 1'b0) list = {list, " ", control_name[i], "=", $sformatf("%b", control[i])};
    return list;
  endfunction

  function automatic void fail(string msg);
    errors++;
    if (errors <= 40) $display("ERROR @%0t %s: %s", $time, phase, msg);
  endfunction

  // Every control output known, and each equal to wanted where care is set
  function automatic void check(logic [CONTROLS-1:0] wanted, logic [CONTROLS-1:0] care);
    logic [CONTROLS-1:0] unknown;
    logic [CONTROLS-1:0] wrong;
    checks++;
    for (int i = 0; i < CONTROLS; i++) begin
      unknown[i] = (control[i] !== 1'b0 && control[i] !== 1'b1);
      wrong[i]   = !unknown[i] && care[i] && control[i] !== wanted[i];
    end
    if (unknown != 0) fail({"unknown:", names_of(unknown)});
    if (wrong != 0) fail({"wrong value:", names_of(wrong)});
    check_admit();
  endfunction

  function automatic void check_admit();
    int unknown = 0;
    int low = 0;
    for (int r = 0; r < REQUESTERS; r++) begin
      if (amo_req_admit[r] !== 1'b0 && amo_req_admit[r] !== 1'b1) unknown++;
      else if (amo_req_admit[r] === 1'b0) low++;
    end
    if (unknown != 0 || low != 0)
      fail($sformatf("amo_req_admit is %h, %0d bits unknown and %0d low", amo_req_admit, unknown, low));
  endfunction

  function automatic void check_prdata_zero();
    if (apb_prdata !== 32'h0) fail($sformatf("PRDATA is %h outside an access phase", apb_prdata));
  endfunction

  // ==========================================================================
  // Sequence
  // ==========================================================================

  task automatic drive_payloads();
    logic value = x_payload ? 1'bx : 1'b0;
    axi_awid         = {8{value}};
    axi_awaddr       = {40{value}};
    axi_awlen        = {8{value}};
    axi_awsize       = {3{value}};
    axi_awburst      = {2{value}};
    axi_awlock       = value;
    axi_awcache      = {4{value}};
    axi_awprot       = {3{value}};
    axi_awqos        = {4{value}};
    axi_wdata        = {512{value}};
    axi_wstrb        = {64{value}};
    axi_wlast        = value;
    axi_arid         = {8{value}};
    axi_araddr       = {40{value}};
    axi_arlen        = {8{value}};
    axi_arsize       = {3{value}};
    axi_arburst      = {2{value}};
    axi_arlock       = value;
    axi_arcache      = {4{value}};
    axi_arprot       = {3{value}};
    axi_arqos        = {4{value}};
    amo_req_tag      = {10{value}};
    amo_req_op       = {4{value}};
    amo_req_size     = {3{value}};
    amo_req_addr     = {40{value}};
    amo_req_operand0 = {128{value}};
    amo_req_operand1 = {128{value}};
    amo_req_operand2 = {128{value}};
    amo_req_operand3 = {128{value}};
    amo_req_src      = {8{value}};
    sch0_rd_data_id  = {7{value}};
    sch0_rd_data     = {640{value}};
    sch0_wr_done_id  = {7{value}};
    sch1_rd_data_id  = {7{value}};
    sch1_rd_data     = {640{value}};
    sch1_wr_done_id  = {7{value}};
    apb_pwrite       = value;
    apb_paddr        = {12{value}};
    apb_pwdata       = {32{value}};
    apb_pstrb        = {4{value}};
    apb_pprot        = {3{value}};
  endtask

  always @(posedge clk) cycles++;

  // Checks sit on the falling edge, where every output has settled
  task automatic hold_reset(int edges);
    repeat (edges) begin
      @(negedge clk);
      check('0, '1);
    end
  endtask

  // Release just after a rising edge, then cycle 0, cycle 1 and idle cycles
  task automatic release_and_idle(int idle_cycles);
    @(posedge clk);
    rst_n <= #0.2 1'b1;
    phase = "cycle 0";
    @(negedge clk);
    check('0, '1);
    check_prdata_zero();
    for (int n = 1; n <= idle_cycles; n++) begin
      phase = $sformatf("cycle %0d", n);
      @(negedge clk);
      check(EARLY_READY, IDLE_CARE);
      check_prdata_zero();
    end
  endtask

  initial begin
    $timeformat(-9, 2, " ns", 0);
    x_payload = $test$plusargs("X_PAYLOAD");
    drive_payloads();
    $display("reset check: payload inputs %s while their valids are low", x_payload ? "unknown" : "0");

    // Reset goes low at power-up, before the first clock edge
    #0.1 rst_n = 1'b0;
    #0.3 phase = "reset before the first edge";
    check('0, '1);
    phase = "reset held";
    hold_reset(RESET_CYCLES);
    release_and_idle(IDLE_CYCLES);

    // Reset asserted between clock edges must take effect before the next
    @(posedge clk);
    #0.8 rst_n = 1'b0;
    #0.1 phase = "reset asserted between edges";
    check('0, '1);
    phase = "second reset held";
    hold_reset(4);
    release_and_idle(IDLE_CYCLES / 4);

    $display("reset check: %0d checks of %0d control outputs and the %0d admit bits in %0d cycles", checks,
             CONTROLS, REQUESTERS, cycles);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("%0d errors", errors);
      $display("TEST FAILED");
    end
    $finish;
  end

endmodule
