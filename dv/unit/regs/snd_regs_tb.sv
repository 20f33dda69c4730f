// ============================================================================
// snd_regs_tb.sv : APB register file against a register model
// ============================================================================

module snd_regs_tb;

  `include "snd_regs.vh"

  localparam int WATCHDOG_CYCLES = 40000;
  localparam int DEVICES = 10;

  logic        clk = 1'b0;
  logic        rst_n;
  int          cycle = 0;
  int          errors = 0;
  int          transfers = 0;
  int          error_responses = 0;

  logic        apb_psel;
  logic        apb_penable;
  logic        apb_pwrite;
  logic [11:0] apb_paddr;
  logic [31:0] apb_pwdata;
  logic [ 3:0] apb_pstrb;
  logic        apb_pready;
  logic [31:0] apb_prdata;
  logic        apb_pslverr;
  logic        cfg_strict;
  logic        cfg_ue_error;
  logic        cfg_demand_scrub;
  logic [15:0] cfg_wb_delay;
  logic        cfg_mark0_valid;
  logic [ 3:0] cfg_mark0_device;
  logic        cfg_mark1_valid;
  logic [ 3:0] cfg_mark1_device;

  snd_regs u_dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .apb_psel        (apb_psel),
      .apb_penable     (apb_penable),
      .apb_pwrite      (apb_pwrite),
      .apb_paddr       (apb_paddr),
      .apb_pwdata      (apb_pwdata),
      .apb_pstrb       (apb_pstrb),
      .apb_pready      (apb_pready),
      .apb_prdata      (apb_prdata),
      .apb_pslverr     (apb_pslverr),
      .cfg_strict      (cfg_strict),
      .cfg_ue_error    (cfg_ue_error),
      .cfg_demand_scrub(cfg_demand_scrub),
      .cfg_wb_delay    (cfg_wb_delay),
      .cfg_mark0_valid (cfg_mark0_valid),
      .cfg_mark0_device(cfg_mark0_device),
      .cfg_mark1_valid (cfg_mark1_valid),
      .cfg_mark1_device(cfg_mark1_device)
  );

  always #5 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle == WATCHDOG_CYCLES) begin
      $display("TEST FAILED: watchdog at cycle %0d", cycle);
      $finish;
    end
  end

  task automatic fail(string what);
    errors++;
    if (errors <= 10) $display("ERROR cycle %0d: %s", cycle, what);
  endtask

  // ==========================================================================
  // Register model
  // ==========================================================================

  logic [31:0] model_mode;
  logic [31:0] model_wb_delay;
  logic [31:0] model_mark[2];

  function automatic void model_reset();
    model_mode     = 32'h0000_0004;
    model_wb_delay = 32'd64;
    model_mark[0]  = 32'h0;
    model_mark[1]  = 32'h0;
  endfunction

  function automatic bit model_mapped(logic [11:0] addr);
    return addr == REG_ID || addr == REG_MODE || addr == REG_WB_DELAY || addr == REG_MARK0 || addr == REG_MARK1;
  endfunction

  function automatic logic [31:0] model_read(logic [11:0] addr);
    case (addr)
      REG_ID:       return 32'h534e_4401;
      REG_MODE:     return model_mode;
      REG_WB_DELAY: return model_wb_delay;
      REG_MARK0:    return model_mark[0];
      REG_MARK1:    return model_mark[1];
      default:      return 32'h0;
    endcase
  endfunction

  function automatic logic [31:0] merge(logic [31:0] old, logic [31:0] data, logic [3:0] strb, logic [31:0] fields);
    logic [31:0] bytes;
    for (int i = 0; i < 4; i++) bytes[8*i+:8] = {8{strb[i]}};
    return ((old & ~bytes) | (data & bytes)) & fields;
  endfunction

  function automatic void model_write(logic [11:0] addr, logic [31:0] data, logic [3:0] strb);
    case (addr)
      REG_MODE:     model_mode = merge(model_mode, data, strb, 32'h0000_0007);
      REG_WB_DELAY: model_wb_delay = merge(model_wb_delay, data, strb, 32'h0000_ffff);
      REG_MARK0:    model_mark[0] = merge(model_mark[0], data, strb, 32'h0000_010f);
      REG_MARK1:    model_mark[1] = merge(model_mark[1], data, strb, 32'h0000_010f);
      default:      ;
    endcase
  endfunction

  task automatic check_outputs();
    bit mark_valid[2];
    for (int s = 0; s < 2; s++) mark_valid[s] = model_mark[s][8] && (model_mark[s][3:0] < DEVICES);
    if (cfg_strict !== model_mode[0] || cfg_ue_error !== model_mode[1] || cfg_demand_scrub !== model_mode[2]) begin
      fail($sformatf("mode outputs %b%b%b, model %h", cfg_demand_scrub, cfg_ue_error, cfg_strict, model_mode));
    end
    if (cfg_wb_delay !== model_wb_delay[15:0]) fail($sformatf("wb_delay output %0d", cfg_wb_delay));
    if (cfg_mark0_valid !== mark_valid[0] || (mark_valid[0] && cfg_mark0_device !== model_mark[0][3:0])) begin
      fail($sformatf("mark0 output %b/%0d, register %h", cfg_mark0_valid, cfg_mark0_device, model_mark[0]));
    end
    if (cfg_mark1_valid !== mark_valid[1] || (mark_valid[1] && cfg_mark1_device !== model_mark[1][3:0])) begin
      fail($sformatf("mark1 output %b/%0d, register %h", cfg_mark1_valid, cfg_mark1_device, model_mark[1]));
    end
  endtask

  // ==========================================================================
  // APB requester
  // ==========================================================================

  initial begin
    apb_psel    = 1'b0;
    apb_penable = 1'b0;
    apb_pwrite  = 1'b0;
    apb_paddr   = '0;
    apb_pwdata  = '0;
    apb_pstrb   = '0;
    model_reset();
  end

  // One transfer, called on a falling edge, which drives its setup phase. It
  // returns on the falling edge after the access phase, with the bus left
  // selected when the next transfer follows at once, else after an idle cycle.
  task automatic transfer(input bit write, input logic [11:0] addr, input logic [31:0] data, input logic [3:0] strb,
                          input bit keep_selected);
    logic [31:0] expect_data;
    bit          expect_error;
    apb_psel    = 1'b1;
    apb_penable = 1'b0;
    apb_pwrite  = write;
    apb_paddr   = addr;
    apb_pwdata  = write ? data : $urandom;
    apb_pstrb   = write ? strb : 4'h0;
    @(negedge clk);
    apb_penable = 1'b1;
    @(posedge clk);
    expect_error = !model_mapped(addr);
    expect_data  = (write || expect_error) ? 32'h0 : model_read(addr);
    transfers++;
    if (apb_pready !== 1'b1) fail("PREADY low in an access phase");
    if (apb_pslverr !== expect_error) begin
      fail($sformatf("%s 0x%03h: PSLVERR %b", write ? "write" : "read", addr, apb_pslverr));
    end
    if (!write && apb_prdata !== expect_data) begin
      fail($sformatf("read 0x%03h: %h, expected %h", addr, apb_prdata, expect_data));
    end
    if (apb_pslverr === 1'b1) error_responses++;
    if (write && !expect_error) model_write(addr, data, strb);
    @(negedge clk);
    apb_penable = 1'b0;
    check_outputs();
    if (!keep_selected) begin
      apb_psel = 1'b0;
      @(negedge clk);
    end
  endtask

  task automatic read_check(input logic [11:0] addr);
    transfer(1'b0, addr, 32'h0, 4'h0, 1'b0);
  endtask

  task automatic write_full(input logic [11:0] addr, input logic [31:0] data);
    transfer(1'b1, addr, data, 4'hf, 1'b0);
  endtask

  function automatic logic [11:0] random_address();
    logic [11:0] mapped[5] = '{REG_ID, REG_MODE, REG_WB_DELAY, REG_MARK0, REG_MARK1};
    case ($urandom % 4)
      0, 1:    return mapped[$urandom%5];
      2:       return 12'($urandom) & 12'hffc;
      default: return 12'($urandom);
    endcase
  endfunction

  // ==========================================================================
  // Sequence
  // ==========================================================================

  initial begin
    logic [11:0] addr;

    // An access whose setup phase is the first cycle after reset
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    repeat (3) @(posedge clk);
    if (apb_pready !== 1'b0) fail("PREADY high in reset");
    #2 rst_n = 1'b1;
    apb_psel   = 1'b1;
    apb_pwrite = 1'b0;
    apb_paddr  = REG_ID;
    @(posedge clk);
    if (apb_pready !== 1'b1) fail("PREADY low in the first cycle after reset");
    @(negedge clk);
    apb_penable = 1'b1;
    @(posedge clk);
    if (apb_pready !== 1'b1 || apb_prdata !== 32'h534e_4401 || apb_pslverr !== 1'b0) begin
      fail($sformatf("first read after reset: ready %b data %h error %b", apb_pready, apb_prdata, apb_pslverr));
    end
    @(negedge clk);
    apb_psel    = 1'b0;
    apb_penable = 1'b0;
    check_outputs();
    @(negedge clk);

    // Reset values
    foreach (model_mark[i]) read_check(i ? REG_MARK1 : REG_MARK0);
    read_check(REG_MODE);
    read_check(REG_WB_DELAY);

    // Every word address of the port, read and written
    for (int a = 0; a < 4096; a += 4) read_check(12'(a));
    for (int a = 0; a < 4096; a += 4) begin
      if (!model_mapped(12'(a))) transfer(1'b1, 12'(a), $urandom, 4'hf, 1'b0);
    end
    for (int a = 1; a < 4; a++) begin
      read_check(REG_MODE + 12'(a));
      transfer(1'b1, REG_MODE + 12'(a), 32'hffff_ffff, 4'hf, 1'b0);
    end

    // Read-only identification
    write_full(REG_ID, 32'h0);
    read_check(REG_ID);

    // Byte strobes one at a time
    for (int b = 0; b < 4; b++) begin
      transfer(1'b1, REG_WB_DELAY, 32'h0, 4'h1 << b, 1'b0);
      read_check(REG_WB_DELAY);
      transfer(1'b1, REG_MARK0, 32'hffff_ffff, 4'h1 << b, 1'b0);
      read_check(REG_MARK0);
    end

    // Marks on every device number, with and without valid
    for (int d = 0; d < 16; d++) begin
      write_full(REG_MARK0, 32'h100 | d);
      write_full(REG_MARK1, 32'h100 | (15 - d));
      read_check(REG_MARK0);
      write_full(REG_MARK0, d);
    end

    // Random transfers, back to back and with idle gaps, and resets in between
    for (int round = 0; round < 4; round++) begin
      for (int n = 0; n < 1500; n++) begin
        addr = random_address();
        transfer($urandom % 2, addr, $urandom, 4'($urandom), ($urandom % 3) != 0);
        if (!apb_psel && $urandom % 4 == 0) repeat ($urandom % 3) @(negedge clk);
      end
      apb_psel    = 1'b0;
      apb_penable = 1'b0;
      rst_n       = 1'b0;
      model_reset();
      @(negedge clk);
      if (apb_pready !== 1'b0) fail("PREADY high in reset");
      check_outputs();
      rst_n = 1'b1;
      @(negedge clk);
    end

    if (errors == 0 && error_responses > 1000) begin
      $display("TEST PASSED: %0d transfers, %0d error responses", transfers, error_responses);
    end else begin
      $display("TEST FAILED: %0d errors in %0d transfers", errors, transfers);
    end
    $finish;
  end

endmodule
