// ============================================================================
// snd_pipe_tb_class_wait.svh : LINES through write-pending waits and re-reads
// ============================================================================

  // ==========================================================================
  // Entries held by the atomics of each class
  // ==========================================================================

  // The entries are followed from the allocations and the entry states, not
  // from the tracker's class counts, so that a count lowered early shows as
  // a class holding more entries than its limit.
  localparam logic [2:0] CW_FREE = 3'd0;
  localparam int CW_ENTRIES = 128;

  bit cw_classed[CW_ENTRIES];
  int cw_class[CW_ENTRIES];
  int cw_held[4];
  int cw_peak[4];
  int cw_limit[4] = '{255, 255, 255, 255};
  bit cw_check = 1'b0;
  int cw_classed_done = 0;
  int cw_unclassed_done = 0;
  int cw_empty_done = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      foreach (cw_classed[e]) cw_classed[e] = 1'b0;
    end else begin
      for (int e = 0; e < CW_ENTRIES; e++) begin
        if (u_dut.u_tracker.u_table.acc_go && !u_dut.u_tracker.u_table.hit &&
            (u_dut.u_tracker.u_table.acc_entry == e)) begin
          cw_classed[e] = u_dut.u_tracker.u_table.acc_amo;
          cw_class[e]   = int'(u_dut.u_tracker.u_table.acc_class);
        end else if (u_dut.u_tracker.u_table.ent_state_q[e] == CW_FREE) begin
          cw_classed[e] = 1'b0;
        end
      end
      foreach (cw_held[c]) cw_held[c] = 0;
      for (int e = 0; e < CW_ENTRIES; e++) begin
        if (cw_classed[e] && (u_dut.u_tracker.u_table.ent_state_q[e] != CW_FREE)) cw_held[cw_class[e]]++;
      end
      for (int c = 0; c < 4; c++) begin
        if (cw_held[c] > cw_peak[c]) cw_peak[c] = cw_held[c];
        if (cw_check && cw_held[c] > cw_limit[c]) begin
          fail($sformatf("class %0d holds %0d entries, its LINES limit is %0d", c, cw_held[c], cw_limit[c]));
        end
      end

      // Write completions by the queue and class of their entry
      for (int e = 0; e < CW_ENTRIES; e++) begin
        if (u_dut.u_tracker.u_table.et_done_hit_v[e]) begin
          if (u_dut.u_tracker.u_table.ent_classed_q[e]) cw_classed_done++;
          else cw_unclassed_done++;
          if (u_dut.u_tracker.u_table.ent_len_q[e] == '0) cw_empty_done++;
        end
      end
    end
  end

  task automatic cw_set_lines(int cls, int limit);
    set_lines(cls, limit);
    cw_limit[cls] = limit;
  endtask

  // ==========================================================================
  // Class wait test
  // ==========================================================================

  // Each round makes a line write-pending, by a full or partial AXI write or
  // by an atomic of class 1, and while its write is outstanding sends an
  // atomic of class 0 to it, which allocates an entry that waits for the
  // completion and then re-reads the line. An AXI read joins that entry
  // after the refusal below, because one sent ahead of the atomic can reach
  // the tracker first and allocate the entry for no class.
  // Class 0 has a LINES limit of 1, so its next atomic, to another line,
  // must be refused until the waiting entry is freed. A lone AXI read on a
  // third line is joined by an atomic of class 2 at a limit of 0, which
  // allocates nothing and is never refused.
  task automatic test_class_wait();
    line_addr_t base = 33'h0_0027_0000;
    int rounds = 12;
    int joins_refused;
    int waits_seen = 0;
    cfg_wb_delay <= 16'd0;
    cfg_admit_enable <= 1'b1;
    cw_set_lines(0, 1);
    cw_set_lines(2, 0);
    u_dram.rd_lat_min = 80;
    u_dram.rd_lat_max = 80;
    u_dram.wr_lat_min = 150;
    u_dram.wr_lat_max = 150;
    repeat (4) @(posedge clk);
    cw_check = 1'b1;

    for (int r = 0; r < rounds; r++) begin
      line_addr_t wait_line = base + r;
      line_addr_t other_line = base + 33'h100 + r;
      line_addr_t lone_line = base + 33'h200 + r;
      bit [9:0] tag;
      bit [9:0] wait_tag;
      bit [9:0] other_tag;
      bit [9:0] join_tag;
      int t0;
      int refused_at;

      // Write-pending line
      case (r % 3)
        0: send_write(wait_line, rand_line(), '1);
        1: send_write(wait_line, rand_line(), 64'h0000_0000_ffff_0000);
        default: send_amo_class(1, 6, wait_line, 0, OP_ADD, 3, r + 1, tag);
      endcase
      t0 = cyc;
      while (writes_of(wait_line, 1) == 0 && cyc - t0 < 1000) @(posedge clk);
      if (writes_of(wait_line, 1) == 0 || !u_dram.busy_line.exists(wait_line)) begin
        fail($sformatf("round %0d: line %h not written back or its write already done", r, wait_line));
        continue;
      end

      // Class 0 waits on it, an AXI read joins, and class 0 is then refused
      refused_at = lines_refused[0];
      send_amo_class(0, 4, wait_line, 8, OP_ADD, 3, 100 + r, wait_tag);
      send_amo_class(0, 4, other_line, 0, OP_ADD, 3, 200 + r, other_tag);
      t0 = cyc;
      while (lines_refused[0] == refused_at && cyc - t0 < 100) @(posedge clk);
      if (lines_refused[0] == refused_at) fail($sformatf("round %0d: class 0 not refused at LINES", r));
      if (u_dram.busy_line.exists(wait_line)) waits_seen++;
      send_read(wait_line);

      // Lone read joined by a class at a limit of 0
      joins_refused = lines_refused[2];
      send_read(lone_line);
      repeat (2) @(posedge clk);
      send_amo_class(2, 8, lone_line, 16, OP_ADD, 3, 300 + r, join_tag);

      drain();
      if (tag_busy[wait_tag] || tag_busy[other_tag] || tag_busy[join_tag]) begin
        fail($sformatf("round %0d: an atomic was not answered", r));
      end
      if (lines_refused[2] != joins_refused) fail($sformatf("round %0d: join of a lone read refused at LINES", r));
      for (int c = 0; c < 4; c++) begin
        if (class_entries(c) != 0) fail($sformatf("round %0d: class %0d counts %0d entries when idle", r, c,
                                                   class_entries(c)));
      end
    end

    $display("MEASURE class_wait: %0d rounds, %0d waits refused while the write was outstanding, %0d LINES refusals",
             rounds, waits_seen, lines_refused[0]);
    $display("MEASURE class_wait: write completions on %0d classed and %0d unclassed entries, %0d with an empty queue",
             cw_classed_done, cw_unclassed_done, cw_empty_done);
    $display("MEASURE class_wait: peak entries held %0d %0d %0d %0d", cw_peak[0], cw_peak[1], cw_peak[2], cw_peak[3]);
    if (cw_classed_done == 0) fail("no write completion on a classed entry, the test does not do what it intends");
    if (waits_seen == 0) fail("class 0 was never refused while its entry waited for a write");
    if (cw_peak[2] != 0) fail("an atomic joining a lone read took an entry for its class");
    cw_check = 1'b0;
    cfg_admit_enable <= 1'b0;
    cw_set_lines(0, 255);
    cw_set_lines(2, 255);
    u_dram.wr_lat_min = 10;
    u_dram.wr_lat_max = 40;
  endtask
