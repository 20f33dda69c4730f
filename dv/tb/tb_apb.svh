// ============================================================================
// tb_apb.svh : APB master of the testbench
// ============================================================================

localparam bit [11:0] REG_ID = 12'h000;
localparam bit [11:0] REG_MODE = 12'h004;
localparam bit [11:0] REG_WB_DELAY = 12'h008;
localparam bit [11:0] REG_PATROL_CTRL = 12'h010;
localparam bit [11:0] REG_MARK0 = 12'h040;
localparam bit [11:0] REG_MARK1 = 12'h044;
localparam bit [31:0] ID_VALUE = 32'h534e_4401;

int wb_delay_now = 64;

// Held by one access at a time, as a mode writer may run beside the test
bit apb_lock = 0;

task automatic apb_access(bit write, bit [11:0] addr, bit [31:0] wdata, bit [3:0] strb,
                          output bit [31:0] rdata, output bit err);
  int waits = 0;
  while (apb_lock) @(cycle_done);
  apb_lock = 1;
  @(cycle_done);
  apb_psel    <= 1;
  apb_penable <= 0;
  apb_pwrite  <= write;
  apb_paddr   <= addr;
  apb_pwdata  <= wdata;
  apb_pstrb   <= write ? strb : 4'b0000;
  apb_pprot   <= 3'($urandom());
  @(cycle_done);
  apb_penable <= 1;
  @(cycle_done);
  while (!apb_pready_seen) begin
    waits++;
    if (waits == 1) fail($sformatf("APB access to %h took a wait state", addr));
    if (waits > 100) begin
      fail($sformatf("APB access to %h never completed", addr));
      break;
    end
    @(cycle_done);
  end
  rdata = apb_prdata_seen;
  err   = apb_pslverr_seen;
  apb_psel    <= 0;
  apb_penable <= 0;
  apb_lock = 0;
endtask

task automatic apb_write(bit [11:0] addr, bit [31:0] data);
  bit [31:0] rdata;
  bit        err;
  int        mark_sub = (addr == REG_MARK1);
  bit        x8_change = (addr == REG_MODE && data[3] != ecc_x8);
  if (addr == REG_MARK0 || addr == REG_MARK1) begin
    mark_alt_valid[mark_sub]  = data[8];
    mark_alt_dev[mark_sub]    = int'(data[3:0]);
    mark_changed_at[mark_sub] = cycle;
  end

  // While the write is under way a fill may meet the new mode, so both are
  // tried from here. The register monitor takes the new mode when the
  // write completes.
  if (x8_change) begin
    ecc_x8_alt        = data[3];
    ecc_x8_changed_at = cycle;
  end
  apb_access(1, addr, data, 4'hf, rdata, err);
  if (err) fail($sformatf("APB write to %h got PSLVERR", addr));
  if (addr == REG_MODE) begin
    if (mode_ue_error != data[1]) ue_mode_changed_at = cycle;
    mode_strict       = data[0];
    mode_ue_error     = data[1];
    mode_demand_scrub = data[2];
  end
  if (addr == REG_WB_DELAY) wb_delay_now = int'(data[15:0]);
  if (addr == REG_MARK0 || addr == REG_MARK1) begin
    mark_alt_valid[mark_sub]  = mark_valid[mark_sub];
    mark_alt_dev[mark_sub]    = mark_dev[mark_sub];
    mark_valid[mark_sub]      = data[8];
    mark_dev[mark_sub]        = int'(data[3:0]);
    mark_changed_at[mark_sub] = cycle;
  end
endtask

task automatic apb_read(bit [11:0] addr, output bit [31:0] data, output bit err);
  apb_access(0, addr, 0, 0, data, err);
endtask

// Keeps the ECC mode as it is
task automatic set_mode(bit strict, bit ue_error, bit demand_scrub = 1);
  apb_write(REG_MODE, {28'd0, ecc_x8, demand_scrub, ue_error, strict});
endtask

// Keeps the other MODE bits as last written
task automatic set_ecc_x8(bit value);
  apb_write(REG_MODE, {28'd0, value, mode_demand_scrub, mode_ue_error, mode_strict});
endtask

task automatic set_wb_delay(int n);
  apb_write(REG_WB_DELAY, 32'(n));
endtask

task automatic set_mark(int sub, int dev, bit valid);
  apb_write(sub ? REG_MARK1 : REG_MARK0, {23'd0, valid, 4'd0, 4'(dev)});
endtask

// APB access started in the first cycle after reset, from the cycle loop
bit        apb_first_armed = 0;
int        apb_first_state = 0;
bit        apb_first_write = 0;
bit [11:0] apb_first_addr;
bit [31:0] apb_first_wdata;
bit [31:0] apb_first_rdata;
bit        apb_first_err;
bit        apb_first_done = 0;

function automatic void apb_first_step();
  case (apb_first_state)
    1: begin
      apb_psel        <= 1;
      apb_penable     <= 0;
      apb_pwrite      <= apb_first_write;
      apb_paddr       <= apb_first_addr;
      apb_pwdata      <= apb_first_wdata;
      apb_pstrb       <= apb_first_write ? 4'hf : 4'h0;
      apb_first_state = 2;
    end
    2: begin
      apb_penable     <= 1;
      apb_first_state = 3;
    end
    3: begin
      if (apb_pready !== 1'b1) fail("no PREADY in the first APB access after reset");
      apb_first_rdata = apb_prdata;
      apb_first_err   = apb_pslverr;
      apb_psel        <= 0;
      apb_penable     <= 0;
      apb_first_state = 0;
      apb_first_done  = 1;
    end
    default: ;
  endcase
endfunction
