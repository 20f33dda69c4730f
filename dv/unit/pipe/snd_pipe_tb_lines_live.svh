// ============================================================================
// snd_pipe_tb_lines_live.svh : class at LINES on its own idle lines
// ============================================================================

  // ==========================================================================
  // Idle lines of a class refused at LINES
  // ==========================================================================

  // Bound on the wait of the refused atomic: a write-back of one idle line,
  // its write completion and the read of the new line, with the latencies of
  // the DRAM model set below and room for the pick and the port stages
  localparam int LIVE_WR_LAT = 40;
  localparam int LIVE_RD_LAT = 60;
  localparam int LIVE_BOUND = 600;
  localparam int LIVE_WB_DELAY = 30000;
  localparam logic [2:0] LIVE_IDLE = 3'd4;

  // Class 0 has a LINES limit of 2 and leaves both its entries on idle dirty
  // lines, whose timer runs for WB_DELAY. Its next atomic misses on a third
  // line. It must not wait for the idle timer of its own lines, because an
  // idle line can be written back at any time, as it is when buffers or
  // entries run low.
  task automatic test_lines_idle();
    line_addr_t base = 33'h0_0028_0000;
    bit [9:0] tag;
    bit [9:0] wait_tag;
    int idle_held = 0;
    int t0;
    int waited;
    cfg_wb_delay <= 16'(LIVE_WB_DELAY);
    cfg_admit_enable <= 1'b1;
    set_lines(0, 2);
    u_dram.rd_lat_min = LIVE_RD_LAT;
    u_dram.rd_lat_max = LIVE_RD_LAT;
    u_dram.wr_lat_min = LIVE_WR_LAT;
    u_dram.wr_lat_max = LIVE_WR_LAT;
    repeat (4) @(posedge clk);

    // Two idle dirty lines of class 0
    send_amo_class(0, 5, base, 0, OP_ADD, 3, 1, tag);
    send_amo_class(0, 5, base + 1, 0, OP_ADD, 3, 2, tag);
    drain_responses();
    repeat (20) @(posedge clk);
    for (int e = 0; e < 128; e++) begin
      if (u_dut.u_tracker.u_table.ent_classed_q[e] && (u_dut.u_tracker.u_table.ent_class_q[e] == 2'd0) &&
          (u_dut.u_tracker.u_table.ent_state_q[e] == LIVE_IDLE)) begin
        idle_held++;
      end
    end
    if (class_entries(0) != 2 || idle_held != 2) begin
      fail($sformatf("class 0 holds %0d entries, %0d of them idle, the test expects 2 idle", class_entries(0),
                     idle_held));
    end

    // A miss of the class at its limit
    send_amo_class(0, 5, base + 2, 0, OP_ADD, 3, 3, wait_tag);
    t0 = cyc;
    while (tag_busy[wait_tag] && cyc - t0 < LIVE_WB_DELAY + 2000) @(posedge clk);
    waited = cyc - t0;
    $display("MEASURE lines_idle: atomic of class 0 at LINES 2 on two idle lines answered after %0d cycles (bound %0d, WB_DELAY %0d), %0d LINES refusals, %0d writes of the idle lines",
             waited, LIVE_BOUND, LIVE_WB_DELAY, lines_refused[0], writes_of(base, 2));
    if (tag_busy[wait_tag]) fail("atomic of a class at LINES never answered");
    else if (waited > LIVE_BOUND) fail("class at LINES waited for the idle timer of its own lines");
    if (lines_refused[0] == 0) fail("class 0 never refused at LINES, the test does not do what it intends");

    drain();
    cfg_admit_enable <= 1'b0;
    set_lines(0, 255);
    cfg_wb_delay <= 16'd64;
    u_dram.rd_lat_min = 20;
    u_dram.rd_lat_max = 60;
    u_dram.wr_lat_min = 10;
    u_dram.wr_lat_max = 40;
  endtask

  // ==========================================================================
  // Entry of a class kept by the requests of other sources
  // ==========================================================================

  localparam int LIVE_STREAM = 6000;
  localparam int LIVE_STREAM_GAP = 60;
  localparam int LIVE_LONGEST = 60000;

  int live_last_write = 0;
  always @(posedge clk) if (wr_accept) live_last_write = cyc;

  // In strict mode every queued op of a line waits for a write-back and a
  // new read, so a line that receives a partial write every few tens of
  // cycles never empties its queue. Class 0 has a LINES limit of 1 and its
  // only entry is such a line, allocated by its own atomic and then fed by
  // AXI writes alone. Its next atomic, to another line, must not wait for
  // the AXI writes to stop.
  task automatic test_lines_busy();
    line_addr_t base = 33'h0_0029_0000;
    bit [9:0] tag;
    bit [9:0] wait_tag;
    int t0;
    int waited;
    int writes = 0;
    live_last_write = 0;
    cfg_strict <= 1'b1;
    cfg_admit_enable <= 1'b1;
    set_lines(0, 1);
    u_dram.rd_lat_min = LIVE_RD_LAT;
    u_dram.rd_lat_max = LIVE_RD_LAT;
    u_dram.wr_lat_min = LIVE_WR_LAT;
    u_dram.wr_lat_max = LIVE_WR_LAT;
    repeat (4) @(posedge clk);

    send_amo_class(0, 6, base, 0, OP_ADD, 3, 1, tag);
    repeat (4) @(posedge clk);
    fork
      begin
        for (int k = 0; k < LIVE_STREAM / LIVE_STREAM_GAP; k++) begin
          send_write(base, rand_line(), 64'h0000_0000_0000_ff00);
          writes++;
          repeat (LIVE_STREAM_GAP) @(posedge clk);
        end
      end
      begin
        repeat (200) @(posedge clk);
        send_amo_class(0, 6, base + 1, 0, OP_ADD, 3, 2, wait_tag);
        t0 = cyc;
        while (tag_busy[wait_tag] && cyc - t0 < LIVE_LONGEST) @(posedge clk);
        waited = cyc - t0;
      end
    join
    $display("MEASURE lines_busy: atomic of class 0 at LINES 1 answered after %0d cycles (bound %0d), %0d AXI writes to the line held by its class over %0d cycles, last write accepted at cycle %0d of the wait, %0d LINES refusals",
             waited, LIVE_BOUND, writes, LIVE_STREAM, live_last_write - t0, lines_refused[0]);
    if (tag_busy[wait_tag]) fail("atomic of a class at LINES never answered");
    else if (waited > LIVE_BOUND) fail("class at LINES waited for the AXI writes on its entry's line to stop");
    if (lines_refused[0] == 0) fail("class 0 never refused at LINES, the test does not do what it intends");

    drain();
    cfg_strict <= 1'b0;
    cfg_admit_enable <= 1'b0;
    set_lines(0, 255);
    u_dram.rd_lat_min = 20;
    u_dram.rd_lat_max = 60;
    u_dram.wr_lat_min = 10;
    u_dram.wr_lat_max = 40;
  endtask
