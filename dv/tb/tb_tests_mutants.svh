// ============================================================================
// tb_tests_mutants.svh : top-level cases of surviving mutants
// ============================================================================

// ============================================================================
// Source of error events on a line read more than once
// ============================================================================

// Each read of the two lines carries a correctable error on an unmarked
// device, so every fill is an error event. In strict mode two ADDs sent back
// to back make one tracker entry read L twice, and both events are demand
// events. On L2 one patrol scrub comes first, so its event is a patrol
// event, and the two ADDs after it give demand events.
bit       src_watch = 0;
bit       src_flags[bit [33:0]][$];

task automatic src_watcher(bit [33:0] lines[$]);
  while (src_watch) begin
    @(cycle_done);
    foreach (lines[i]) begin
      int p = lines[i][0];
      if (!sched[p].force_err.exists(lines[i])) sched[p].force_err[lines[i]] = ERR_DEVICE;
      if (err_valid_seen[p] === 1'b1 && {err_line_seen[p], p[0]} == lines[i])
        src_flags[lines[i]].push_back(err_patrol_seen[p]);
    end
  end
endtask

task automatic src_expect(bit [33:0] line, bit patrol[$]);
  int n = src_flags.exists(line) ? src_flags[line].size() : 0;
  if (n != patrol.size()) begin
    fail($sformatf("line %h gave %0d error events, expected %0d", line, n, patrol.size()));
    return;
  end
  foreach (patrol[i])
    if (src_flags[line][i] != patrol[i])
      fail($sformatf("error event %0d of line %h has patrol %0d, expected %0d", i, line,
                     src_flags[line][i], patrol[i]));
endtask

task automatic t_patrol_source_reread();
  bit [39:0] l = fresh_line(0);
  bit [39:0] l2 = fresh_line(1);
  bit [33:0] watched[$];
  amo_exp    e1;
  amo_exp    e2;
  set_fixed_latency(60, 60);
  set_mode(1, 0);
  watched.push_back(l[39:6]);
  watched.push_back(l2[39:6]);
  src_watch = 1;
  fork
    src_watcher(watched);
  join_none

  // Two reads of L by one entry
  e1 = amo_op(OP_ADD, 3, l, 128'd1);
  e2 = amo_op(OP_ADD, 3, l + 40'd8, 128'd2);
  amo_send(e1);
  amo_send(e2);
  wait_amo(e1);
  wait_amo(e2);
  wait_idle();
  drain(0);

  // One scrub of L2, then two ADDs that read it again
  set_patrol(l2[39:6], l2[39:6], 1000);
  patrol_enable(1);
  while (!scrub_accepted.exists(l2[39:6])) @(cycle_done);
  patrol_enable(0);
  drain(0);
  e1 = amo_op(OP_ADD, 3, l2, 128'd1);
  e2 = amo_op(OP_ADD, 3, l2 + 40'd8, 128'd2);
  amo_send(e1);
  amo_send(e2);
  wait_amo(e1);
  wait_amo(e2);
  wait_idle();
  drain(0);
  src_watch = 0;
  @(cycle_done);

  // Every record read back through the registers, each checked by the monitor
  log_pop_all();
  src_expect(l[39:6], '{0, 0});
  src_expect(l2[39:6], '{1, 0, 0});
  foreach (sched[s]) sched[s].force_err.delete();
  set_mode(0, 0);
  finish_test();
endtask

// ============================================================================
// A hit while every tracker entry is taken
// ============================================================================

// A hot line L stays in its context with 16 ADDs queued, because atomic
// responses are held back. Lone reads and atomic misses to other lines of
// the same pipeline then take the other 127 entries behind 600-cycle fills.
// An ADD to L needs no entry, so each one is accepted within 4 cycles of
// its handshake.
task automatic t_hit_entries_full();
  bit [39:0] hot = fresh_line(0);
  amo_exp    e = amo_op(OP_ADD, 3, hot, 128'd1);
  int        base;
  int        worst = 0;
  longint    t0;
  set_wb_delay(20000);
  max_reads = 256;
  amo_send(e);
  wait_amo(e);
  rsp_ready_pct = 0;
  for (int i = 0; i < 16; i++) amo_send(amo_op(OP_ADD, 3, hot + 40'd8, 128'd1));
  wait_cycles(60);
  foreach (sched[s]) begin
    sched[s].rd_lat_min = 600;
    sched[s].rd_lat_max = 600;
  end
  base = model.n_acc[KIND_READ] + model.n_acc[KIND_AMO];
  for (int i = 0; i < 80; i++) axi_read(rd_line(40'h64_0000_0000 + 40'(128 * i)));
  for (int i = 0; i < 47; i++) amo_send(amo_op(OP_ADD, 3, 40'h66_0000_0000 + 40'(128 * i), 128'd1));
  t0 = cycle;
  while (model.n_acc[KIND_READ] + model.n_acc[KIND_AMO] - base < 127 && cycle - t0 < 500) @(cycle_done);
  $display("entries taken by other lines: %0d of 127",
           model.n_acc[KIND_READ] + model.n_acc[KIND_AMO] - base);
  for (int i = 0; i < 8; i++) begin
    amo_exp probe = amo_op(OP_ADD, 3, hot + 40'd16, 128'd1);
    amo_send(probe);
    wait_amo_acc(probe);
    if (int'(probe.t_acc - probe.t_req) > worst) worst = int'(probe.t_acc - probe.t_req);
  end
  measured("handshake to acceptance of a hit with every entry taken, worst", real'(worst), "cycles",
           "<= 4", worst <= 4);
  rsp_ready_pct = 100;
  set_wb_delay(64);
  finish_test();
endtask

// ============================================================================
// Lines waiting READY while four hot lines keep every context busy
// ============================================================================

// The feeder's stop flag is static. Verilator copies an automatic variable
// that a join_none process only reads, so a local flag never stops it there.
bit ready_fair_feed = 0;

// Four hot lines on pipeline 0 are fed an ADD every cycle, so they keep the
// four contexts and yield after 64 ops while a line waits. Twelve lines with
// one ADD each then wait READY. Each must get its context within the bound
// for its place in line: every group of four waiting lines ahead, the hot
// lines counted as waiting, adds at most 256 + 8 cycles (s = 1).
task automatic t_ready_fair();
  bit [39:0] hot[4];
  amo_exp    waiters[$];
  int        worst_margin = -100000;
  int        longest = 0;
  set_fixed_latency(100, 60);
  foreach (hot[i]) hot[i] = fresh_line(0);
  for (int k = 0; k < 320; k++) amo_send(amo_op(OP_ADD, 3, hot[k%4] + 40'(8 * (k % 8)), 128'd1));
  ready_fair_feed = 1;
  fork
    begin
      int k = 0;
      while (ready_fair_feed) begin
        if (amo_q.size() < 2) begin
          amo_send(amo_op(OP_ADD, 3, hot[k%4] + 40'(8 * (k % 8)), 128'd1));
          k++;
        end
        @(cycle_done);
      end
    end
  join_none
  wait_cycles(150);
  for (int i = 0; i < 12; i++) begin
    amo_exp e = amo_op(OP_ADD, 3, fresh_line(0), 128'd1);
    waiters.push_back(e);
    amo_send(e);
  end
  foreach (waiters[i]) wait_amo(waiters[i]);
  ready_fair_feed = 0;
  foreach (waiters[i]) begin
    longint d = rd_data_cycle[waiters[i].addr[39:6]];
    int     ahead = 4;
    longint bound;
    foreach (waiters[j]) if (j != i && rd_data_cycle[waiters[j].addr[39:6]] < d) ahead++;
    bound = d + 4 + longint'(ahead / 4 + 1) * (256 + 8) + 4 + 4;
    if (int'(waiters[i].t_rsp - d) > longest) longest = int'(waiters[i].t_rsp - d);
    if (int'(waiters[i].t_rsp - bound) > worst_margin) worst_margin = int'(waiters[i].t_rsp - bound);
    if (waiters[i].t_rsp > bound)
      fail($sformatf("waiting line %h filled at %0d with %0d lines ahead answered at %0d, bound %0d",
                     waiters[i].addr, d, ahead, waiters[i].t_rsp, bound));
  end
  $display("MEASURED READY lines beside four hot lines: longest fill to response %0d cycles, worst %0d cycles against the bound",
           longest, worst_margin);
  if (longest < 64) fail("no line waited READY for a context");
  finish_test();
endtask
