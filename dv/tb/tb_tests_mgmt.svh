// ============================================================================
// tb_tests_mgmt.svh : patrol scrubber, error log and interrupt tests
// ============================================================================

// ============================================================================
// Helpers
// ============================================================================

task automatic set_patrol(bit [33:0] base, bit [33:0] limit, int ivl);
  apb_write(REG_PATROL_IVL, 32'(ivl));
  apb_write(REG_PATROL_BASE_LO, base[31:0]);
  apb_write(REG_PATROL_BASE_HI, 32'(base[33:32]));
  apb_write(REG_PATROL_LIM_LO, limit[31:0]);
  apb_write(REG_PATROL_LIM_HI, 32'(limit[33:32]));
endtask

task automatic patrol_enable(bit on);
  apb_write(REG_PATROL_CTRL, 32'(on));
endtask

task automatic reg_rd(bit [11:0] addr, output bit [31:0] data);
  bit e;
  apb_read(addr, data, e);
endtask

// Software's way through the record FIFO; the monitor checks every read
task automatic log_pop_all(int most = 64);
  bit [31:0] d1;
  bit [31:0] d0;
  for (int i = 0; i < most; i++) begin
    reg_rd(REG_LOG_DATA1, d1);
    if (!d1[31]) break;
    reg_rd(REG_LOG_DATA0, d0);
    apb_write(REG_LOG_POP, 32'd1);
  end
endtask

task automatic read_counters();
  bit [31:0] d;
  for (int i = 0; i < 20; i++) reg_rd(REG_CE_COUNT + 12'(4 * i), d);
  reg_rd(REG_UE_COUNT0, d);
  reg_rd(REG_UE_COUNT1, d);
  reg_rd(REG_LOG_STATUS, d);
  reg_rd(REG_IRQ_STATUS, d);
endtask

// One error event from a lone read of a fresh line of a subchannel
task automatic error_read(int sub, int dev, bit ue, bit wait_done = 1);
  bit [39:0] l = fresh_line(sub);
  axi_burst  r;
  cw_t       pattern = ue ? ue_pattern(dev) : sched[0].device_error(dev, 0);
  if (decode_status(l, model.dram.read(l[39:6]) ^ pattern) != (ue ? DEC_UE : DEC_CORRECTED))
    fail($sformatf("error pattern for device %0d does not decode as %s", dev, ue ? "UE" : "CORRECTED"));
  inject(l, pattern);
  r = rd_line(l);
  axi_read(r);
  if (wait_done) wait_burst(r);
endtask

// Two devices in two codewords, which point at different positions
function automatic cw_t ue_pattern(int dev);
  return symbol_pattern(dev, $urandom_range(0, 3), nonzero_sym()) ^
      symbol_pattern((dev + 1 + $urandom_range(0, 8)) % 10, $urandom_range(4, 7), nonzero_sym());
endfunction

// Lines with an error kept in the DRAM before their first use
function automatic void seed_error(bit [33:0] index, cw_t pattern);
  line_t d = model.dram.pattern(index);
  model.dram.mem[index] = ecc_calls::encode_line(d, 0) ^ pattern;
  model.dram.corrupt[index] = 1;
endfunction

// ============================================================================
// Patrol over a range with errors
// ============================================================================

// The walk covers a range twice in an otherwise idle engine with demand scrub
// off. Lines with a single-device error are written back once, by the scrub,
// lines with an uncorrectable error are logged and not written, and clean
// lines are left alone.
task automatic t_patrol_range();
  bit [33:0] base = {$urandom(), 2'b00} & 34'h3_ffff_ff00;
  int        n = 48;
  bit [33:0] ce_lines[$];
  bit [33:0] ue_lines[$];
  bit [31:0] d;
  longint    t0;
  set_mode(0, 0, 0);
  for (int i = 0; i < n; i++) begin
    bit [33:0] idx = base + 34'(i);
    if (i % 5 == 1) begin
      seed_error(idx, sched[0].device_error($urandom_range(0, 9), i % 3 == 0));
      ce_lines.push_back(idx);
    end else if (i % 11 == 3) begin
      seed_error(idx, ue_pattern(i % 10));
      ue_lines.push_back(idx);
    end
  end
  foreach (ue_lines[i])
    if (decode_status({ue_lines[i], 6'd0}, model.dram.read(ue_lines[i])) != DEC_UE)
      fail($sformatf("seeded line %h does not decode as UE", ue_lines[i]));

  walk_check_idle_accept = 1;
  set_patrol(base, base + 34'(n - 1), 6);
  patrol_enable(1);
  t0 = cycle;
  do begin
    wait_cycles(60);
    reg_rd(REG_PATROL_POS_LO, d);
    reg_rd(REG_PATROL_PASSES, d);
    log_pop_all();
  end while (d < 2 && cycle - t0 < 20000);
  patrol_enable(0);
  walk_check_idle_accept = 0;
  wait_idle();
  drain(wb_delay_now);
  log_pop_all();
  read_counters();
  set_mode(0, 0, 1);

  for (int i = 0; i < n; i++) begin
    bit [33:0] idx = base + 34'(i);
    int        want = 0;
    int        got = wr_cmd_count.exists(idx) ? wr_cmd_count[idx] : 0;
    foreach (ce_lines[k]) if (ce_lines[k] == idx) want = 1;
    if (!scrub_accepted.exists(idx) || scrub_accepted[idx] < 2)
      fail($sformatf("line index %h scrubbed %0d times in two passes", idx,
                     scrub_accepted.exists(idx) ? scrub_accepted[idx] : 0));
    if (got != want) fail($sformatf("line index %h written back %0d times, expected %0d", idx, got, want));
  end
  foreach (scrub_accepted[idx])
    if (idx < base || idx >= base + 34'(n)) fail($sformatf("line index %h outside the range was scrubbed", idx));
  $display("patrol: %0d requests presented, %0d taken, %0d lines with a corrected error, %0d with a UE, %0d events, %0d reads checked",
           n_scrub_presented, n_scrub_taken, ce_lines.size(), ue_lines.size(), n_log_events,
           mon_reads_checked);
  finish_test();
endtask

// ============================================================================
// Patrol switched and reprogrammed during traffic
// ============================================================================

task automatic t_patrol_mid_traffic();
  line_pool  p = new();
  line_pool  spread = new();
  bit [39:0] block = fresh_line(0);
  bit [33:0] lo = block[39:6];
  bit        done = 0;
  int        actions = 0;
  int        ivls[8] = '{0, 1, 2, 3, 7, 16, 40, 120};
  p.block(block, 24);
  spread.spread(24, 0);
  foreach (spread.lines[i]) p.lines.push_back(spread.lines[i]);
  set_errors(30, 80, 20);
  set_backpressure(85);
  set_patrol(lo, lo + 34'd23, 5);
  patrol_enable(1);
  fork
    begin
      run_random(n_ops, p, 30, 30);
      done = 1;
    end
    begin
      while (!done) begin
        bit [31:0] d;
        wait_cycles($urandom_range(20, 120));
        if (done) break;
        actions++;
        case ($urandom_range(0, 9))
          // On three times in four, so that the walk runs most of the time
          0, 1: patrol_enable($urandom_range(0, 3) != 0);
          2, 3: apb_write(REG_PATROL_IVL, 32'(ivls[$urandom_range(0, 7)]));
          4: apb_write(REG_PATROL_BASE_LO, 32'(lo) + 32'($urandom_range(0, 23)));
          5: apb_write(REG_PATROL_LIM_LO, 32'(lo) + 32'($urandom_range(0, 30)));
          6: apb_write(REG_PATROL_PASSES, 32'd0);
          7: log_pop_all(4);
          8: read_counters();
          default: begin
            reg_rd(REG_PATROL_POS_LO, d);
            reg_rd(REG_PATROL_PASSES, d);
          end
        endcase
      end
    end
  join
  patrol_enable(0);
  set_errors(0, 0, 0);
  wait_idle();
  log_pop_all();
  read_counters();
  $display("patrol during traffic: %0d register actions, %0d requests presented, %0d taken, %0d scrubs accepted, %0d events",
           actions, n_scrub_presented, n_scrub_taken, model.n_acc[KIND_SCRUB], n_log_events);
  if (model.n_acc[KIND_SCRUB] < 20) fail($sformatf("only %0d scrubs accepted", model.n_acc[KIND_SCRUB]));
  finish_test();
endtask

// ============================================================================
// A scrub meeting 40 queued atomics on one line
// ============================================================================

// Demand scrub is off, so only the scrub makes a corrected line dirty when
// the atomics are failed compares, which write nothing.
task automatic t_scrub_collide();
  set_mode(0, 0, 0);
  set_wb_delay(16);
  for (int round = 0; round < 6; round++) begin
    bit [39:0] l = fresh_line(round % 2);
    bit [33:0] idx = l[39:6];
    int        variant = round % 3;
    lval_t     v = model.get(idx).current();
    amo_exp    ops[$];
    longint    first_acc;
    longint    last_acc;
    set_fixed_latency(250, 60);
    if (variant != 2) inject(l, sched[0].device_error($urandom_range(0, 9), 0));
    set_patrol(idx, idx, 1);
    for (int k = 0; k < 40; k++) begin
      amo_exp e;
      bit [39:0] a = l + 40'(8 * (k % 8));
      if (variant == 1) e = amo_op(OP_ADD, 3, a, 128'(k + 1));
      else e = amo_op(OP_CAS, 3, a, ~128'(v.data >> (8 * int'(a[5:0]))), 128'(k));
      amo_send(e);
      ops.push_back(e);
      if (k == 18) begin
        while (amo_q.size() > 0) @(cycle_done);
        patrol_enable(1);
        patrol_enable(0);
      end
    end
    foreach (ops[k]) wait_amo(ops[k]);
    wait_idle();
    drain(wb_delay_now);
    first_acc = ops[0].t_acc;
    last_acc = ops[0].t_acc;
    foreach (ops[k]) begin
      if (ops[k].t_acc < first_acc) first_acc = ops[k].t_acc;
      if (ops[k].t_acc > last_acc) last_acc = ops[k].t_acc;
    end
    if (!scrub_accepted.exists(idx)) fail($sformatf("round %0d: no scrub of line %h accepted", round, l));
    else $display("round %0d: %0d scrubs of line %h among 40 atomics accepted from %0d to %0d, data at %0d",
                  round, scrub_accepted[idx], l, first_acc, last_acc, rd_data_cycle[idx]);
    begin
      int want = (variant == 2) ? 0 : 1;
      int got = wr_cmd_count.exists(idx) ? wr_cmd_count[idx] : 0;
      if (got != want) fail($sformatf("round %0d: line %h written back %0d times, expected %0d", round, l, got, want));
      if (rd_cmd_count[idx] != 1) fail($sformatf("round %0d: line %h read %0d times", round, l, rd_cmd_count[idx]));
    end
  end
  set_mode(0, 0, 1);
  set_wb_delay(64);
  finish_test();
endtask

// ============================================================================
// Threshold interrupt
// ============================================================================

task automatic t_log_irq();
  bit [31:0] d;
  bit        err;
  set_fixed_latency(40, 40);
  apb_write(REG_IRQ_ENABLE, 32'h1);
  apb_write(REG_CE_THRESHOLD, 32'd3);

  // Three corrected errors on one device reach the threshold
  for (int k = 0; k < 3; k++) begin
    error_read(0, 2, 0);
    wait_cycles(8);
    if (irq_seen != (k == 2)) fail($sformatf("irq is %b after %0d corrected errors, threshold 3", irq_seen, k + 1));
  end
  error_read(1, 2, 0);
  reg_rd(REG_IRQ_STATUS, d);

  // Cleared, set again by the next event on a device at the threshold
  apb_access(1, REG_IRQ_STATUS, 32'h3, 4'b0010, d, err);
  if (!irq_seen) fail("IRQ_STATUS cleared by a write without PSTRB[0]");
  apb_write(REG_IRQ_STATUS, 32'h1);
  wait_cycles(1);
  if (irq_seen) fail("irq still high after IRQ_STATUS was cleared");
  error_read(0, 7, 0);
  wait_cycles(8);
  if (irq_seen) fail("irq set by a device below the threshold");
  error_read(0, 2, 0);
  wait_cycles(8);
  if (!irq_seen) fail("irq not set by a fourth error on a device at the threshold");

  // Masked, then a lowered threshold sets nothing until the next event
  apb_write(REG_IRQ_ENABLE, 32'h0);
  apb_write(REG_IRQ_STATUS, 32'h3);
  apb_write(REG_IRQ_ENABLE, 32'h1);
  apb_write(REG_CE_THRESHOLD, 32'd1);
  wait_cycles(4);
  if (irq_seen) fail("lowering the threshold set the interrupt by itself");
  error_read(1, 9, 0);
  wait_cycles(8);
  if (!irq_seen) fail("corrected error at threshold 1 did not set the interrupt");

  // Threshold 0, counters cleared
  apb_write(REG_IRQ_STATUS, 32'h1);
  apb_write(REG_CE_THRESHOLD, 32'd0);
  apb_write(REG_CE_COUNT + 12'(4 * 2), 32'd0);
  error_read(0, 2, 0);
  wait_cycles(8);
  if (!irq_seen) fail("corrected error at threshold 0 did not set the interrupt");

  // The UE cause alone
  apb_write(REG_IRQ_ENABLE, 32'h2);
  wait_cycles(2);
  if (irq_seen) fail("irq high with only the UE cause enabled and no UE");
  error_read(1, 4, 1);
  wait_cycles(8);
  if (!irq_seen) fail("UE did not set the interrupt");
  reg_rd(REG_IRQ_STATUS, d);
  apb_write(REG_IRQ_STATUS, 32'h2);
  apb_write(REG_UE_COUNT1, 32'd0);
  read_counters();
  log_pop_all();
  apb_write(REG_IRQ_ENABLE, 32'h0);
  $display("interrupt: %0d events, %0d reads checked, irq checked in %0d cycles", n_log_events,
           mon_reads_checked, mon_irq_cycles);
  finish_test();
endtask

// ============================================================================
// Record FIFO, overflow and events in one cycle
// ============================================================================

task automatic t_log_fifo();
  bit [31:0] d;
  bit        err;
  int        lost;
  set_fixed_latency(40, 40);

  // Twenty events without a pop: sixteen kept, four lost
  for (int k = 0; k < 20; k++) error_read(k % 2, k % 10, k % 7 == 3, 0);
  wait_idle();
  reg_rd(REG_LOG_STATUS, d);
  if (d[4:0] != 16 || d[31:16] != 4) fail($sformatf("LOG_STATUS %h after 20 events, expected 16 held, 4 lost", d));

  // Pops of a few, a pop of an empty FIFO, and the overflow clear
  for (int k = 0; k < 5; k++) apb_write(REG_LOG_POP, 32'd0);
  apb_access(1, REG_LOG_POP, 32'd0, 4'b0000, d, err);
  apb_write(REG_LOG_STATUS, 32'd0);
  log_pop_all();
  apb_write(REG_LOG_POP, 32'hffff_ffff);
  reg_rd(REG_LOG_STATUS, d);
  reg_rd(REG_LOG_DATA1, d);
  if (d != 0) fail("LOG_DATA1 not 0 with the FIFO empty");

  // Both subchannels in one cycle, with room and with one entry free
  for (int round = 0; round < 6; round++) begin
    bit [39:0] l0 = fresh_line(0);
    bit [39:0] l1 = fresh_line(1);
    longint    due = cycle + 200;
    int        both = n_both_events;
    if (round >= 3) begin
      int need = 15 - int'(rm_log.size());
      for (int k = 0; k < need; k++) error_read(k % 2, 3, 0, 0);
      wait_idle();
    end
    due = cycle + 200;
    inject(l0, sched[0].device_error(round, 0));
    inject(l1, (round % 2) ? ue_pattern(round) : sched[0].device_error(9 - round, 0));
    sched[0].due_at[l0[39:6]] = due;
    sched[1].due_at[l1[39:6]] = due;
    lost = n_lost_records;
    axi_read(rd_line(l0));
    axi_read(rd_line(l1));
    wait_idle();
    if (n_both_events != both + 1) fail($sformatf("round %0d: the two events did not come in one cycle", round));
    if (round >= 3 && n_lost_records != lost + 1)
      fail($sformatf("round %0d: %0d records lost with one entry free for two events", round, n_lost_records - lost));
    reg_rd(REG_LOG_STATUS, d);
    log_pop_all();
  end
  log_pop_all();
  apb_write(REG_LOG_STATUS, 32'h1);
  read_counters();
  $display("record FIFO: %0d events, %0d in one cycle on both subchannels, %0d records lost, %0d reads checked",
           n_log_events, n_both_events, n_lost_records, mon_reads_checked);
  finish_test();
endtask

// Clears of counters, status and overflow swept across the cycle of an event
task automatic t_log_clear_race();
  int lag;
  set_fixed_latency(60, 40);
  apb_write(REG_IRQ_ENABLE, 32'h3);
  apb_write(REG_CE_THRESHOLD, 32'd1);

  // Cycles from a forced read data return to its event, to aim the clears
  begin
    bit [39:0] l = fresh_line(0);
    longint    due = cycle + 80;
    inject(l, sched[0].device_error(5, 0));
    sched[0].due_at[l[39:6]] = due;
    axi_read(rd_line(l));
    wait_idle();
    lag = int'(last_event_cycle - due);
  end

  // The write's access cycle from two before to two after the event
  for (int off = 0; off < 40; off++) begin
    bit [39:0] l = fresh_line(off % 2);
    longint    due = cycle + 80;
    int        delta = (off / 4) % 5 - 2;
    bit [11:0] target;
    case (off % 4)
      0: target = REG_CE_COUNT + 12'(4 * (10 * (off % 2) + 5));
      1: target = (off % 2) ? REG_UE_COUNT1 : REG_UE_COUNT0;
      2: target = REG_IRQ_STATUS;
      default: target = REG_LOG_STATUS;
    endcase
    inject(l, (off % 4 == 1) ? ue_pattern(5) : sched[0].device_error(5, 0));
    sched[off % 2].due_at[l[39:6]] = due;
    axi_read(rd_line(l));
    while (cycle < due + lag - 3 + delta) @(cycle_done);
    apb_write(target, 32'h3);
    wait_idle();
    if (off % 10 == 9) begin
      read_counters();
      log_pop_all();
    end
  end
  read_counters();
  log_pop_all();
  apb_write(REG_IRQ_ENABLE, 32'h0);
  $display("clears across events: event %0d cycles after its forced data return, %0d events, %0d reads checked, %0d register actions in the cycle of an event",
           lag, n_log_events, mon_reads_checked, n_write_with_event);
  if (n_write_with_event < 6) fail($sformatf("only %0d clears met an event in its cycle", n_write_with_event));
  finish_test();
endtask

// ============================================================================
// Saturation of the counters and of the overflow count
// ============================================================================

// Lone reads of distinct lines at one per cycle: every fill of subchannel 0
// is corrected on device 6, every fill of subchannel 1 is uncorrectable.
task automatic t_log_saturate();
  int        n = n_ops;
  bit [31:0] d;
  set_fixed_latency(10, 10);
  sched[0].err_device_only = 6;
  sched[0].pm_device = 1000;
  sched[1].pm_two = 1000;
  apb_write(REG_IRQ_ENABLE, 32'h3);
  for (int i = 0; i < 2 * n; i++) begin
    axi_read(rd_line(40'h20_0000_0000 + 40'(64 * i)));
    while (ar_q.size() > 8) @(cycle_done);
    if (i % 40000 == 39999) read_counters();
  end
  wait_idle();
  sched[0].err_device_only = -1;
  set_errors(0, 0, 0);
  read_counters();
  reg_rd(REG_CE_COUNT + 12'(4 * 6), d);
  if (d != 32'hffff) fail($sformatf("CE_COUNT of subchannel 0 device 6 reads %h after %0d events", d, n));
  reg_rd(REG_UE_COUNT1, d);
  if (d != 32'hffff) fail($sformatf("UE_COUNT1 reads %h after %0d events", d, n));
  reg_rd(REG_LOG_STATUS, d);
  if (d != 32'hffff_0010) fail($sformatf("LOG_STATUS reads %h after %0d events", d, 2 * n));
  reg_rd(REG_IRQ_STATUS, d);
  if (d != 32'h3) fail($sformatf("IRQ_STATUS reads %h at the default threshold", d));
  if (!irq_seen) fail("irq low with both causes set and enabled");
  apb_write(REG_CE_COUNT + 12'(4 * 6), 32'h1);
  apb_write(REG_UE_COUNT1, 32'h1);
  apb_write(REG_LOG_STATUS, 32'h1);
  apb_write(REG_IRQ_STATUS, 32'h3);
  read_counters();
  log_pop_all();
  $display("saturation: %0d events, %0d records lost, %0d reads checked", n_log_events,
           n_lost_records, mon_reads_checked);
  finish_test();
endtask
