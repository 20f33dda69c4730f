// ============================================================================
// tb_tests_regs.svh : register map, reset of the registers and management
// ============================================================================

// ============================================================================
// Register map of the specification
// ============================================================================

// Offsets and writable bits. The contents expected from every read come from
// the register model of the monitor, which checks each read itself.
localparam bit [11:0] MAP_ADMIT_CTRL  = 12'h090;
localparam bit [11:0] MAP_ADMIT_QUERY = 12'h094;
localparam bit [11:0] MAP_ADMIT_LIMIT = 12'h0a0;
localparam bit [11:0] MAP_ADMIT_COUNT = 12'h0b0;
localparam bit [11:0] MAP_ADMIT_HELD  = 12'h0c0;
localparam bit [11:0] MAP_ADMIT_CLASS = 12'h1c0;
localparam bit [31:0] MAP_ADMIT_CTRL_RESET  = 32'h0000_4000;
localparam bit [31:0] MAP_ADMIT_LIMIT_RESET = 32'h3fff_ffff;

typedef struct {
  bit [11:0] addr;
  string     name;
  bit [31:0] writable;
} reg_def_t;

reg_def_t reg_map[$];

function automatic void reg_map_build();
  reg_map.delete();
  reg_map.push_back('{REG_ID, "ID", 32'h0});
  reg_map.push_back('{REG_MODE, "MODE", 32'hf});
  reg_map.push_back('{REG_WB_DELAY, "WB_DELAY", 32'hffff});
  reg_map.push_back('{REG_PATROL_CTRL, "PATROL_CTRL", 32'h1});
  reg_map.push_back('{REG_PATROL_IVL, "PATROL_IVL", 32'hff_ffff});
  reg_map.push_back('{REG_PATROL_BASE_LO, "PATROL_BASE_LO", 32'hffff_ffff});
  reg_map.push_back('{REG_PATROL_BASE_HI, "PATROL_BASE_HI", 32'h3});
  reg_map.push_back('{REG_PATROL_LIM_LO, "PATROL_LIM_LO", 32'hffff_ffff});
  reg_map.push_back('{REG_PATROL_LIM_HI, "PATROL_LIM_HI", 32'h3});
  reg_map.push_back('{REG_PATROL_POS_LO, "PATROL_POS_LO", 32'h0});
  reg_map.push_back('{REG_PATROL_POS_HI, "PATROL_POS_HI", 32'h0});
  reg_map.push_back('{REG_PATROL_PASSES, "PATROL_PASSES", 32'h0});
  reg_map.push_back('{REG_MARK0, "MARK0", 32'h10f});
  reg_map.push_back('{REG_MARK1, "MARK1", 32'h10f});
  reg_map.push_back('{REG_IRQ_STATUS, "IRQ_STATUS", 32'h0});
  reg_map.push_back('{REG_IRQ_ENABLE, "IRQ_ENABLE", 32'h3});
  reg_map.push_back('{REG_CE_THRESHOLD, "CE_THRESHOLD", 32'hffff});
  reg_map.push_back('{REG_LOG_STATUS, "LOG_STATUS", 32'h0});
  reg_map.push_back('{REG_LOG_POP, "LOG_POP", 32'h0});
  reg_map.push_back('{REG_LOG_DATA0, "LOG_DATA0", 32'h0});
  reg_map.push_back('{REG_LOG_DATA1, "LOG_DATA1", 32'h0});
  reg_map.push_back('{REG_RETAIN_CTRL, "RETAIN_CTRL", RETAIN_CTRL_FIELDS});
  reg_map.push_back('{REG_RETAIN_LOOKUP0, "RETAIN_LOOKUP0", 32'h0});
  reg_map.push_back('{REG_RETAIN_HIT0, "RETAIN_HIT0", 32'h0});
  reg_map.push_back('{REG_RETAIN_LOOKUP1, "RETAIN_LOOKUP1", 32'h0});
  reg_map.push_back('{REG_RETAIN_HIT1, "RETAIN_HIT1", 32'h0});
  for (int i = 0; i < 20; i++)
    reg_map.push_back('{REG_CE_COUNT + 12'(4 * i), $sformatf("CE_COUNT%0d_%0d", i / 10, i % 10), 32'h0});
  reg_map.push_back('{REG_UE_COUNT0, "UE_COUNT0", 32'h0});
  reg_map.push_back('{REG_UE_COUNT1, "UE_COUNT1", 32'h0});
  reg_map.push_back('{MAP_ADMIT_CTRL, "ADMIT_CTRL", 32'h7f01});
  reg_map.push_back('{MAP_ADMIT_QUERY, "ADMIT_QUERY", 32'hff});
  for (int c = 0; c < 4; c++) begin
    reg_map.push_back('{MAP_ADMIT_LIMIT + 12'(4 * c), $sformatf("ADMIT_LIMIT%0d", c), 32'h3fff_ffff});
    reg_map.push_back('{MAP_ADMIT_COUNT + 12'(4 * c), $sformatf("ADMIT_COUNT%0d", c), 32'h0});
    reg_map.push_back('{MAP_ADMIT_HELD + 12'(4 * c), $sformatf("ADMIT_HELD%0d", c), 32'h0});
  end
  for (int n = 0; n < 16; n++)
    reg_map.push_back('{MAP_ADMIT_CLASS + 12'(4 * n), $sformatf("ADMIT_CLASS%0d", n), 32'hffff_ffff});
endfunction

function automatic int reg_index(bit [11:0] addr);
  foreach (reg_map[i]) if (reg_map[i].addr == addr) return i;
  return -1;
endfunction

// Reset values of the specification, read once before anything is written
task automatic check_reset_values(string when);
  bit [31:0] want[bit [11:0]];
  bit [31:0] d;
  bit        e;
  want[REG_ID]           = ID_VALUE;
  want[REG_MODE]         = 32'h4;
  want[REG_WB_DELAY]     = 32'h40;
  want[REG_PATROL_IVL]   = 32'h1000;
  want[REG_CE_THRESHOLD] = 32'hffff;
  want[REG_RETAIN_CTRL]  = RETAIN_CTRL_RESET;
  want[MAP_ADMIT_CTRL]   = MAP_ADMIT_CTRL_RESET;
  for (int c = 0; c < 4; c++) want[MAP_ADMIT_LIMIT+12'(4*c)] = MAP_ADMIT_LIMIT_RESET;
  foreach (reg_map[i]) begin
    bit [31:0] w = want.exists(reg_map[i].addr) ? want[reg_map[i].addr] : 32'd0;
    apb_read(reg_map[i].addr, d, e);
    if (e || d != w)
      fail($sformatf("%s reads %h PSLVERR %b %s, its reset value is %h", reg_map[i].name, d, e,
                     when, w));
  end
endtask

// Every register read once, each read checked by the monitor
task automatic read_all_regs();
  bit [31:0] d;
  bit        e;
  foreach (reg_map[i]) apb_read(reg_map[i].addr, d, e);
endtask

// PRDATA outside the access phase and PREADY in it, every cycle
bit apb_watch = 0;
int apb_watch_cycles = 0;

task automatic apb_watcher();
  while (apb_watch) begin
    @(cycle_done);
    if (!rst_n || in_reset) continue;
    apb_watch_cycles++;
    if (!(apb_psel_seen && apb_penable_seen) && apb_prdata_seen !== 32'd0)
      fail($sformatf("PRDATA is %h outside an access phase", apb_prdata_seen));
    if (apb_psel_seen && apb_penable_seen && apb_pready_seen !== 1'b1) fail("PREADY low in an access phase");
  end
endtask

// ============================================================================
// Every register and every unmapped word
// ============================================================================

task automatic t_regs_map();
  bit [31:0] d;
  bit        e;
  int        unmapped = 0;
  int        checked;
  reg_map_build();
  apb_watch = 1;
  fork
    apb_watcher();
  join_none

  check_reset_values("after reset");

  // Every register: ones, zeros, then random values under random strobes
  foreach (reg_map[i]) begin
    apb_access(1, reg_map[i].addr, 32'hffff_ffff, 4'hf, d, e);
    apb_read(reg_map[i].addr, d, e);
    // ADMIT_QUERY also shows the class and count of the requester written
    if (reg_map[i].addr == MAP_ADMIT_QUERY) d &= reg_map[i].writable;
    if (reg_map[i].writable != 0 && d != reg_map[i].writable && reg_map[i].addr != REG_PATROL_CTRL)
      fail($sformatf("%s reads %h after writing ones", reg_map[i].name, d));
    apb_access(1, reg_map[i].addr, 32'h0000_0000, 4'hf, d, e);
    apb_read(reg_map[i].addr, d, e);
    for (int k = 0; k < 16; k++) begin
      apb_access(1, reg_map[i].addr, $urandom(), 4'($urandom()), d, e);
      apb_read(reg_map[i].addr, d, e);
    end
    // The walk must stay off
    if (reg_map[i].addr == REG_PATROL_CTRL) apb_write(REG_PATROL_CTRL, 0);
  end

  // Each byte of ADMIT_LIMIT0 and ADMIT_CLASS0 on its own strobe
  apb_access(1, MAP_ADMIT_LIMIT, 32'hffff_ffff, 4'hf, d, e);
  apb_access(1, MAP_ADMIT_CLASS, 32'h0, 4'hf, d, e);
  for (int b = 0; b < 4; b++) begin
    apb_access(1, MAP_ADMIT_LIMIT, 32'h0, 4'h1 << b, d, e);
    apb_read(MAP_ADMIT_LIMIT, d, e);
    if (d != (MAP_ADMIT_LIMIT_RESET & ~(32'hff << (8 * b))))
      fail($sformatf("ADMIT_LIMIT0 reads %h after clearing byte %0d", d, b));
    apb_access(1, MAP_ADMIT_LIMIT, 32'hffff_ffff, 4'hf, d, e);
    apb_access(1, MAP_ADMIT_CLASS, 32'ha5c3_96f0, 4'h1 << b, d, e);
    apb_read(MAP_ADMIT_CLASS, d, e);
    if (d != (32'ha5c3_96f0 & (32'hff << (8 * b))))
      fail($sformatf("ADMIT_CLASS0 reads %h after a write of byte %0d", d, b));
    apb_access(1, MAP_ADMIT_CLASS, 32'h0, 4'hf, d, e);
  end
  foreach (reg_map[i]) apb_read(reg_map[i].addr, d, e);

  // Every other word, and byte addresses inside the mapped ones
  for (int a = 0; a < 4096; a++) begin
    bit [11:0] addr = 12'(a);
    if (a % 4 == 0 && reg_index(addr) >= 0) continue;
    if (a % 4 != 0 && reg_index(addr & 12'hffc) < 0 && a % 64 != 1) continue;
    unmapped++;
    apb_read(addr, d, e);
    if (!e || d != 0) fail($sformatf("unmapped read of %h gives data %h PSLVERR %b", addr, d, e));
    apb_access(1, addr, 32'hffff_ffff, 4'($urandom()), d, e);
    if (!e || d != 0) fail($sformatf("unmapped write to %h gives PSLVERR %b data %h", addr, e, d));
  end
  foreach (reg_map[i]) apb_read(reg_map[i].addr, d, e);

  // Back to the reset values, and the engine still works
  apply_reset(3);
  check_reset_values("after a second reset");
  apb_watch = 0;
  checked = mon_reads_checked;
  $display("register map: %0d registers, %0d unmapped addresses, %0d reads checked, %0d cycles watched",
           reg_map.size(), unmapped, checked, apb_watch_cycles);
  begin
    line_pool p = mixed_pool(4, 16);
    run_random(100, p, 30, 30);
  end
  finish_test();
endtask

// ============================================================================
// Registers through a reset in mid-traffic
// ============================================================================

// Admission settings back at their reset values. The counts and cycle counts
// move with the traffic that follows the reset, so only the settings are read.
task automatic check_admit_reset();
  bit [31:0] d;
  bit        e;
  apb_read(MAP_ADMIT_CTRL, d, e);
  if (e || d != MAP_ADMIT_CTRL_RESET) fail($sformatf("ADMIT_CTRL reads %h PSLVERR %b after reset", d, e));
  apb_read(MAP_ADMIT_QUERY, d, e);
  if (e || d[7:0] != 8'd0) fail($sformatf("ADMIT_QUERY reads %h PSLVERR %b after reset", d, e));
  for (int c = 0; c < 4; c++) begin
    apb_read(MAP_ADMIT_LIMIT + 12'(4 * c), d, e);
    if (e || d != MAP_ADMIT_LIMIT_RESET) fail($sformatf("ADMIT_LIMIT%0d reads %h PSLVERR %b after reset", c, d, e));
  end
  for (int n = 0; n < 16; n++) begin
    apb_read(MAP_ADMIT_CLASS + 12'(4 * n), d, e);
    if (e || d != 32'd0) fail($sformatf("ADMIT_CLASS%0d reads %h PSLVERR %b after reset", n, d, e));
  end
endtask

task automatic t_regs_reset();
  line_pool  p = mixed_pool(6, 24);
  bit        done = 0;
  reg_map_build();
  for (int round = 0; round < 4; round++) begin
    // Settings away from their reset values, the walk on and errors logged
    set_mode(round % 2, round / 2 % 2, 0);
    set_wb_delay(100 + round);
    // Marks above device 9 are no mark, so lines left with errors in the
    // DRAM decode the same before and after the reset
    set_mark(0, 10 + round, 1);
    set_mark(1, 15 - round, 1);
    apb_write(REG_IRQ_ENABLE, 32'h3);
    apb_write(REG_CE_THRESHOLD, 32'd2);
    apb_write(REG_PATROL_IVL, 32'd40);
    apb_write(REG_PATROL_BASE_LO, 32'(p.lines[0][37:6]));
    apb_write(REG_PATROL_LIM_LO, 32'(p.lines[0][37:6]) + 32'd60);
    apb_write(REG_PATROL_CTRL, 32'h1);
    // Admission on at the largest limits, which hold nothing back, and
    // requester 0 moved to class 1 in odd rounds
    apb_write(MAP_ADMIT_CTRL, 32'h1 | (32'(40 + round) << 8));
    apb_write(MAP_ADMIT_CLASS, (round % 2) ? 32'h5555_5555 : 32'h0);
    apb_write(MAP_ADMIT_QUERY, 32'(round + 1));
    set_errors(20, 60, 20);
    done = 0;
    fork
      begin
        run_random(n_ops, p, 30, 35);
        done = 1;
      end
    join_none
    wait_cycles($urandom_range(200, 900));

    // The first access after reset reads MODE in even rounds and writes
    // WB_DELAY in odd ones
    apb_first_write = round % 2;
    apb_first_addr  = apb_first_write ? REG_WB_DELAY : REG_MODE;
    apb_first_wdata = 32'd300;
    apb_first_done  = 0;
    apb_first_armed = 1;
    axi_read(rd_line(p.pick()));
    amo_send(gen.amo(p.pick()));
    apply_reset($urandom_range(1, 5));
    while (!apb_first_done) @(cycle_done);
    if (apb_first_err) fail("PSLVERR on the first APB access after reset");
    if (!apb_first_write && apb_first_rdata != 32'h4)
      fail($sformatf("MODE reads %h in the first access after reset", apb_first_rdata));

    if (apb_first_write) wb_delay_now = 300;
    read_all_regs();
    check_admit_reset();
    if (irq_seen) fail("irq high after reset with no new event");
    while (!done) @(cycle_done);
    wait_idle();
  end
  set_wb_delay(64);
  finish_test();
  if (resets_done < 5) fail($sformatf("only %0d resets were applied", resets_done));
endtask
