// ============================================================================
// tb_top.sv : top-level testbench of the engine
// ============================================================================

`timescale 1ns / 1ps

module tb_top;

  import snd_ecc_model_pkg::*;
  import snd_ref_model_pkg::*;
  import snd_tb_pkg::*;

  // ==========================================================================
  // Clock, reset and ports
  // ==========================================================================

  logic         clk = 0;
  logic         rst_n = 1;

  // A falling edge at the start so that asynchronous resets take effect at once
  initial #0.1 rst_n = 0;

  always #1.5625 clk = ~clk;

  logic [  7:0] axi_awid = 0;
  logic [ 39:0] axi_awaddr = 0;
  logic [  7:0] axi_awlen = 0;
  logic [  2:0] axi_awsize = 0;
  logic [  1:0] axi_awburst = 0;
  logic         axi_awlock = 0;
  logic [  3:0] axi_awcache = 0;
  logic [  2:0] axi_awprot = 0;
  logic [  3:0] axi_awqos = 0;
  logic         axi_awvalid = 0;
  wire          axi_awready;
  logic [511:0] axi_wdata = 0;
  logic [ 63:0] axi_wstrb = 0;
  logic         axi_wlast = 0;
  logic         axi_wvalid = 0;
  wire          axi_wready;
  wire  [  7:0] axi_bid;
  wire  [  1:0] axi_bresp;
  wire          axi_bvalid;
  logic         axi_bready = 0;
  logic [  7:0] axi_arid = 0;
  logic [ 39:0] axi_araddr = 0;
  logic [  7:0] axi_arlen = 0;
  logic [  2:0] axi_arsize = 0;
  logic [  1:0] axi_arburst = 0;
  logic         axi_arlock = 0;
  logic [  3:0] axi_arcache = 0;
  logic [  2:0] axi_arprot = 0;
  logic [  3:0] axi_arqos = 0;
  logic         axi_arvalid = 0;
  wire          axi_arready;
  wire  [  7:0] axi_rid;
  wire  [511:0] axi_rdata;
  wire  [  1:0] axi_rresp;
  wire          axi_rlast;
  wire          axi_ruser;
  wire          axi_rvalid;
  logic         axi_rready = 0;

  logic         amo_req_valid = 0;
  wire          amo_req_ready;
  logic [  9:0] amo_req_tag = 0;
  logic [  3:0] amo_req_op = 0;
  logic [  2:0] amo_req_size = 0;
  logic [ 39:0] amo_req_addr = 0;
  logic [127:0] amo_req_operand0 = 0;
  logic [127:0] amo_req_operand1 = 0;
  logic [127:0] amo_req_operand2 = 0;
  logic [127:0] amo_req_operand3 = 0;
  logic [  7:0] amo_req_src = 0;
  wire  [255:0] amo_req_admit;
  wire          amo_rsp_valid;
  logic         amo_rsp_ready = 0;
  wire  [  9:0] amo_rsp_tag;
  wire  [127:0] amo_rsp_data;
  wire  [  1:0] amo_rsp_status;

  wire          sch_rd_cmd_valid [2];
  wire  [ 32:0] sch_rd_cmd_addr  [2];
  wire  [  6:0] sch_rd_cmd_id    [2];
  logic         sch_rd_credit    [2] = '{0, 0};
  wire          sch_wr_cmd_valid [2];
  wire  [ 32:0] sch_wr_cmd_addr  [2];
  wire  [  6:0] sch_wr_cmd_id    [2];
  wire  [639:0] sch_wr_cmd_data  [2];
  logic         sch_wr_credit    [2] = '{0, 0};
  logic         sch_rd_data_valid[2] = '{0, 0};
  logic [  6:0] sch_rd_data_id   [2] = '{0, 0};
  logic [639:0] sch_rd_data      [2] = '{0, 0};
  logic         sch_wr_done_valid[2] = '{0, 0};
  logic [  6:0] sch_wr_done_id   [2] = '{0, 0};

  logic         apb_psel = 0;
  logic         apb_penable = 0;
  logic         apb_pwrite = 0;
  logic [ 11:0] apb_paddr = 0;
  logic [ 31:0] apb_pwdata = 0;
  logic [  3:0] apb_pstrb = 0;
  logic [  2:0] apb_pprot = 0;
  wire          apb_pready;
  wire  [ 31:0] apb_prdata;
  wire          apb_pslverr;
  wire          irq;

  // ==========================================================================
  // Engine
  // ==========================================================================

  // A gate-level build puts the netlist on the ports, with the RTL copy that
  // the monitors observe beside it
`ifdef SND_GATE
  snd_top_gate netlist (
`else
  snd_top dut (
`endif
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
      .apb_pprot         (apb_pprot),
      .apb_pready        (apb_pready),
      .apb_prdata        (apb_prdata),
      .apb_pslverr       (apb_pslverr),
      .irq               (irq)
  );

  // ==========================================================================
  // Environment
  // ==========================================================================

  snd_ref_model model;
  sched_model   sched[2];
  traffic       gen;

  // Settings from plusargs
  string        test_name = "smoke_read";
  longint       max_cycles = 400000;
  int           hang_cycles = 30000;
  int           n_ops = 400;
  int           rready_pct = 100;
  int           bready_pct = 100;
  int           rsp_ready_pct = 100;
  int           valid_pct = 100;
  int           max_reads = 64;
  int           max_writes = 64;
  bit           w_lead = 1;
  bit           check_reset_outputs = 1;
  bit           monitor_acc = 1;

  // x8 mode and x8 device faults from plusargs
  bit           x8_args = 0;
  int           x8_flip_cycles = 0;
  int           n_x8_flips = 0;
  int           x8_log_cycles = 0;
  int           x8_threshold = 2;
  int           n_x8_log_actions = 0;

  // Cycle log of the run
  longint       reset_entered = -1;
  int           resets_done = 0;
  bit           in_reset = 1;
  int           reset_hold = 0;
  bit           reset_req = 0;
  int           after_reset = -1;
  int           first_aw_after_reset = -1;
  int           readies_checked = 0;
  bit           reset_noise = 0;

  // Tests wait on cycle_done, which the cycle loop raises once its own work
  // at an edge is done. Processes woken by the edge itself run before or
  // after the loop as the simulator chooses, and then see other cycle counts
  // and monitor state. The tests read the ports through the copies below,
  // taken by the loop before the edge's updates, and drive them with
  // nonblocking assignments.
  event         cycle_done;
  logic         irq_seen = 0;
  logic         apb_psel_seen = 0;
  logic         apb_penable_seen = 0;
  logic         apb_pready_seen = 0;
  logic [ 31:0] apb_prdata_seen = 0;
  logic         apb_pslverr_seen = 0;
  logic         err_valid_seen [2] = '{0, 0};
  logic [ 32:0] err_line_seen  [2] = '{0, 0};
  logic         err_patrol_seen[2] = '{0, 0};

  `include "tb_acc.svh"
  `include "tb_err.svh"
  `include "tb_axi.svh"
  `include "tb_amo.svh"
  `include "tb_apb.svh"
  `include "tb_retain.svh"
  `include "tb_mgmt.svh"
  `include "tb_admit.svh"
  `include "tb_sched.svh"
  `include "tb_vec.svh"

  // ==========================================================================
  // Cycle loop
  // ==========================================================================

  // Ports as the tests see them
  function automatic void sample_for_tests();
    irq_seen         = irq;
    apb_psel_seen    = apb_psel;
    apb_penable_seen = apb_penable;
    apb_pready_seen  = apb_pready;
    apb_prdata_seen  = apb_prdata;
    apb_pslverr_seen = apb_pslverr;
    for (int p = 0; p < 2; p++) begin
      err_valid_seen[p]  = err_valid[p];
      err_line_seen[p]   = err_line[p];
      err_patrol_seen[p] = err_patrol[p];
    end
  endfunction

  always @(posedge clk) begin
    cycle++;
    sample_for_tests();
    if (!rst_n) begin
      if (!in_reset) enter_reset();
      in_reset = 1;
      check_outputs_in_reset();
      cache_log_reset();
      drive_idle();
      if (reset_noise) drive_noise();
      if (reset_hold > 0) reset_hold--;
      if (reset_hold == 0) begin
        // Release just after this edge, and present traffic in the first
        // cycle after it. The delay keeps the release out of the edge, where
        // the checkers' disable conditions would already see it high.
        rst_n <= #0.2 1;
        in_reset = 0;
        resets_done++;
        after_reset = check_reset_outputs ? 0 : -1;
        admit_first_cycle = 0;
        admit_release_at  = cycle;
        first_aw_after_reset = -1;
        if (apb_first_armed) begin
          apb_first_armed = 0;
          apb_first_state = 1;
          apb_first_step();
        end else if (reset_noise) begin
          apb_psel    <= 0;
          apb_penable <= 0;
        end
        sched_drive();
        axi_drive();
        amo_drive();
      end
    end else begin
      if (monitor_acc) acc_sample();
      if (monitor_acc) err_sample();
      retain_sample();
      cache_sample(cycle);
      rc5_sample();
      admit_sample();
      mgmt_sample();
      sched_sample();
      if (after_reset >= 0) check_first_cycle();
      if (apb_first_state != 0) apb_first_step();
      if (admit_first_cycle >= 0) admit_check_first();
      axi_sample();
      amo_sample();
      admit_commit();
      vec_sample();

      // A reset asked for by a test is asserted just after this edge, with
      // every input idle, so that no return or credit is driven in reset
      if (reset_req) begin
        reset_req = 0;
        rst_n <= #0.2 0;
        drive_idle();
      end else begin
        sched_drive();
        axi_drive();
        amo_drive();
      end
      watchdog();
    end
    -> cycle_done;
  end

  // Reset request from a test, held for the given number of cycles
  task automatic apply_reset(int cycles);
    int done_before = resets_done;
    reset_hold = cycles;
    reset_req  = 1;
    while (resets_done == done_before || !rst_n) @(cycle_done);
    @(cycle_done);
    if (retain_args) retain_setup(1, retain_args_min_ops);
    if (x8_args) set_ecc_x8(1);
  endtask

  function automatic void enter_reset();
    reset_entered = cycle;

    // The registers return to their reset values, before the model takes
    // its lines from the DRAM again under the marks
    if (mode_ue_error) ue_mode_changed_at = cycle;
    mode_strict       = 0;
    mode_ue_error     = 0;
    mode_demand_scrub = 1;
    wb_delay_now      = 64;
    if (ecc_x8) begin
      ecc_x8_alt        = 1;
      ecc_x8            = 0;
      ecc_x8_changed_at = cycle;
    end
    foreach (mark_valid[s]) begin
      mark_alt_valid[s]  = mark_valid[s];
      mark_alt_dev[s]    = mark_dev[s];
      mark_valid[s]      = 0;
      mark_changed_at[s] = cycle;
    end

    foreach (sched[s]) sched[s].reset();
    model.reset();
    mgmt_reset();
    acc_kinds.delete();
    read_kinds.delete();
    err_expected[0].delete();
    err_expected[1].delete();
    axi_reset();
    amo_reset();
  endfunction

  function automatic void check_outputs_in_reset();
    if (!check_reset_outputs) return;
    if (amo_req_admit !== '1) fail($sformatf("amo_req_admit is %h in reset, not all ones", amo_req_admit));
    if (axi_awready || axi_wready || axi_arready || axi_bvalid || axi_rvalid || amo_req_ready ||
        amo_rsp_valid || sch_rd_cmd_valid[0] || sch_rd_cmd_valid[1] || sch_wr_cmd_valid[0] ||
        sch_wr_cmd_valid[1] || apb_pready || irq)
      fail($sformatf(
           "output high in reset: awready %b wready %b arready %b bvalid %b rvalid %b amo_req_ready %b amo_rsp_valid %b rd_cmd %b%b wr_cmd %b%b pready %b irq %b",
           axi_awready, axi_wready, axi_arready, axi_bvalid, axi_rvalid, amo_req_ready,
           amo_rsp_valid, sch_rd_cmd_valid[1], sch_rd_cmd_valid[0], sch_wr_cmd_valid[1],
           sch_wr_cmd_valid[0], apb_pready, irq));
  endfunction

  function automatic void drive_idle();
    axi_awvalid      <= 0;
    axi_wvalid       <= 0;
    axi_arvalid      <= 0;
    axi_bready       <= 0;
    axi_rready       <= 0;
    amo_req_valid    <= 0;
    amo_rsp_ready    <= 0;
    sch_rd_credit    <= '{0, 0};
    sch_wr_credit    <= '{0, 0};
    sch_rd_data_valid <= '{0, 0};
    sch_wr_done_valid <= '{0, 0};
  endfunction

  // Requests while in reset on the atomic and APB ports, none of which may
  // be taken. AXI forbids a master to drive its valids in reset, so only the
  // AXI response readies are driven there.
  function automatic void drive_noise();
    axi_bready       <= 1;
    axi_rready       <= 1;
    amo_req_valid    <= 1;
    amo_req_tag      <= 10'($urandom());
    amo_req_op       <= 4'($urandom_range(0, 10));
    amo_req_size     <= 3'($urandom_range(2, 3));
    amo_req_addr     <= {$urandom(), $urandom()} & ~40'h7;
    amo_req_operand0 <= {4{$urandom()}};
    amo_req_src      <= 8'($urandom());
    amo_rsp_ready    <= 1;
    apb_psel         <= 1;
    apb_penable      <= 1'($urandom());
    apb_pwrite       <= 1;
    apb_paddr        <= REG_WB_DELAY;
    apb_pwdata       <= $urandom();
    apb_pstrb        <= 4'hf;
  endfunction

  // Readies after reset. Cycle 0 is the first cycle with rst_n high. Every
  // ready is low in it, AWREADY, ARREADY, amo_req_ready and PREADY are high
  // in cycle 1, and WREADY rises in the cycle after the first AW handshake.
  function automatic void check_first_cycle();
    int n = after_reset;
    after_reset++;
    if (n == 0) begin
      if (axi_awready || axi_arready || amo_req_ready || axi_wready || apb_pready)
        fail($sformatf("ready high in cycle 0 after reset: awready %b arready %b amo_req_ready %b wready %b pready %b",
                       axi_awready, axi_arready, amo_req_ready, axi_wready, apb_pready));
      if (axi_bvalid || axi_rvalid || amo_rsp_valid || sch_rd_cmd_valid[0] || sch_rd_cmd_valid[1] ||
          sch_wr_cmd_valid[0] || sch_wr_cmd_valid[1] || irq || apb_pslverr || apb_prdata != 0)
        fail("valid, irq, PSLVERR or PRDATA not low in cycle 0 after reset");
    end
    if (n == 1) begin
      readies_checked++;
      if (!axi_awready) fail("AWREADY low in cycle 1 after reset");
      if (!axi_arready) fail("ARREADY low in cycle 1 after reset");
      if (!amo_req_ready) fail("amo_req_ready low in cycle 1 after reset");
      if (!apb_pready) fail("PREADY low in cycle 1 after reset");
    end
    if (first_aw_after_reset < 0) begin
      if (axi_wready) fail($sformatf("WREADY high in cycle %0d after reset, before any AW handshake", n));
      if (axi_awvalid && axi_awready) first_aw_after_reset = n;
      else if (n > 5000) after_reset = -1;
    end else begin
      if (!axi_wready)
        fail($sformatf("WREADY low in cycle %0d after reset, the cycle after the first AW handshake", n));
      after_reset = -1;
    end
  endfunction

  // ==========================================================================
  // Watchdog and drain
  // ==========================================================================

  function automatic bit traffic_idle();
    return axi_idle() && amo_idle() && model.outstanding() == 0;
  endfunction

  function automatic void watchdog();
    if (cycle > max_cycles) begin
      $display("watchdog: %0d cycles, %s", cycle, model.pending_summary());
      $display("TEST FAILED");
      $finish;
    end
    if (!traffic_idle() && cycle - model.last_progress > hang_cycles &&
        cycle - sched_activity() > hang_cycles) begin
      $display("watchdog: no progress for %0d cycles, %s", hang_cycles, model.pending_summary());
      for (int s = 0; s < 2; s++)
        $display("watchdog: sub %0d engine holds %0d read and %0d write credits, %0d commands outstanding, last command at %0d",
                 s, sched[s].engine_rd, sched[s].engine_wr, sched[s].line_busy.size(),
                 sched[s].last_cmd_cycle);
      $display("TEST FAILED");
      $finish;
    end
  endfunction

  function automatic longint sched_activity();
    longint t = sched[0].last_cmd_cycle;
    if (sched[1].last_cmd_cycle > t) t = sched[1].last_cmd_cycle;
    if (reset_entered > t) t = reset_entered;
    return t;
  endfunction

  task automatic wait_cycles(int n);
    repeat (n) @(cycle_done);
  endtask

  // Wait until every request is answered, then for idle write-backs
  task automatic drain(int wb_delay = 64);
    longint quiet;
    while (!traffic_idle()) @(cycle_done);
    quiet = cycle;
    while (cycle - quiet < wb_delay + 400) begin
      @(cycle_done);
      if (!sched[0].idle() || !sched[1].idle() || sched_activity() > quiet) quiet = cycle;
    end
  endtask

  // ==========================================================================
  // Tests
  // ==========================================================================

  `include "tb_tests.svh"
  `include "tb_tests_review.svh"
  `include "tb_tests_ecc.svh"
  `include "tb_tests_regs.svh"
  `include "tb_tests_mgmt.svh"
  `include "tb_tests_wp.svh"
  `include "tb_tests_model.svh"
  `include "tb_tests_poison_mark.svh"
  `include "tb_tests_mutants.svh"
  `include "tb_tests_retain_review.svh"
  `include "tb_tests_retain.svh"
  `include "tb_tests_stamps.svh"
  `include "tb_tests_vec.svh"
  `include "tb_tests_vec_limit.svh"
  `include "tb_tests_vl1.svh"
  `include "tb_tests_x8.svh"
  `include "tb_tests_admit.svh"
  `include "tb_dispatch.svh"
  `include "tb_tests_ready.svh"

  // Cover points after the tests, to keep the random streams of the tests
  // as they were
  `include "tb_vec_cov.svh"

  // ==========================================================================
  // x8 mode settings
  // ==========================================================================

  // Mode and faults as the plusargs ask for them, before the test starts
  task automatic x8_from_args();
    int on = 0;
    int sub = -1;
    int device = 0;
    int dqs = 'hff;
    int kind = X8_STUCK0;
    int beats = 'hffff;
    int rate = 1000;
    if ($value$plusargs("ECC_X8=%d", on)) x8_args = (on != 0);
    void'($value$plusargs("X8_FLIP=%d", x8_flip_cycles));
    void'($value$plusargs("X8_LOG=%d", x8_log_cycles));
    void'($value$plusargs("X8_THRESHOLD=%d", x8_threshold));
    foreach (sched[s]) begin
      void'($value$plusargs("ERR_X8=%d", sched[s].pm_x8));
      void'($value$plusargs("X8_PERSIST=%d", sched[s].pm_x8_persist));
      void'($value$plusargs("X8_DEVICE=%d", sched[s].x8_device_only));
      sched[s].x8_agree = (x8_flip_cycles > 0);
    end

    // One device fault on every line of a subchannel
    if ($value$plusargs("X8_SUB=%d", sub)) begin
      void'($value$plusargs("X8_SUB_DEVICE=%d", device));
      void'($value$plusargs("X8_SUB_DQS=%h", dqs));
      void'($value$plusargs("X8_SUB_KIND=%d", kind));
      void'($value$plusargs("X8_SUB_BEATS=%h", beats));
      void'($value$plusargs("X8_SUB_RATE=%d", rate));
      sched[sub].x8_fault_all(device, 8'(dqs), kind, 16'(beats), rate);
    end

    if (x8_args) set_ecc_x8(1);
    if (x8_flip_cycles > 0)
      fork
        x8_flip_loop();
      join_none
    if (x8_log_cycles > 0)
      fork
        x8_log_loop();
      join_none
  endtask

  // Mode writes in mid-traffic, each after a random gap around the given mean
  task automatic x8_flip_loop();
    wait (test_go);
    while (!test_done) begin
      wait_cycles($urandom_range(x8_flip_cycles / 2, x8_flip_cycles * 3 / 2));
      if (test_done) break;
      set_ecc_x8(!ecc_x8);
      n_x8_flips++;
    end
  endtask

  // Records, counters and the interrupt read in mid-traffic, each read
  // checked by the register monitor
  task automatic x8_log_loop();
    bit [31:0] d;
    wait (test_go);
    apb_write(REG_CE_THRESHOLD, 32'(x8_threshold));
    apb_write(REG_IRQ_ENABLE, 32'h3);
    while (!test_done) begin
      wait_cycles($urandom_range(x8_log_cycles / 2, x8_log_cycles * 3 / 2));
      if (test_done) break;
      n_x8_log_actions++;
      case ($urandom_range(0, 3))
        0, 1: log_pop_all(4);
        2: read_counters();
        default: begin
          reg_rd(REG_IRQ_STATUS, d);
          if (d != 0) apb_write(REG_IRQ_STATUS, d);
        end
      endcase
    end
  endtask

  function automatic void summary();
    $display("summary: %0d cycles", cycle);
    $display("summary: acc read %0d pwrite %0d fwrite %0d amo %0d scrub %0d", model.n_acc[0],
             model.n_acc[1], model.n_acc[2], model.n_acc[3], model.n_acc[4]);
    $display("summary: amo rsp %0d, R beats %0d, B %0d, write-backs %0d, lines %0d, error events %0d",
             model.n_amo_rsp, model.n_r_beats, model.n_b, model.n_wb, model.lines.size(),
             n_err_events);
    for (int s = 0; s < 2; s++)
      $display("summary: sub %0d reads %0d writes %0d injected bit %0d device %0d two %0d uniform %0d (UE %0d, skipped %0d)",
               s, sched[s].n_rd, sched[s].n_wr, sched[s].n_injected[ERR_BIT],
               sched[s].n_injected[ERR_DEVICE], sched[s].n_injected[ERR_TWO_DEVICES],
               sched[s].n_injected[ERR_UNIFORM], sched[s].n_ue_injected, sched[s].n_skipped);
    for (int s = 0; s < 2; s++)
      $display("summary: sub %0d x8 faults injected %0d, reads through them %0d (clean %0d corrected %0d UE %0d poison %0d), miscorrections drawn again %0d, skipped %0d, skipped for the mode %0d",
               s, sched[s].n_injected[ERR_X8], sched[s].n_x8_reads, sched[s].n_x8_outcome[DEC_CLEAN],
               sched[s].n_x8_outcome[DEC_CORRECTED], sched[s].n_x8_outcome[DEC_UE],
               sched[s].n_x8_outcome[DEC_POISON], sched[s].n_x8_miscorrected,
               sched[s].n_x8_skipped, sched[s].n_x8_mode_skipped);
    $display("summary: ECC mode x8 %0d at the end, %0d mode writes in traffic, %0d events of the other mode, %0d log and counter actions",
             ecc_x8, n_x8_flips, n_other_mode_events, n_x8_log_actions);
    $display("summary: readies checked after %0d of %0d resets", readies_checked, resets_done);
    $display("summary: most writes outstanding at the scheduler %0d and %0d, port stalls AW %0d W %0d AR %0d",
             sched[0].wr_out_most, sched[1].wr_out_most, n_aw_stall, n_w_stall, n_ar_stall);
    $display("summary: atomics admitted at once %0d, after a wait %0d, fenced %0d and %0d held, class intakes passed %0d, fenced responses %0d",
             n_adm_at_once, n_adm_waited, n_adm_fenced, n_adm_fenced_held, model.n_acc_class_passed,
             model.n_fenced_rsp);
    $display("summary: vector ops %0d, on poisoned lines %0d, illegal %0d, behind a partial write %0d, an FP add %0d, a vector op %0d, most held %0d and %0d",
             model.n_vec_total, model.n_vec_poison, model.n_vec_illegal, model.n_vec_behind_pwrite,
             model.n_vec_behind_fadd, model.n_vec_behind_vec, vec_held_peak[0], vec_held_peak[1]);
  endfunction

  initial begin
    int seed;
    if ($value$plusargs("TEST=%s", test_name)) ;
    if ($value$plusargs("MAX_CYCLES=%d", max_cycles)) ;
    if ($value$plusargs("HANG=%d", hang_cycles)) ;
    if ($value$plusargs("N=%d", n_ops)) ;
    if ($test$plusargs("VERBOSE")) verbose = 1;
    if ($value$plusargs("SEED=%d", seed)) void'($urandom(seed));
    if (poison_pattern_fault() != "") fail({"poison pattern: ", poison_pattern_fault()});
    model    = new();
    sched[0] = new(0, model);
    sched[1] = new(1, model);
    gen      = new(model);
    if ($value$plusargs("RD_CREDITS=%d", sched[0].rd_credits)) sched[1].rd_credits = sched[0].rd_credits;
    if ($value$plusargs("WR_CREDITS=%d", sched[0].wr_credits)) sched[1].wr_credits = sched[0].wr_credits;
    if ($value$plusargs("MAX_OUT=%d", max_reads)) max_writes = max_reads;
    if ($value$plusargs("WR_LAT_MIN=%d", sched[0].wr_lat_min)) sched[1].wr_lat_min = sched[0].wr_lat_min;
    if ($value$plusargs("WR_LAT_MAX=%d", sched[0].wr_lat_max)) sched[1].wr_lat_max = sched[0].wr_lat_max;
    sched[0].reset();
    sched[1].reset();
    amo_free_all();
    mgmt_reset();
    reset_hold = 5;
    $display("test %s", test_name);
    run_test(test_name);
    summary();
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("%0d errors", errors);
      $display("TEST FAILED");
    end
    $finish;
  end

`ifdef SND_GATE
  `include "tb_gate_rtl.svh"
`endif

  // ==========================================================================
  // Tests after every other block
  // ==========================================================================

  // Their initial blocks come last, because a block declared ahead of
  // others changes the random streams of those after it
  `include "tb_tests_held.svh"
  `SND_TEST("held_lone_ce",         t_held_lone_ce(0))
  `SND_TEST("held_lone_ce_persist", t_held_lone_ce(1))
  `SND_TEST("held_lone_queue",      t_held_lone_queue())
  `SND_TEST("held_lone_many",       t_held_lone_many())

  `undef SND_TEST

endmodule
