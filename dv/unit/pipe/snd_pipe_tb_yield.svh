// ============================================================================
// snd_pipe_tb_yield.svh : context yield tests of the pipeline testbench
// ============================================================================

  // ==========================================================================
  // Hot lines and victims
  // ==========================================================================

  // Four hot lines hold the four contexts with long queues. Their ops are
  // queued while the lines fill, because the pipeline issues as fast as it
  // accepts and a queue built on a resident line would not grow. The
  // feeder then keeps every hot line at YIELD_QUEUED ops outstanding.
  localparam int YIELD_HOT_LINES = 4;
  localparam int YIELD_QUEUED = 40;
  localparam int YIELD_FILL_LATENCY = 160;
  localparam int YIELD_VICTIMS = 8;

  line_addr_t yield_hot_base = 33'h0_0018_0000;
  line_addr_t yield_victim_base = 33'h0_0018_1000;
  int yield_set = 0;
  bit yield_feed = 1'b0;
  bit yield_feed_fp = 1'b0;
  int yield_open[YIELD_HOT_LINES];
  int yield_hot_of_tag[int];
  int yield_victim_tag = -1;
  int yield_victim_rsp = -1;

  always @(posedge clk) begin
    if (rst_n && rsp_valid && rsp_ready) begin
      if (yield_hot_of_tag.exists(rsp_tag)) begin
        yield_open[yield_hot_of_tag[rsp_tag]]--;
        yield_hot_of_tag.delete(rsp_tag);
      end
      if (rsp_tag == yield_victim_tag) yield_victim_rsp = cyc;
    end
  end

  function automatic line_addr_t yield_hot_line(int h);
    return yield_hot_base + yield_set * YIELD_HOT_LINES + h;
  endfunction

  // The first line in turn, so that every hot line gets its share
  task automatic yield_feeder();
    bit [9:0] tag;
    int first = 0;
    while (yield_feed) begin
      @(posedge clk);
      first = (first + 1) % YIELD_HOT_LINES;
      for (int i = 0; i < YIELD_HOT_LINES; i++) begin
        int h = (first + i) % YIELD_HOT_LINES;
        if (yield_feed && yield_open[h] < YIELD_QUEUED && amo_q.size() < 2 * YIELD_HOT_LINES) begin
          if (yield_feed_fp) send_amo(yield_hot_line(h), 0, OP_FADD, 3, 64'h3ff0_0000_0000_0000, 0, tag);
          else send_amo(yield_hot_line(h), 0, OP_ADD, 3, h + 1, 0, tag);
          yield_hot_of_tag[tag] = h;
          yield_open[h]++;
        end
      end
    end
  endtask

  // Victim lines made dirty and IDLE in their buffers
  task automatic yield_victims_idle();
    bit [9:0] tag;
    cfg_wb_delay <= 16'd5000;
    for (int i = 0; i < YIELD_VICTIMS; i++) send_amo(yield_victim_base + i, 0, OP_ADD, 3, 1, 0, tag);
    drain_responses();
    repeat (20) @(posedge clk);
  endtask

  // A new set of hot lines, filled with their queues built, each in a context
  task automatic yield_start();
    int start = cyc;
    u_dram.rd_lat_min = YIELD_FILL_LATENCY;
    u_dram.rd_lat_max = YIELD_FILL_LATENCY;
    foreach (yield_open[h]) yield_open[h] = 0;
    yield_feed = 1'b1;
    fork
      yield_feeder();
    join_none
    repeat (YIELD_FILL_LATENCY + 60) @(posedge clk);
    u_dram.rd_lat_min = 20;
    u_dram.rd_lat_max = 60;
    if (u_dut.seq_state != {4{2'd2}}) fail("the hot lines do not hold the four contexts");
  endtask

  // The feeder stops and the hot queues run dry, so that their turns end
  task automatic yield_stop();
    yield_feed = 1'b0;
    repeat (2) @(posedge clk);
    drain_responses();
    repeat (20) @(posedge clk);
    yield_set++;
  endtask

  // One victim op on a buffered line, from acceptance to rsp_valid
  task automatic yield_victim(int index, output int latency);
    bit [9:0] tag;
    int start = cyc;
    yield_victim_rsp = -1;
    send_amo(yield_victim_base + index, 8, OP_ADD, 3, 1, 0, tag);
    yield_victim_tag = tag;
    while (yield_victim_rsp < 0 && cyc - start < 5000) @(posedge clk);
    yield_victim_tag = -1;
    if (yield_victim_rsp < 0) begin
      fail($sformatf("victim op of tag %0d never answered", tag));
      latency = 1 << 20;
    end else begin
      latency = yield_victim_rsp - amo_acc_cycle[tag];
    end
  endtask

  // Context yield bound, from acceptance to rsp_valid. A READY line behind
  // no more than three others waits at most Y * max(4s, 6) + 8 cycles for
  // its context, and its op then responds within (c + 1) + 4 + (s - 1)
  // cycles at the ports, one less at rsp_valid. The pipeline alone has one
  // response source (s = 1), and the hot lines hold the other three
  // contexts (c = 3).
  localparam int YIELD_SOURCES = 1;
  localparam int YIELD_OTHERS = 3;

  function automatic int yield_bound(int yield_ops);
    int y = (yield_ops == 0) ? 1 : yield_ops;
    int period = (4 * YIELD_SOURCES > 6) ? 4 * YIELD_SOURCES : 6;
    return y * period + 8 + (YIELD_OTHERS + 1) + 4 + (YIELD_SOURCES - 1) - 1;
  endfunction

  // ==========================================================================
  // Tests
  // ==========================================================================

  // Victim ops wait READY for a context behind the hot lines
  task automatic test_yield(bit fp_ops);
    int worst = 0;
    int total = 0;
    int lat;
    int rounds = 24;
    yield_feed_fp = fp_ops;
    yield_victims_idle();
    yield_start();
    for (int round = 0; round < rounds; round++) begin
      repeat (10 + $urandom_range(40)) @(posedge clk);
      yield_victim(round % YIELD_VICTIMS, lat);
      total += lat;
      if (lat > worst) worst = lat;
    end
    yield_stop();
    cfg_wb_delay <= 16'd64;
    $display("MEASURE yield %s, YIELD_OPS %0d: victim op worst %0d cycles, mean %0.1f, acceptance to rsp_valid (bound %0d)",
             fp_ops ? "FP adds" : "integer ops", cfg_yield_ops, worst, real'(total) / real'(rounds),
             yield_bound(cfg_yield_ops));
    if (worst > yield_bound(cfg_yield_ops)) begin
      fail($sformatf("victim waited %0d cycles, above the yield bound %0d", worst, yield_bound(cfg_yield_ops)));
    end
  endtask

  // YIELD_OPS lowered while a victim waits behind turns that have taken
  // more ops than the new value and fewer than the old. The contexts sample
  // the value in the cycle after the write, stop taking ops and end once the
  // ops already in their op queues, three at most, have retired.
  task automatic test_yield_lower();
    bit [9:0] tag;
    int worst = 0;
    int lat;
    int start;
    int written;
    int bound;
    int low;
    yield_feed_fp = 1'b1;
    yield_victims_idle();
    for (int round = 0; round < YIELD_VICTIMS; round++) begin
      low = 1 + (round % 4);
      cfg_yield_ops <= 7'd100;
      yield_start();
      yield_victim_rsp = -1;
      start = cyc;
      send_amo(yield_victim_base + round, 8, OP_ADD, 3, 1, 0, tag);
      yield_victim_tag = tag;
      while (!amo_acc_cycle.exists(tag) || amo_acc_cycle[tag] < start) @(posedge clk);
      repeat (30) @(posedge clk);
      if (yield_victim_rsp >= 0) begin
        fail($sformatf("round %0d: the victim was answered before YIELD_OPS was lowered", round));
      end else begin
        cfg_yield_ops <= 7'(low);
        written = cyc;
        while (yield_victim_rsp < 0 && cyc - start < 5000) @(posedge clk);
        bound = yield_bound((low > 3) ? low : 3) + 1;
        lat = yield_victim_rsp - written;
        $display("yield lowered to %0d: victim answered %0d cycles after the write (bound %0d)", low, lat, bound);
        if (lat > worst) worst = lat;
        if (yield_victim_rsp < 0 || lat > bound) begin
          fail($sformatf("round %0d: victim answered %0d cycles after YIELD_OPS was lowered to %0d, bound %0d",
                         round, lat, low, bound));
        end
      end
      yield_victim_tag = -1;
      yield_stop();
    end
    cfg_yield_ops <= 7'd64;
    cfg_wb_delay  <= 16'd64;
    $display("MEASURE yield_lower: victim answered at worst %0d cycles after YIELD_OPS was lowered", worst);
  endtask

  // Random hot traffic while YIELD_OPS is written with random values, 0 and
  // 1 among them
  task automatic test_yield_switch();
    bit running = 1'b1;
    fork
      begin
        while (running) begin
          repeat (20 + $urandom_range(200)) @(posedge clk);
          case ($urandom_range(3))
            0: cfg_yield_ops <= 7'd0;
            1: cfg_yield_ops <= 7'd1;
            2: cfg_yield_ops <= 7'($urandom_range(8));
            default: cfg_yield_ops <= 7'($urandom_range(127));
          endcase
        end
      end
    join_none
    test_random(4, 8, 6, 2, 2, 1);
    running = 1'b0;
    cfg_yield_ops <= 7'd64;
  endtask
