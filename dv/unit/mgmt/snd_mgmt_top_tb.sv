// ============================================================================
// snd_mgmt_top_tb.sv : patrol, error log and interrupt through snd_top
// ============================================================================

module snd_mgmt_top_tb;

  import snd_ecc_model_pkg::*;

  `include "snd_regs.vh"

  localparam int READ_LATENCY = 20;
  localparam int WRITE_LATENCY = 10;
  localparam int CREDITS = 16;
  localparam int CE_DEVICE = 3;
  localparam int UE_DEVICE_A = 1;
  localparam int UE_DEVICE_B = 6;
  localparam logic [33:0] FIRST_LINE = 34'd16;
  localparam logic [33:0] LAST_LINE = 34'd23;
  localparam logic [33:0] CE_LINE_A = 34'd18;
  localparam logic [33:0] CE_LINE_B = 34'd21;
  localparam logic [33:0] UE_LINE = 34'd22;
  localparam logic [33:0] POISON_LINE_A = 34'd17;
  localparam logic [33:0] POISON_LINE_B = 34'd20;

  logic         clk = 1'b0;
  logic         rst_n = 1'b1;
  longint       cycle = 0;
  int           errors = 0;
  int           watchdog = 60000;

  // AXI and atomic ports stay idle
  logic [  7:0] axi_bid;
  logic [  1:0] axi_bresp;
  logic         axi_bvalid;
  logic [  7:0] axi_rid;
  logic [511:0] axi_rdata;
  logic [  1:0] axi_rresp;
  logic         axi_rlast;
  logic         axi_ruser;
  logic         axi_rvalid;
  logic         axi_awready;
  logic         axi_wready;
  logic         axi_arready;
  logic         amo_req_ready;
  logic         amo_rsp_valid;
  logic [  9:0] amo_rsp_tag;
  logic [127:0] amo_rsp_data;
  logic [  1:0] amo_rsp_status;

  // Scheduler ports, index = subchannel
  logic         sch_rd_cmd_valid  [2];
  logic [ 32:0] sch_rd_cmd_addr   [2];
  logic [  6:0] sch_rd_cmd_id     [2];
  logic         sch_rd_credit     [2];
  logic         sch_wr_cmd_valid  [2];
  logic [ 32:0] sch_wr_cmd_addr   [2];
  logic [  6:0] sch_wr_cmd_id     [2];
  logic [639:0] sch_wr_cmd_data   [2];
  logic         sch_wr_credit     [2];
  logic         sch_rd_data_valid [2];
  logic [  6:0] sch_rd_data_id    [2];
  logic [639:0] sch_rd_data       [2];
  logic         sch_wr_done_valid [2];
  logic [  6:0] sch_wr_done_id    [2];

  logic         apb_psel;
  logic         apb_penable;
  logic         apb_pwrite;
  logic [ 11:0] apb_paddr;
  logic [ 31:0] apb_pwdata;
  logic [  3:0] apb_pstrb;
  logic         apb_pready;
  logic [ 31:0] apb_prdata;
  logic         apb_pslverr;
  logic         irq;

  snd_top dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .axi_awid          (8'h0),
      .axi_awaddr        (40'h0),
      .axi_awlen         (8'h0),
      .axi_awsize        (3'h0),
      .axi_awburst       (2'h0),
      .axi_awlock        (1'b0),
      .axi_awcache       (4'h0),
      .axi_awprot        (3'h0),
      .axi_awqos         (4'h0),
      .axi_awvalid       (1'b0),
      .axi_awready       (axi_awready),
      .axi_wdata         (512'h0),
      .axi_wstrb         (64'h0),
      .axi_wlast         (1'b0),
      .axi_wvalid        (1'b0),
      .axi_wready        (axi_wready),
      .axi_bid           (axi_bid),
      .axi_bresp         (axi_bresp),
      .axi_bvalid        (axi_bvalid),
      .axi_bready        (1'b1),
      .axi_arid          (8'h0),
      .axi_araddr        (40'h0),
      .axi_arlen         (8'h0),
      .axi_arsize        (3'h0),
      .axi_arburst       (2'h0),
      .axi_arlock        (1'b0),
      .axi_arcache       (4'h0),
      .axi_arprot        (3'h0),
      .axi_arqos         (4'h0),
      .axi_arvalid       (1'b0),
      .axi_arready       (axi_arready),
      .axi_rid           (axi_rid),
      .axi_rdata         (axi_rdata),
      .axi_rresp         (axi_rresp),
      .axi_rlast         (axi_rlast),
      .axi_ruser         (axi_ruser),
      .axi_rvalid        (axi_rvalid),
      .axi_rready        (1'b1),
      .amo_req_valid     (1'b0),
      .amo_req_ready     (amo_req_ready),
      .amo_req_tag       (10'h0),
      .amo_req_op        (4'h0),
      .amo_req_size      (3'h0),
      .amo_req_addr      (40'h0),
      .amo_req_operand0  (128'h0),
      .amo_req_operand1  (128'h0),
      .amo_req_operand2  (128'h0),
      .amo_req_operand3  (128'h0),
      .amo_rsp_valid     (amo_rsp_valid),
      .amo_rsp_ready     (1'b1),
      .amo_rsp_tag       (amo_rsp_tag),
      .amo_rsp_data      (amo_rsp_data),
      .amo_rsp_status    (amo_rsp_status),
      .sch0_rd_cmd_valid (sch_rd_cmd_valid[0]),
      .sch0_rd_cmd_addr  (sch_rd_cmd_addr[0]),
      .sch0_rd_cmd_id    (sch_rd_cmd_id[0]),
      .sch0_rd_credit    (sch_rd_credit[0]),
      .sch0_wr_cmd_valid (sch_wr_cmd_valid[0]),
      .sch0_wr_cmd_addr  (sch_wr_cmd_addr[0]),
      .sch0_wr_cmd_id    (sch_wr_cmd_id[0]),
      .sch0_wr_cmd_data  (sch_wr_cmd_data[0]),
      .sch0_wr_credit    (sch_wr_credit[0]),
      .sch0_rd_data_valid(sch_rd_data_valid[0]),
      .sch0_rd_data_id   (sch_rd_data_id[0]),
      .sch0_rd_data      (sch_rd_data[0]),
      .sch0_wr_done_valid(sch_wr_done_valid[0]),
      .sch0_wr_done_id   (sch_wr_done_id[0]),
      .sch1_rd_cmd_valid (sch_rd_cmd_valid[1]),
      .sch1_rd_cmd_addr  (sch_rd_cmd_addr[1]),
      .sch1_rd_cmd_id    (sch_rd_cmd_id[1]),
      .sch1_rd_credit    (sch_rd_credit[1]),
      .sch1_wr_cmd_valid (sch_wr_cmd_valid[1]),
      .sch1_wr_cmd_addr  (sch_wr_cmd_addr[1]),
      .sch1_wr_cmd_id    (sch_wr_cmd_id[1]),
      .sch1_wr_cmd_data  (sch_wr_cmd_data[1]),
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
      .apb_pprot         (3'h0),
      .apb_pready        (apb_pready),
      .apb_prdata        (apb_prdata),
      .apb_pslverr       (apb_pslverr),
      .irq               (irq)
  );

  always #5 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle == watchdog) begin
      $display("TEST FAILED: watchdog at cycle %0d", cycle);
      $finish;
    end
  end

  task automatic fail(string what);
    errors++;
    if (errors <= 10) $display("ERROR cycle %0d: %s", cycle, what);
  endtask

  // ==========================================================================
  // DRAM and scheduler
  // ==========================================================================

  typedef struct {
    longint      due;
    logic [6:0]  id;
    logic [32:0] addr;
  } pending_t;

  cw_t      dram              [2][logic [32:0]];
  int       writes            [logic [33:0]];
  pending_t reads             [2][$];
  pending_t dones             [2][$];
  int       grant_rd          [2];
  int       grant_wr          [2];

  function automatic line_t pattern(logic [33:0] line);
    line_t data;
    for (int i = 0; i < 16; i++) data[32*i+:32] = {line[31:0] ^ 32'(i * 32'h9e37_79b9)};
    return data;
  endfunction

  function automatic cw_t flip_device(cw_t cw, int device, sym_t value);
    for (int j = 0; j < 8; j++) cw = put_sym(cw, device, j, get_sym(cw, device, j) ^ value);
    return cw;
  endfunction

  // Stored codeword of a line, with the injected errors of the first lines
  bit poison_on = 1'b0;

  function automatic cw_t stored(logic [33:0] line);
    cw_t cw;
    if (dram[line[0]].exists(line[33:1])) return dram[line[0]][line[33:1]];
    cw = encode(pattern(line), poison_on && (line == POISON_LINE_A || line == POISON_LINE_B));
    if (line == CE_LINE_A || line == CE_LINE_B) cw = flip_device(cw, CE_DEVICE, 8'h5a);
    if (line == UE_LINE) cw = flip_device(flip_device(cw, UE_DEVICE_A, 8'h11), UE_DEVICE_B, 8'h80);
    return cw;
  endfunction

  // Commands are sampled at the rising edge, returns driven at the falling
  // edge. Each return grants its credit back.
  always @(posedge clk) begin
    if (rst_n) begin
      for (int s = 0; s < 2; s++) begin
        if (sch_rd_cmd_valid[s]) begin
          reads[s].push_back('{cycle + READ_LATENCY, sch_rd_cmd_id[s], sch_rd_cmd_addr[s]});
        end
        if (sch_wr_cmd_valid[s]) begin
          dram[s][sch_wr_cmd_addr[s]] = sch_wr_cmd_data[s];
          if (writes.exists({sch_wr_cmd_addr[s], 1'(s)})) writes[{sch_wr_cmd_addr[s], 1'(s)}]++;
          else writes[{sch_wr_cmd_addr[s], 1'(s)}] = 1;
          dones[s].push_back('{cycle + WRITE_LATENCY, sch_wr_cmd_id[s], sch_wr_cmd_addr[s]});
        end
      end
    end
  end

  always @(negedge clk) begin
    for (int s = 0; s < 2; s++) begin
      sch_rd_credit[s]     = 1'b0;
      sch_wr_credit[s]     = 1'b0;
      sch_rd_data_valid[s] = 1'b0;
      sch_wr_done_valid[s] = 1'b0;
      if (!rst_n) begin
        reads[s].delete();
        dones[s].delete();
        grant_rd[s] = CREDITS;
        grant_wr[s] = CREDITS;
        continue;
      end
      if (reads[s].size() != 0 && reads[s][0].due <= cycle) begin
        sch_rd_data_valid[s] = 1'b1;
        sch_rd_data_id[s]    = reads[s][0].id;
        sch_rd_data[s]       = stored({reads[s][0].addr, 1'(s)});
        void'(reads[s].pop_front());
        grant_rd[s]++;
      end
      if (dones[s].size() != 0 && dones[s][0].due <= cycle) begin
        sch_wr_done_valid[s] = 1'b1;
        sch_wr_done_id[s]    = dones[s][0].id;
        void'(dones[s].pop_front());
        grant_wr[s]++;
      end
      if (grant_rd[s] != 0) begin
        sch_rd_credit[s] = 1'b1;
        grant_rd[s]--;
      end
      if (grant_wr[s] != 0) begin
        sch_wr_credit[s] = 1'b1;
        grant_wr[s]--;
      end
    end
  end

  // ==========================================================================
  // Scrub requests seen at the tracker accept interfaces
  // ==========================================================================

  localparam logic [2:0] KIND_SCRUB = 3'd4;
  logic [33:0] scrubbed[$];

  // In an idle pipeline a request taken in cycle t is accepted in t+1
  longint taken_at[2];
  longint first_taken = -1;
  bit     idle_check = 1'b0;

  always @(posedge clk) begin
    for (int s = 0; s < 2; s++) begin
      if (rst_n && (s ? dut.scrub1_valid && dut.scrub1_ready : dut.scrub0_valid && dut.scrub0_ready)) begin
        taken_at[s] = cycle;
        if (idle_check && first_taken < 0) first_taken = cycle;
      end
    end
    if (rst_n && idle_check && dut.u_pipe0.acc_valid && dut.u_pipe0.acc_kind == KIND_SCRUB &&
        taken_at[0] != cycle - 1) begin
      fail($sformatf("scrub accepted in pipeline 0 at %0d, taken at %0d", cycle, taken_at[0]));
    end
    if (rst_n && idle_check && dut.u_pipe1.acc_valid && dut.u_pipe1.acc_kind == KIND_SCRUB &&
        taken_at[1] != cycle - 1) begin
      fail($sformatf("scrub accepted in pipeline 1 at %0d, taken at %0d", cycle, taken_at[1]));
    end
    if (rst_n && dut.u_pipe0.acc_valid && dut.u_pipe0.acc_kind == KIND_SCRUB) begin
      scrubbed.push_back({dut.u_pipe0.acc_line, 1'b0});
    end
    if (rst_n && dut.u_pipe1.acc_valid && dut.u_pipe1.acc_kind == KIND_SCRUB) begin
      scrubbed.push_back({dut.u_pipe1.acc_line, 1'b1});
    end
  end

  // ==========================================================================
  // APB
  // ==========================================================================

  initial begin
    apb_psel    = 1'b0;
    apb_penable = 1'b0;
    apb_pwrite  = 1'b0;
    apb_paddr   = '0;
    apb_pwdata  = '0;
    apb_pstrb   = '0;
  end

  longint last_access;

  // Called at a falling edge, returns at the falling edge after the access
  task automatic apb(input bit write, input logic [11:0] addr, input logic [31:0] data, output logic [31:0] rdata,
                     output bit error);
    apb_psel    = 1'b1;
    apb_penable = 1'b0;
    apb_pwrite  = write;
    apb_paddr   = addr;
    apb_pwdata  = data;
    apb_pstrb   = write ? 4'hf : 4'h0;
    @(negedge clk);
    apb_penable = 1'b1;
    @(posedge clk);
    last_access = cycle;
    if (apb_pready !== 1'b1) fail($sformatf("PREADY low in the access phase at %h", addr));
    rdata = apb_prdata;
    error = apb_pslverr;
    @(negedge clk);
    apb_psel    = 1'b0;
    apb_penable = 1'b0;
  endtask

  task automatic write_reg(input logic [11:0] addr, input logic [31:0] data);
    logic [31:0] rdata;
    bit          error;
    apb(1'b1, addr, data, rdata, error);
    if (error) fail($sformatf("write of %h got PSLVERR", addr));
  endtask

  task automatic expect_reg(input logic [11:0] addr, input logic [31:0] value, input string what);
    logic [31:0] rdata;
    bit          error;
    apb(1'b0, addr, 32'h0, rdata, error);
    if (error || rdata !== value) fail($sformatf("%s: %h reads %h err %b, expected %h", what, addr, rdata, error, value));
  endtask

  task automatic read_reg(input logic [11:0] addr, output logic [31:0] rdata);
    bit error;
    apb(1'b0, addr, 32'h0, rdata, error);
    if (error) fail($sformatf("read of %h got PSLVERR", addr));
  endtask

  function automatic logic [31:0] data1(logic [33:0] line, int device, bit ue);
    return {1'b1, 13'h0, 1'b1, ue, 4'h0, 4'(device), 6'h0, line[33:32]};
  endfunction

  // ==========================================================================
  // Sequence
  // ==========================================================================

  initial begin
    logic [31:0] value;
    bit          error;
    int          polls;
    longint      enable_cycle;

    // A read whose setup phase is the first cycle after reset
    #1 rst_n = 1'b0;
    repeat (4) begin
      @(posedge clk);
      if (irq !== 1'b0) fail("irq high in reset");
    end
    @(negedge clk);
    rst_n = 1'b1;
    expect_reg(REG_PATROL_CTRL, 32'h0, "patrol control after reset");
    expect_reg(REG_PATROL_IVL, 32'd4096, "interval after reset");
    expect_reg(REG_CE_THRESHOLD, 32'h0000_ffff, "threshold after reset");
    apb(1'b0, 12'h05c, 32'h0, value, error);
    if (!error || value !== 32'h0) fail("0x05c answered as mapped");

    // One pass over eight lines, both subchannels
    write_reg(REG_CE_THRESHOLD, 32'd1);
    write_reg(REG_IRQ_ENABLE, 32'h3);
    write_reg(REG_PATROL_IVL, 32'd40);
    write_reg(REG_PATROL_BASE_LO, 32'(FIRST_LINE));
    write_reg(REG_PATROL_LIM_LO, 32'(LAST_LINE));
    expect_reg(REG_PATROL_POS_LO, 32'(FIRST_LINE), "position after the restart");
    idle_check = 1'b1;
    write_reg(REG_PATROL_CTRL, 32'h1);
    enable_cycle = last_access;
    polls = 0;
    do begin
      read_reg(REG_PATROL_PASSES, value);
      polls++;
    end while (value == 0 && polls < 1000);
    write_reg(REG_PATROL_CTRL, 32'h0);
    repeat (300) @(negedge clk);

    idle_check = 1'b0;
    if (first_taken != enable_cycle + 1 + 40) begin
      fail($sformatf("first request at %0d, enable written at %0d", first_taken, enable_cycle));
    end
    if (scrubbed.size() != 8) fail($sformatf("%0d scrub requests in one pass", scrubbed.size()));
    foreach (scrubbed[i]) begin
      if (scrubbed[i] != FIRST_LINE + 34'(i)) fail($sformatf("scrub %0d of line %0d", i, scrubbed[i]));
    end
    expect_reg(REG_PATROL_POS_LO, 32'(FIRST_LINE), "position after one pass");
    expect_reg(REG_PATROL_PASSES, 32'd1, "passes");

    // Records in fill order, then an empty log
    expect_reg(REG_LOG_STATUS, 32'd3, "log status");
    expect_reg(REG_LOG_DATA1, data1(CE_LINE_A, CE_DEVICE, 1'b0), "first record");
    expect_reg(REG_LOG_DATA0, 32'(CE_LINE_A), "first record line");
    write_reg(REG_LOG_POP, 32'h0);
    expect_reg(REG_LOG_DATA1, data1(CE_LINE_B, CE_DEVICE, 1'b0), "second record");
    expect_reg(REG_LOG_DATA0, 32'(CE_LINE_B), "second record line");
    write_reg(REG_LOG_POP, 32'h0);
    expect_reg(REG_LOG_DATA1, data1(UE_LINE, 0, 1'b1), "third record");
    expect_reg(REG_LOG_DATA0, 32'(UE_LINE), "third record line");
    write_reg(REG_LOG_POP, 32'h0);
    write_reg(REG_LOG_POP, 32'h0);
    expect_reg(REG_LOG_STATUS, 32'd0, "log status when empty");
    expect_reg(REG_LOG_DATA1, 32'h0, "empty record");
    expect_reg(REG_LOG_DATA0, 32'h0, "empty record line");

    // Counters
    for (int c = 0; c < 20; c++) begin
      expect_reg(REG_CE_COUNT + 12'(4 * c), (c % 10 == CE_DEVICE) ? 32'd1 : 32'd0, "CE counter");
    end
    expect_reg(REG_UE_COUNT0, 32'd1, "UE counter 0");
    expect_reg(REG_UE_COUNT1, 32'd0, "UE counter 1");
    write_reg(REG_CE_COUNT + 12'(4 * CE_DEVICE), 32'h0);
    expect_reg(REG_CE_COUNT + 12'(4 * CE_DEVICE), 32'd0, "CE counter after a clear");

    // Interrupt
    expect_reg(REG_IRQ_STATUS, 32'h3, "interrupt status");
    if (irq !== 1'b1) fail("irq low with both causes enabled");
    write_reg(REG_IRQ_STATUS, 32'h1);
    expect_reg(REG_IRQ_STATUS, 32'h2, "status after clearing CE");
    if (irq !== 1'b1) fail("irq low with UE pending");
    write_reg(REG_IRQ_ENABLE, 32'h1);
    if (irq !== 1'b0) fail("irq high with UE masked");
    write_reg(REG_IRQ_STATUS, 32'h2);
    expect_reg(REG_IRQ_STATUS, 32'h0, "status after clearing UE");

    // Corrected lines written back clean, the uncorrectable one left alone
    foreach (writes[line]) begin
      if (line != CE_LINE_A && line != CE_LINE_B) fail($sformatf("line %0d written back", line));
      else if (dram[line[0]][line[33:1]] != encode(pattern(line), 1'b0)) fail($sformatf("line %0d written wrong", line));
    end
    if (!writes.exists(CE_LINE_A) || !writes.exists(CE_LINE_B)) fail("a corrected line was not written back");

    // Second pass with device 3 of subchannel 0 marked and two poisoned
    // lines: the marked correction and the poison fills give no record, and
    // the marked line is not written back
    dram[0].delete();
    dram[1].delete();
    writes.delete();
    scrubbed.delete();
    poison_on = 1'b1;
    write_reg(REG_MARK0, 32'h100 | CE_DEVICE);
    write_reg(REG_PATROL_CTRL, 32'h1);
    polls = 0;
    do begin
      read_reg(REG_PATROL_PASSES, value);
      polls++;
    end while (value == 1 && polls < 1000);
    write_reg(REG_PATROL_CTRL, 32'h0);
    repeat (300) @(negedge clk);
    if (scrubbed.size() != 8) fail($sformatf("%0d scrub requests in the second pass", scrubbed.size()));
    expect_reg(REG_LOG_STATUS, 32'd2, "log status after the marked pass");
    expect_reg(REG_LOG_DATA1, data1(CE_LINE_B, CE_DEVICE, 1'b0), "unmarked subchannel record");
    expect_reg(REG_LOG_DATA0, 32'(CE_LINE_B), "unmarked subchannel record line");
    write_reg(REG_LOG_POP, 32'h0);
    expect_reg(REG_LOG_DATA1, data1(UE_LINE, 0, 1'b1), "uncorrectable record under the mark");
    write_reg(REG_LOG_POP, 32'h0);
    expect_reg(REG_CE_COUNT + 12'(4 * CE_DEVICE), 32'd0, "CE counter of the marked device");
    expect_reg(REG_CE_COUNT + 12'(4 * (10 + CE_DEVICE)), 32'd2, "CE counter of subchannel 1");
    expect_reg(REG_UE_COUNT0, 32'd2, "UE counter 0 after two passes");
    if (writes.exists(CE_LINE_A)) fail("line corrected on the marked device was written back");
    if (!writes.exists(CE_LINE_B)) fail("line corrected on subchannel 1 was not written back");
    if (writes.exists(POISON_LINE_A) || writes.exists(POISON_LINE_B)) fail("poisoned line written back");
    write_reg(REG_MARK0, 32'h0);

    // Reset while the walk runs at full rate
    write_reg(REG_PATROL_IVL, 32'd0);
    write_reg(REG_PATROL_LIM_LO, 32'd4000);
    write_reg(REG_PATROL_CTRL, 32'h1);
    repeat (150) @(negedge clk);
    rst_n = 1'b0;
    @(posedge clk);
    if (irq !== 1'b0) fail("irq high in reset");
    @(negedge clk);
    rst_n = 1'b1;
    expect_reg(REG_PATROL_CTRL, 32'h0, "patrol control after reset");
    expect_reg(REG_LOG_STATUS, 32'h0, "log status after reset");
    expect_reg(REG_IRQ_STATUS, 32'h0, "status after reset");
    expect_reg(REG_UE_COUNT0, 32'h0, "UE counter after reset");
    repeat (200) @(negedge clk);

    if (errors == 0) $display("TEST PASSED: two patrol passes, 5 records, %0d polls", polls);
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
