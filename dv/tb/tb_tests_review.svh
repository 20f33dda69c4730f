// ============================================================================
// tb_tests_review.svh : tests of the design review cases
// ============================================================================

// ============================================================================
// Helpers
// ============================================================================

// Bound of the worst-case latency of an accepted atomic, from the acceptance
// cycle a (Interface Specification, section 12.2)
function automatic longint amo_bound(longint t_avail, int c, int k, int s, bit fp_chain,
                                     bit fp);
  int p = (c + 1) * s;
  if (fp_chain && 3 + c > p) p = 3 + c;
  return t_avail + (c + 1) + longint'(k - 1) * p + 4 + (fp ? 2 : 0) + (s - 1);
endfunction

// Buffer and entry hold of the lines first accepted in a window
function automatic void print_holds(longint t0, longint t1, int sub);
  longint buf_sum = 0;
  longint buf_max = 0;
  longint ent_sum = 0;
  longint ent_max = 0;
  int     n = 0;
  foreach (acc_first[l]) begin
    longint hold_buf;
    longint hold_ent;
    if (l[0] != sub[0] || acc_first[l] < t0 || acc_first[l] >= t1) continue;
    if (!rd_data_cycle.exists(l) || !sched[sub].wr_done_cycle.exists(l)) continue;
    hold_buf = rd_data_cycle[l] + 4 - acc_first[l];
    hold_ent = sched[sub].wr_done_cycle[l] - acc_first[l];
    buf_sum += hold_buf;
    ent_sum += hold_ent;
    if (hold_buf > buf_max) buf_max = hold_buf;
    if (hold_ent > ent_max) ent_max = hold_ent;
    n++;
  end
  if (n == 0) begin
    fail("no line of the measurement window was filled and written back");
    return;
  end
  $display("MEASURED line buffer hold, acceptance to read data return + 4, over %0d lines: mean %0.1f, max %0d cycles",
           n, real'(buf_sum) / real'(n), buf_max);
  $display("MEASURED tracker entry hold, acceptance to write completion, over %0d lines: mean %0.1f, max %0d cycles",
           n, real'(ent_sum) / real'(n), ent_max);
endfunction

// Scheduler as the rate measurement of the specification asks for it
task automatic rate_setup(int credits);
  set_fixed_latency(120, 120);
  foreach (sched[s]) begin
    sched[s].rd_credits = credits;
    sched[s].wr_credits = credits;
  end
  apply_reset(3);
  max_writes = 256;
  max_reads  = 256;
endtask

// ============================================================================
// DR-3: an FP add as the last op of a line while another line is ready
// ============================================================================

// Lines outnumber the four contexts, so lines wait READY while others end on
// an FP add. Rounds 2, 3, 6, 7 and so on start from lines buffered in the
// engine, the others from fills that land back to back. Every line is read
// back afterwards.
task automatic t_fadd_last_ready();
  int waited = 0;
  set_fixed_latency(150, 60);
  set_wb_delay(4000);
  for (int round = 0; round < 16; round++) begin
    int        pipe = round % 2;
    int        nlines = 6 + round % 4;
    bit        warm = (round / 2) % 2;
    bit [39:0] lines[$];
    int        nops[$];
    amo_exp    ops[$];
    for (int i = 0; i < nlines; i++) begin
      lines.push_back(fresh_line(pipe));
      nops.push_back(2 + (round + 2 * i) % 6);
    end

    // Buffered lines for the warm rounds
    if (warm) begin
      foreach (lines[i]) begin
        amo_exp e = amo_op(OP_ADD, 3, lines[i] + 40'd56, 128'd1);
        amo_send(e);
        ops.push_back(e);
      end
      foreach (ops[i]) wait_amo(ops[i]);
      ops.delete();
      wait_cycles(20);
    end

    // Op k of every line before op k+1 of any, the FP add last on each line
    for (int k = 0; k <= 7; k++) begin
      foreach (lines[i]) begin
        amo_exp e;
        if (k > nops[i]) continue;
        if (k == nops[i]) begin
          bit dbl = (i + round) % 2;
          e = amo_op(OP_FADD, dbl ? 3 : 2, lines[i] + 40'(dbl ? 16 : 20),
                     dbl ? 128'h4000_0000_0000_0000 + 128'(i) : 128'h3fc0_0000 + 128'(i));
        end else begin
          e = amo_op(4'($urandom_range(0, 8)), 3, lines[i] + 40'(8 * (k % 2)),
                     {$urandom(), $urandom(), $urandom(), $urandom()});
        end
        amo_send(e);
        ops.push_back(e);
      end
    end
    foreach (ops[i]) wait_amo(ops[i]);

    // A line whose first op answered well after its data waited for a context
    if (!warm) begin
      foreach (lines[i]) begin
        longint first = -1;
        foreach (ops[j]) begin
          if (ops[j].addr[39:6] == lines[i][39:6] && (first < 0 || ops[j].t_rsp < first))
            first = ops[j].t_rsp;
        end
        if (first > rd_data_cycle[lines[i][39:6]] + 16) waited++;
      end
    end

    // Every line read back by a read and by a SWAP of the FP field
    foreach (lines[i]) begin
      axi_read(rd_line(lines[i]));
      amo_send(amo_op(OP_SWAP, 3, lines[i] + 40'd16, 128'd0));
    end
    wait_idle();
    wait_cycles($urandom_range(0, 30));
  end
  $display("lines that waited for a context behind lines ending on an FP add: %0d", waited);
  if (waited < 8) fail($sformatf("only %0d lines waited for a context", waited));
  set_wb_delay(0);
  finish_test();
endtask

// ============================================================================
// DR-7, DR-8, DR-15: RMW rate at a fixed 120-cycle read latency
// ============================================================================

// One request per line to distinct lines of pipeline 0
//   0  one partial write of one byte
//   1  one narrow partial write of 1 to 8 bytes at a random offset
//   2  narrow partial writes and integer atomics, alternating
//   3  one FP add
task automatic t_rmw_rate(int stream, int credits);
  string  names[4] = '{"one-byte partial writes", "narrow partial writes",
                       "narrow partial writes and atomics", "one FP64 add per line"};
  longint t_start;
  longint t_end;
  real    rate;
  int     n = n_ops;
  rate_setup(credits);
  acc_first.delete();
  t_start = cycle;
  for (int i = 0; i < n; i++) begin
    bit [39:0] l = 40'h11_0000_0000 + 40'(128 * i);
    int        size = (stream == 0) ? 0 : $urandom_range(0, 3);
    bit [39:0] a = l + 40'($urandom_range(0, 64 / (1 << size) - 1) * (1 << size));
    if (stream == 3) amo_send(amo_op(OP_FADD, 3, l + 40'd8, 128'h3ff8_0000_0000_0000));
    else if (stream == 2 && i % 2) amo_send(amo_op(OP_ADD, 3, l + 40'd8, 128'd3));
    else axi_write(wr_bytes(a, size, gen.rand_line()));
    while (aw_q.size() > 4 || amo_q.size() > 4) @(cycle_done);
  end
  while (aw_q.size() > 0 || amo_q.size() > 0) @(cycle_done);
  t_end = cycle;
  wait_idle();
  rate = wb_rate(0, t_start + (t_end - t_start) / 4, t_start + 3 * (t_end - t_start) / 4);
  $display("MEASURED %0d lines offered in %0d cycles, %0d read and %0d write credits", n,
           t_end - t_start, credits, credits);
  print_holds(t_start + (t_end - t_start) / 4, t_start + 3 * (t_end - t_start) / 4, 0);
  measured($sformatf("RMW lines per cycle on pipeline 0, %s, R = W = 120", names[stream]), rate,
           "lines/cycle", ">= 0.5", rate >= 0.5);
  finish_test();
endtask

// ============================================================================
// DR-9: lone reads and RMW lines mixed on one pipeline
// ============================================================================

// Two lone reads for every partial write, to distinct lines. If lone reads
// held line buffers, 64 buffers at R + 5 cycles each would carry at most
// 64 / 125 = 0.512 lines per cycle of reads and writes together.
task automatic t_mixed_read_rmw();
  longint t_start;
  longint t_end;
  longint t0;
  longint t1;
  int     n = n_ops;
  int     n_rd = 0;
  int     n_wr = 0;
  real    rd_rate;
  real    wr_rate;
  rate_setup(128);
  t_start = cycle;
  for (int i = 0; i < n; i++) begin
    bit [39:0] l = 40'h12_0000_0000 + 40'(128 * i);
    if (i % 3 == 2) axi_write(wr_bytes(l + 40'd24, 2, gen.rand_line()));
    else axi_read(rd_line(l));
    while (aw_q.size() > 4 || ar_q.size() > 4) @(cycle_done);
  end
  while (aw_q.size() > 0 || ar_q.size() > 0) @(cycle_done);
  t_end = cycle;
  wait_idle();
  t0 = t_start + (t_end - t_start) / 4;
  t1 = t_start + 3 * (t_end - t_start) / 4;
  foreach (rd_cmd_cycle[l]) if (l[0] == 0 && rd_cmd_cycle[l] >= t0 && rd_cmd_cycle[l] < t1) begin
    if (wr_cmd_count.exists(l)) n_wr++;
    else n_rd++;
  end
  rd_rate = real'(n_rd) / real'(t1 - t0);
  wr_rate = real'(n_wr) / real'(t1 - t0);
  $display("MEASURED mixed stream on pipeline 0: lone reads %0.3f, RMW lines %0.3f lines/cycle", rd_rate,
           wr_rate);
  measured("lone reads and RMW lines per cycle on pipeline 0, 2:1 mix, R = W = 120",
           rd_rate + wr_rate, "lines/cycle", "> 0.512, what buffers held by reads would allow",
           rd_rate + wr_rate > 0.512);
  finish_test();
endtask

// ============================================================================
// DR-10: a hit atomic while other lines replay in the same pipeline
// ============================================================================

// Up to three hot lines replay long folded queues in pipeline 0 while probes
// hit a buffered line there. Each probe is checked against the worst-case
// bound with c the hot lines whose ops overlap it, and s = 1 because
// pipeline 1 and the DECERR path stay idle.
task automatic t_hit_while_hot();
  int worst_margin = -1000;
  int n_probes = 0;
  set_fixed_latency(500, 60);
  set_wb_delay(20000);
  for (int variant = 0; variant < 6; variant++) begin
    int        nhot = variant % 3 + 1;
    bit        hot_fp = variant / 3;
    bit [39:0] probe_line = fresh_line(0);
    bit [39:0] hot[$];
    amo_exp    all[$];
    amo_exp    probes[$];
    amo_exp    e;
    longint    t_data;

    // Probe line buffered and idle
    e = amo_op(OP_ADD, 3, probe_line, 128'd1);
    amo_send(e);
    wait_amo(e);

    // Deep queues on the hot lines behind their fills
    for (int h = 0; h < nhot; h++) hot.push_back(fresh_line(0));
    for (int k = 0; k < 390 / nhot; k++) begin
      foreach (hot[h]) begin
        bit fp = hot_fp && k % 5 == 4;
        e = amo_op(fp ? OP_FADD : OP_ADD, 3, hot[h] + 40'(8 * (k % 4)),
                   fp ? 128'h3ff0_0000_0000_0000 : 128'(k));
        amo_send(e);
        all.push_back(e);
      end
    end
    while (!amo_idle()) @(cycle_done);
    foreach (hot[h]) while (!rd_data_cycle.exists(hot[h][39:6])) @(cycle_done);
    t_data = cycle;

    // Probes spaced so that each is the head of its line's queue
    for (int i = 0; i < 40; i++) begin
      int op = $urandom_range(0, 10);
      e = amo_op(4'(op), op == OP_FADD ? 3 : 3'($urandom_range(2, 4)),
                 probe_line + 40'(16 * $urandom_range(0, 3)),
                 op == OP_FADD ? 128'h3ff0_0000_0000_0000 : 128'(i));
      amo_send(e);
      wait_amo(e);
      probes.push_back(e);
      wait_cycles($urandom_range(0, 3));
    end
    foreach (all[i]) wait_amo(all[i]);

    foreach (probes[i]) begin
      amo_exp p = probes[i];
      bit     busy[bit [33:0]];
      int     c;
      int     s = 1;
      longint bound;
      foreach (all[j]) begin
        if (all[j].t_acc <= p.t_rsp && all[j].t_rsp >= p.t_acc) busy[all[j].addr[39:6]] = 1;
      end
      c = busy.size();
      if (c > 3) c = 3;
      bound = amo_bound(p.t_acc, c, 1, s, 0, p.op == OP_FADD);
      if (int'(p.t_rsp - bound) > worst_margin) worst_margin = int'(p.t_rsp - bound);
      if (c > 0) n_probes++;
      if (p.t_rsp > bound)
        fail($sformatf("hit tag %h op %0d with %0d lines replaying%s: handshake %0d, accepted %0d, response %0d, bound %0d",
                       p.tag, p.op, c, hot_fp ? " (FP adds among them)" : "", p.t_req, p.t_acc,
                       p.t_rsp, bound));
      if (verbose)
        $display("probe op %0d c %0d: handshake %0d accepted %0d response %0d bound %0d", p.op, c,
                 p.t_req, p.t_acc, p.t_rsp, bound);
    end
    $display("MEASURED %0d hot lines replaying%s from %0d: probe latency from handshake worst %0d cycles",
             nhot, hot_fp ? " with FP adds" : "", t_data, worst_probe(probes));
  end
  if (n_probes < 120) fail($sformatf("only %0d probes overlapped a replaying line", n_probes));
  measured("hit atomic with lines replaying, worst margin over the bound of section 12.2",
           real'(worst_margin), "cycles late", "<= 0", worst_margin <= 0);
  set_wb_delay(0);
  finish_test();
endtask

function automatic int worst_probe(amo_exp probes[$]);
  int w = 0;
  foreach (probes[i]) if (int'(probes[i].t_rsp - probes[i].t_req) > w) w = int'(probes[i].t_rsp - probes[i].t_req);
  return w;
endfunction

// ============================================================================
// DR-11: 64 requesters folding on one word beside unrelated traffic
// ============================================================================

// The stop flag of the third line's traffic is static. Verilator copies an
// automatic variable that a join_none process only reads.
bit fold_busy_done = 0;

// Phase 0: one other hot line replays in the same pipeline (c = 1, s = 1).
// Phase 1: that hot line, partial writes and reads of a third line of the
// pipeline, and a hot line replaying in the other pipeline (c = 2, s = 2).
task automatic t_fold_busy();
  int worst_spec = -1000;
  int worst_k8 = -1000;
  set_fixed_latency(600, 60);
  set_wb_delay(20000);
  for (int phase = 0; phase < 2; phase++) begin
    bit [39:0] target = fresh_line(0);
    bit [39:0] other = fresh_line(0);
    bit [39:0] third = fresh_line(0);
    bit [39:0] far = fresh_line(1);
    amo_exp    fold[$];
    amo_exp    rest[$];
    amo_exp    order[$];
    amo_exp    e;
    longint    d;
    int        c = phase ? 2 : 1;
    int        s = phase ? 2 : 1;
    fold_busy_done = 0;

    // The other line's read goes first, then the 64 adds, then its queue
    e = amo_op(OP_ADD, 3, other, 128'd5);
    amo_send(e);
    rest.push_back(e);
    if (phase) begin
      e = amo_op(OP_ADD, 3, far, 128'd5);
      amo_send(e);
      rest.push_back(e);
    end
    for (int k = 0; k < 64; k++) begin
      e = amo_op(OP_ADD, 3, target + 40'd24, 128'(k + 1));
      amo_send(e);
      fold.push_back(e);
    end
    for (int k = 0; k < 200; k++) begin
      e = amo_op(OP_ADD, 3, other + 40'(8 * (k % 8)), 128'(k));
      amo_send(e);
      rest.push_back(e);
      if (phase) begin
        e = amo_op(k % 3 ? OP_XOR : OP_ADD, 3, far + 40'(8 * (k % 8)), 128'(k));
        amo_send(e);
        rest.push_back(e);
      end
    end
    if (phase) begin
      axi_write(wr_bytes(third + 40'd4, 2, gen.rand_line()));
      while (!rd_data_cycle.exists(target[39:6])) @(cycle_done);
      fork
        begin
          // Writes and reads of the third line during the replay
          for (int i = 0; i < 60 && !fold_busy_done; i++) begin
            if (i % 3) axi_write(wr_bytes(third + 40'(8 * (i % 8)), 3, gen.rand_line()));
            else axi_read(rd_line(third));
            wait_cycles(1);
          end
        end
      join_none
    end
    foreach (fold[k]) wait_amo(fold[k]);
    fold_busy_done = 1;
    foreach (rest[k]) wait_amo(rest[k]);
    wait_idle();

    d = rd_data_cycle[target[39:6]];
    order = fold;
    order.sort(x) with (x.t_acc);
    foreach (order[k]) begin
      longint bound = amo_bound(d + 4, c, k + 1, s, 0, 0);
      int     late_spec = int'(order[k].t_rsp - bound);
      int     late_k8 = int'(order[k].t_rsp - (d + k + 1 + 8));
      if (order[k].t_acc > d) fail($sformatf("add %0d accepted at %0d, after the data at %0d", k + 1, order[k].t_acc, d));
      if (late_spec > worst_spec) worst_spec = late_spec;
      if (late_k8 > worst_k8) worst_k8 = late_k8;
      if (late_spec > 0)
        fail($sformatf("phase %0d: add %0d of 64 answered at %0d, bound d + 4 + ... = %0d (d %0d, c %0d, s %0d)",
                       phase, k + 1, order[k].t_rsp, bound, d, c, s));
    end
    $display("MEASURED phase %0d (c %0d, s %0d): data at %0d, add 1 at %0d, add 64 at %0d", phase, c, s, d,
             order[0].t_rsp, order[63].t_rsp);
  end
  $display("MEASURED folding beside other traffic, worst margin over k+8 (the idle-engine figure): %0d cycles",
           worst_k8);
  measured("folding beside other traffic, worst margin over the bound of section 12.2",
           real'(worst_spec), "cycles late", "<= 0", worst_spec <= 0);
  set_wb_delay(0);
  finish_test();
endtask
