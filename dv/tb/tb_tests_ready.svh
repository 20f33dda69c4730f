// ============================================================================
// tb_tests_ready.svh : READY lines of several classes at the top level
// ============================================================================

// ============================================================================
// Requesters, classes and figures
// ============================================================================

localparam int READY_GROUPS = 5;
localparam int READY_NO_CLASS = 4;
localparam int READY_VICTIM_FIRST = 96;
localparam int READY_VICTIM_CLASS = 2;
localparam int READY_CLASS_A = 1;
localparam int READY_CLASS_B = 3;
localparam int READY_FIRST_A = 8;
localparam int READY_FIRST_B = 40;
localparam int READY_AGGR_LINES = 24;
localparam int READY_VICTIM_TARGET = 16;
localparam int READY_WB_DELAY = 400;

// Age at which the watchdog of these tests stops a run, far above every
// bound the tests work out
localparam int READY_AGE_LIMIT = 4000;

// ============================================================================
// Records of the run
// ============================================================================

// Flags and lists read by join_none processes are static, because the
// coverage build copies an automatic variable that such a process only reads
amo_exp    ready_ops[$];
longint    ready_sent_at[$];
int        ready_age_from = 0;
int        ready_op_group[$];
axi_burst  ready_bursts[$];
longint    ready_fills[bit [33:0]][$];
bit        ready_watch_on = 0;
bit        ready_stop = 0;
int        ready_running = 0;
int        ready_age_worst = 0;

// Victims of the first test
int        ready_victims = 0;
bit [39:0] ready_victim_line[16][2];
int        ready_victim_wr_seen[16][2];
longint    ready_victim_wr_cycles[$];
int        ready_victim_wr_index[$];

// Busy lines of each group on each pipeline, one row per pipeline and
// group from ready_busy_t0
int        ready_busy[];
longint    ready_busy_t0 = 0;
int        ready_busy_len = 0;

function automatic int ready_group_of(amo_exp e);
  return e.counted ? e.adm_class : READY_NO_CLASS;
endfunction

// Read data of a line returned in the given cycle, or as soon after as the
// subchannel can return it, so that fills of many lines arrive in a burst
function automatic void ready_due(bit [39:0] line, longint at);
  sched[line[6]].due_at[line[39:6]] = at;
endfunction

function automatic void ready_keep(amo_exp e);
  amo_send(e);
  ready_ops.push_back(e);
  ready_sent_at.push_back(cycle);
endfunction

// ============================================================================
// Watchers
// ============================================================================

// Fill returns of every line, and the write commands of the victim lines
task automatic ready_watch();
  while (ready_watch_on) begin
    @(cycle_done);
    for (int s = 0; s < 2; s++) if (sched[s].o_rd_valid) ready_fills[sched[s].last_rd_line].push_back(cycle + 1);
    for (int v = 0; v < ready_victims; v++) begin
      for (int p = 0; p < 2; p++) begin
        bit [33:0] l = ready_victim_line[v][p][39:6];
        int        n = wr_cmd_count.exists(l) ? wr_cmd_count[l] : 0;
        if (n != ready_victim_wr_seen[v][p]) begin
          ready_victim_wr_seen[v][p] = n;
          ready_victim_wr_cycles.push_back(wr_cmd_cycle[l]);
          ready_victim_wr_index.push_back(2 * v + p);
        end
      end
    end
  end
endtask

// A request older than READY_AGE_LIMIT ends the run. The testbench's own
// watchdog looks for progress of the whole engine, which a starved line
// beside busy traffic never stops. An atomic of these tests is aged from
// the cycle it was queued to the upstream, so that one never presented is
// caught too.
task automatic ready_age_watch();
  while (ready_watch_on) begin
    wait_cycles(16);
    while (ready_age_from < ready_ops.size() && ready_ops[ready_age_from].t_rsp != 0) ready_age_from++;
    for (int i = ready_age_from; i < ready_ops.size(); i++) begin
      amo_exp e = ready_ops[i];
      int     age = int'(cycle - ready_sent_at[i]);
      if (e.t_rsp != 0) continue;
      if (age > ready_age_worst) ready_age_worst = age;
      if (age > READY_AGE_LIMIT) begin
        fail($sformatf("atomic of requester %0d to line %h unanswered %0d cycles after it was queued, handshake %0d, accepted %0d",
                       e.src, e.addr[39:6], age, e.t_req, e.t_acc));
        $display("watchdog: %s", model.pending_summary());
        $display("TEST FAILED");
        $finish;
      end
    end
    foreach (model.amo_out[t]) begin
      amo_exp e = model.amo_out[t];
      int     age = int'(cycle - e.t_req);
      if (age > ready_age_worst) ready_age_worst = age;
      if (age > READY_AGE_LIMIT) begin
        fail($sformatf("atomic tag %h requester %0d pipe %0d line %h unanswered %0d cycles after its handshake, accepted %0d",
                       e.tag, e.src, e.pipe, e.addr[39:6], age, e.t_acc));
        $display("watchdog: %s", model.pending_summary());
        $display("TEST FAILED");
        $finish;
      end
    end
    foreach (model.b_out[i]) begin
      axi_burst b = model.b_out[i];
      if (b.t_addr > 0 && cycle - b.t_addr > READY_AGE_LIMIT) begin
        fail($sformatf("AXI write ID %0d to %h without B %0d cycles after its address", b.id, b.addr,
                       cycle - b.t_addr));
        $display("TEST FAILED");
        $finish;
      end
    end
    foreach (model.r_out[id]) begin
      axi_burst reads[$] = model.r_out[id];
      foreach (reads[i]) begin
        axi_burst b = reads[i];
        if (b.t_addr > 0 && cycle - b.t_addr > READY_AGE_LIMIT) begin
          fail($sformatf("AXI read ID %0d of %h unanswered %0d cycles after its address", id, b.addr,
                         cycle - b.t_addr));
          $display("TEST FAILED");
          $finish;
        end
      end
    end
  end
endtask

task automatic ready_watch_start();
  ready_watch_on = 1;
  fork
    ready_watch();
    ready_age_watch();
  join_none
endtask

// ============================================================================
// Busy lines and the bound of the load rule
// ============================================================================

// A line is busy from the acceptance of an op until its response. Each
// group counts the lines whose ops it sent, on each pipeline.
function automatic int ready_row(int p, int g);
  return (p * READY_GROUPS + g) * ready_busy_len;
endfunction

function automatic void ready_busy_build(longint t0, longint t1);
  amo_exp by_line[bit [33:0]][$];
  int     group_of_line[bit [33:0]];
  ready_busy_t0  = t0;
  ready_busy_len = int'(t1 - t0);
  ready_busy     = new[2 * READY_GROUPS * ready_busy_len];
  foreach (ready_busy[i]) ready_busy[i] = 0;
  foreach (ready_ops[i]) begin
    amo_exp e = ready_ops[i];
    if (e.t_acc == 0 || e.t_rsp == 0) continue;
    by_line[e.addr[39:6]].push_back(e);
    group_of_line[e.addr[39:6]] = ready_op_group[i];
  end
  foreach (by_line[l]) begin
    amo_exp order[$] = by_line[l];
    int     row = ready_row(order[0].pipe, group_of_line[l]);
    longint from;
    longint to;
    order.sort(x) with (x.t_acc);
    from = order[0].t_acc;
    to   = order[0].t_rsp;
    for (int i = 1; i <= order.size(); i++) begin
      if (i < order.size() && order[i].t_acc <= to) begin
        if (order[i].t_rsp > to) to = order[i].t_rsp;
        continue;
      end
      begin
        longint first = (from > t0) ? from : t0;
        longint last  = (to < t1) ? to : t1;
        int     slot;
        for (longint t = first; t < last; t++) begin
          slot             = row + int'(t - t0);
          ready_busy[slot] = ready_busy[slot] + 1;
        end
      end
      if (i < order.size()) begin
        from = order[i].t_acc;
        to   = order[i].t_rsp;
      end
    end
  end
endfunction

function automatic int ready_busy_most(int p, int g, longint a, longint b);
  int most = 0;
  int row = ready_row(p, g);
  for (longint t = a; t <= b; t++) begin
    int i = int'(t - ready_busy_t0);
    if (i < 0 || i >= ready_busy_len) continue;
    if (ready_busy[row+i] > most) most = ready_busy[row+i];
  end
  return most;
endfunction

// The line of an op is available to a context from start, the later of its
// acceptance and 4 cycles after the last fill of its line before the
// response (Interface Specification, section 12.2, T of a line absent,
// with a read outstanding or with its write-back decided)
function automatic longint ready_start(amo_exp e);
  bit [33:0] l = e.addr[39:6];
  longint    start = e.t_acc;
  longint    fills[$];
  if (ready_fills.exists(l)) fills = ready_fills[l];
  foreach (fills[i]) if (fills[i] <= e.t_rsp && fills[i] + 4 > start) start = fills[i] + 4;
  return start;
endfunction

// Position of an op in its line's queue when the line becomes available
function automatic int ready_position(int index, longint start);
  amo_exp e = ready_ops[index];
  int     k = 1;
  foreach (ready_ops[j])
    if (j != index && ready_ops[j].addr[39:6] == e.addr[39:6] && ready_ops[j].t_acc != 0 &&
        ready_ops[j].t_acc < e.t_acc && ready_ops[j].t_rsp >= start)
      k++;
  return k;
endfunction

// Bound of an atomic under a load that takes READY lines by group, which
// the engine does not do yet. It loads them in entry order, and the check
// is kept as the bound that the victims would be owed. Its line L of group g is
// loaded once the READY lines of g ahead of it are loaded and, for each of
// those turns and its own, at most one line of each other group. With n the
// busy lines of g beside L and N_h those of another group h, at most
// W = n + sum over h of min(N_h, n + 1) lines are loaded ahead of L. The
// counts are the most seen on the pipeline while the op is outstanding, and
// a busy line is counted whether it waits READY, sits in a context or waits
// for its fill. With unseen set, the lines of no class are not tracked and
// count n + 1. Each group of four lines loaded ahead, the lines in the
// contexts taken as the first, adds at most Y * max(4s, 6) + 8 cycles
// (Interface Specification, section 17.7), so L is loaded within
// ceil((W + 1) / 4) such periods of start. With YIELD_OPS Y an op k-th in
// the queue of its line needs ceil(k / Y) turns of the line, each after a
// wait of the same length, and then responds within the terms of section
// 12.2 with c = 3, as op ((k - 1) mod Y) + 1 of its turn behind dependent
// FP adds.
function automatic longint ready_bound(int index, int yield_ops, int s, bit unseen,
                                       output int lines_ahead, output int position);
  amo_exp e = ready_ops[index];
  int     g = ready_op_group[index];
  int     y = (yield_ops == 0) ? 1 : yield_ops;
  int     own = ready_busy_most(e.pipe, g, e.t_acc, e.t_rsp);
  int     n = (own > 0) ? own - 1 : 0;
  int     w = n;
  int     turns;
  int     period;
  longint start = ready_start(e);
  for (int h = 0; h < READY_GROUPS; h++) begin
    int other;
    if (h == g) continue;
    other = (unseen && h == READY_NO_CLASS) ? n + 1 : ready_busy_most(e.pipe, h, e.t_acc, e.t_rsp);
    w += (other < n + 1) ? other : n + 1;
  end
  position    = ready_position(index, start);
  lines_ahead = w;
  turns       = (position + y - 1) / y;
  period      = ((w + 1 + 3) / 4) * (y * (4 * s > 6 ? 4 * s : 6) + 8);
  return amo_bound(start + longint'(turns) * period, 3, (position - 1) % y + 1, s, 1, e.op == OP_FADD);
endfunction

// ============================================================================
// Two aggressor classes missing at their LINES limits
// ============================================================================

// One integer atomic of victim v, to its two lines in turn, so that no
// victim line goes WB_DELAY cycles without a request
function automatic amo_exp ready_victim_op(int v, int k);
  int         size = $urandom_range(2, 4);
  bit  [39:0] line = ready_victim_line[v][k%2];
  bit  [39:0] addr = line + 40'($urandom_range(0, 64 / (1 << size) - 1) * (1 << size));
  bit  [ 3:0] op = 4'($urandom_range(int'(OP_SWAP), int'(OP_CAS)));
  amo_exp     e = amo_op(op, 3'(size), addr, {$urandom(), $urandom(), $urandom(), $urandom()},
                         {$urandom(), $urandom(), $urandom(), $urandom()});
  e.src = 8'(READY_VICTIM_FIRST + v);
  return e;
endfunction

amo_exp ready_victim_list[$];

task automatic ready_victim_loop(int v, int gap_min, int gap_max);
  int k = $urandom_range(0, 1);
  while (!ready_stop) begin
    amo_exp e = ready_victim_op(v, k);
    k++;
    ready_keep(e);
    ready_op_group.push_back(READY_VICTIM_CLASS);
    ready_victim_list.push_back(e);
    wait_amo(e);
    wait_cycles($urandom_range(gap_min, gap_max));
  end
  ready_running--;
endtask

// The upstream always holds depth requests of the class not yet presented,
// ready_aggr_ops ADDs to each fresh line of pipeline 0, from one of two
// requesters. The reads of the lines sent in one period all return 130
// cycles after its end, so that the fills of both classes come back in one
// burst. With one op a line the four contexts keep up with a fill a cycle
// and few lines wait READY, so the default is two.
int ready_fill_period = 256;
int ready_aggr_ops = 2;

task automatic ready_miss_loop(int first, int cls, int depth);
  int k = 0;
  ready_running++;
  while (!ready_stop) begin
    int queued = 0;
    foreach (amo_q[i]) if (int'(amo_q[i].src) == first || int'(amo_q[i].src) == first + 1) queued++;
    while (queued < depth) begin
      bit [39:0] line = fresh_line(0);
      if (ready_fill_period > 0) ready_due(line, (cycle / ready_fill_period + 1) * ready_fill_period + 130);
      for (int j = 0; j < ready_aggr_ops; j++) begin
        amo_exp e = amo_op(OP_ADD, 3, line + 40'(8 * (j % 8)), 128'd1);
        e.src = 8'(first + k % 2);
        ready_keep(e);
        ready_op_group.push_back(cls);
        queued++;
      end
      k++;
    end
    @(cycle_done);
  end
  ready_running--;
endtask

// Lines of pipeline 0 of one class in cycle t between acceptance and the
// write-back decision, taken as 5 cycles ahead of the write command. With
// write credits held this is the number of tracker entries the class holds.
function automatic int ready_lines_held(int cls, longint t);
  bit held[bit [33:0]];
  foreach (ready_ops[i]) begin
    amo_exp    e = ready_ops[i];
    bit [33:0] l = e.addr[39:6];
    if (ready_op_group[i] != cls || e.pipe != 0 || e.t_acc == 0 || e.t_acc > t) continue;
    if (wr_cmd_cycle.exists(l) && wr_cmd_cycle[l] <= t + 5) continue;
    held[l] = 1;
  end
  return held.size();
endfunction

// Victims of class 2, one atomic at a time each with gaps of 16 to 48
// cycles, to their own lines of both pipelines, buffered and dirty after a
// first add. Classes 1 and 3 miss on fresh lines of pipeline 0 with LINES
// 24 each. The victims' LINES equals their number of lines per pipeline,
// 6 unless +VICTIMS is given, which brings the sum to 54 and leaves at
// least 10 buffers free. With +HOT each aggressor class also keeps that
// many hot lines of pipeline 0 at 4 ops outstanding, and +YIELD sets
// YIELD_OPS. Each victim atomic is timed from its first cycle on
// amo_req_valid to its response, against 16 cycles or +TARGET.
task automatic t_ready_two_aggr();
  amo_exp warm[$];
  int     n_per_victim = 32;
  int     gap_min = 16;
  int     gap_max = 48;
  int     depth = 8;
  int     worst = 0;
  int     worst_pipe[2] = '{0, 0};
  int     over = 0;
  int     n_measured = 0;
  int     n_early = 0;
  int     most_held[2] = '{0, 0};
  int     bound_margin = -100000;
  int     n_bound_late = 0;
  int     hot = 0;
  int     yield_ops = 64;
  int     target = READY_VICTIM_TARGET;
  longint sum = 0;
  longint t_warm;
  longint t_window;
  longint t_end;
  amo_exp order[$];

  ready_victims = 6;
  void'($value$plusargs("VICTIMS=%d", ready_victims));
  void'($value$plusargs("VICTIM_OPS=%d", n_per_victim));
  void'($value$plusargs("AGGR_DEPTH=%d", depth));
  void'($value$plusargs("FILL_PERIOD=%d", ready_fill_period));
  void'($value$plusargs("AGGR_OPS=%d", ready_aggr_ops));
  void'($value$plusargs("HOT=%d", hot));
  void'($value$plusargs("YIELD=%d", yield_ops));
  void'($value$plusargs("TARGET=%d", target));
  if (hot > 2) hot = 2;
  if (ready_victims < 1 || ready_victims > 16) ready_victims = 6;
  foreach (sched[s]) begin
    sched[s].rd_credits = 64;
    sched[s].wr_credits = 64;
  end
  apply_reset(3);
  set_fixed_latency(120, 60);
  set_wb_delay(READY_WB_DELAY);
  amo_follow_admit = 1;
  rsp_ready_pct    = 100;
  valid_pct        = 100;

  // Classes, limits and ENABLE before the first request
  for (int v = 0; v < ready_victims; v++) admit_class(READY_VICTIM_FIRST + v, READY_VICTIM_CLASS);
  for (int s = 0; s < 4; s++) begin
    admit_class(READY_FIRST_A + s, READY_CLASS_A);
    admit_class(READY_FIRST_B + s, READY_CLASS_B);
  end
  admit_limit(READY_CLASS_A, ADMIT_LIMIT_MAX, ADMIT_LIMIT_MAX, READY_AGGR_LINES);
  admit_limit(READY_CLASS_B, ADMIT_LIMIT_MAX, ADMIT_LIMIT_MAX, READY_AGGR_LINES);
  admit_limit(READY_VICTIM_CLASS, ADMIT_LIMIT_MAX, ADMIT_LIMIT_MAX, ready_victims);
  admit_ctrl(1, yield_ops);
  ready_watch_start();

  // Victim lines, idle and dirty in their buffers
  for (int v = 0; v < ready_victims; v++) begin
    for (int p = 0; p < 2; p++) begin
      amo_exp e;
      ready_victim_line[v][p] = fresh_line(p);
      e = amo_op(OP_ADD, 3, ready_victim_line[v][p] + 40'(8 * $urandom_range(0, 7)), 128'd1);
      e.src = 8'(READY_VICTIM_FIRST + v);
      amo_send(e);
      warm.push_back(e);
    end
  end
  foreach (warm[i]) wait_amo(warm[i]);
  wait_cycles(20);
  for (int v = 0; v < ready_victims; v++)
    for (int p = 0; p < 2; p++) begin
      bit [33:0] l = ready_victim_line[v][p][39:6];
      ready_victim_wr_seen[v][p] = wr_cmd_count.exists(l) ? wr_cmd_count[l] : 0;
    end
  ready_victim_wr_cycles.delete();
  ready_victim_wr_index.delete();

  // Victims, then both aggressors in their steady state
  t_warm     = cycle;
  ready_stop = 0;
  for (int v = 0; v < ready_victims; v++) begin
    automatic int vv = v;
    ready_running++;
    fork
      ready_victim_loop(vv, gap_min, gap_max);
    join_none
  end
  fork
    ready_miss_loop(READY_FIRST_A, READY_CLASS_A, depth);
    ready_miss_loop(READY_FIRST_B, READY_CLASS_B, depth);
  join_none
  for (int h = 0; h < hot; h++) begin
    automatic bit [39:0] line_a = fresh_line(0);
    automatic bit [39:0] line_b = fresh_line(0);
    automatic int        hh = h;
    fork
      ready_hot_loop(line_a, READY_FIRST_A + 2 + hh, READY_CLASS_A, 4);
      ready_hot_loop(line_b, READY_FIRST_B + 2 + hh, READY_CLASS_B, 4);
    join_none
  end
  wait_cycles(800);

  // Measurement window
  t_window = cycle + 1;
  begin
    int n;
    do begin
      @(cycle_done);
      n = 0;
      foreach (ready_victim_list[i]) if (ready_victim_list[i].t_shown >= t_window) n++;
    end while (n < ready_victims * n_per_victim);
  end
  ready_stop = 1;
  while (ready_running > 0) @(cycle_done);
  t_end = cycle;
  wait_idle();

  // Latency from presentation to the response
  foreach (ready_victim_list[i]) begin
    amo_exp e = ready_victim_list[i];
    int     lat = int'(e.t_rsp - e.t_shown);
    if (e.t_shown < t_window) continue;
    n_measured++;
    sum += lat;
    order.push_back(e);
    if (lat > worst) worst = lat;
    if (lat > worst_pipe[e.pipe]) worst_pipe[e.pipe] = lat;
    if (lat > target) over++;
  end
  order.sort(x) with (x.t_rsp - x.t_shown);
  order.reverse();
  for (int i = 0; i < 4 && i < order.size(); i++)
    $display("MEASURED slow victim tag %h requester %0d pipe %0d line %h: presented %0d, handshake %0d, accepted %0d, response %0d",
             order[i].tag, order[i].src, order[i].pipe, order[i].addr[39:6], order[i].t_shown,
             order[i].t_req, order[i].t_acc, order[i].t_rsp);

  // Victims against the bound of the load rule. A victim line never has
  // more than one op queued and a missing aggressor line has
  // ready_aggr_ops, so without hot lines no turn issues more than that many
  // ops, which then stands for Y in the bound.
  ready_busy_build(t_warm, cycle + 1);
  foreach (ready_ops[i]) begin
    int     ahead;
    int     position;
    longint bound;
    if (ready_op_group[i] != READY_VICTIM_CLASS || ready_ops[i].t_shown < t_window) continue;
    bound = ready_bound(i, hot > 0 ? yield_ops : ready_aggr_ops, 2, 0, ahead, position);
    if (int'(ready_ops[i].t_rsp - bound) > bound_margin) bound_margin = int'(ready_ops[i].t_rsp - bound);
    if (ready_ops[i].t_rsp > bound) begin
      n_bound_late++;
      if (n_bound_late <= 5)
        fail($sformatf("victim tag %h pipe %0d line %h: accepted %0d, %0d lines ahead, response %0d, bound of the load rule %0d",
                       ready_ops[i].tag, ready_ops[i].pipe, ready_ops[i].addr[39:6], ready_ops[i].t_acc, ahead,
                       ready_ops[i].t_rsp, bound));
    end
  end
  $display("MEASURED victims against the bound of the load rule: worst %0d cycles %s, %0d late",
           bound_margin < 0 ? -bound_margin : bound_margin, bound_margin <= 0 ? "inside" : "late", n_bound_late);

  // Both aggressors at their limits in the window
  for (longint t = t_window; t < t_end; t += 4) begin
    int a = ready_lines_held(READY_CLASS_A, t);
    int b = ready_lines_held(READY_CLASS_B, t);
    if (a > most_held[0]) most_held[0] = a;
    if (b > most_held[1]) most_held[1] = b;
  end
  $display("MEASURED aggressor lines of pipe 0 between acceptance and write command, most in the window: class %0d %0d, class %0d %0d",
           READY_CLASS_A, most_held[0], READY_CLASS_B, most_held[1]);
  if (depth > 0 && (most_held[0] < READY_AGGR_LINES - 2 || most_held[1] < READY_AGGR_LINES - 2))
    fail($sformatf("an aggressor class stayed below its LINES limit of %0d: at most %0d and %0d lines held",
                   READY_AGGR_LINES, most_held[0], most_held[1]));

  // Write-backs of victim lines, early when the line had a request within
  // WB_DELAY cycles
  foreach (ready_victim_wr_cycles[i]) begin
    int     v = ready_victim_wr_index[i] / 2;
    int     p = ready_victim_wr_index[i] % 2;
    longint last = t_warm;
    foreach (ready_victim_list[j])
      if (ready_victim_list[j].addr[39:6] == ready_victim_line[v][p][39:6] &&
          ready_victim_list[j].t_acc <= ready_victim_wr_cycles[i] && ready_victim_list[j].t_acc > last)
        last = ready_victim_list[j].t_acc;
    if (ready_victim_wr_cycles[i] - last < READY_WB_DELAY) begin
      n_early++;
      fail($sformatf("victim line %h of requester %0d written back early in cycle %0d, %0d cycles after its last request",
                     ready_victim_line[v][p], READY_VICTIM_FIRST + v, ready_victim_wr_cycles[i],
                     ready_victim_wr_cycles[i] - last));
    end
  end
  ready_watch_on = 0;

  $display("MEASURED two aggressor classes at LINES %0d on pipe 0, %0d hot lines each, YIELD_OPS %0d: %0d victim atomics of %0d victims from cycle %0d over %0d cycles, mean %0.2f, worst %0d (pipe 0 %0d, pipe 1 %0d), %0d above %0d cycles",
           READY_AGGR_LINES, hot, yield_ops, n_measured, ready_victims, t_window, t_end - t_window,
           real'(sum) / real'(n_measured), worst, worst_pipe[0], worst_pipe[1], over, target);
  $display("MEASURED victim lines written back in the window: %0d, early %0d", ready_victim_wr_cycles.size(),
           n_early);
  $display("figure: worst victim latency from presentation, two aggressor classes at LINES %0d: %0d cycles",
           READY_AGGR_LINES, worst);
  $display("figure: victim lines written back early, two aggressor classes at LINES %0d: %0d", READY_AGGR_LINES,
           n_early);
  measured("victim atomic latency from presentation, two aggressor classes missing at LINES 24", real'(worst),
           "cycles", $sformatf("<= %0d", target), worst <= target);
  set_wb_delay(0);
  finish_test();
endtask

// ============================================================================
// Two classes with many READY lines on one pipeline
// ============================================================================

// Each class keeps hot lines of pipeline 0 at depth ops outstanding
task automatic ready_hot_loop(bit [39:0] line, int src, int cls, int depth);
  amo_exp mine[$];
  ready_running++;
  while (!ready_stop) begin
    int open = 0;
    foreach (mine[i]) if (mine[i].t_rsp == 0) open++;
    if (open < depth) begin
      amo_exp e = amo_op(OP_ADD, 3, line + 40'(8 * $urandom_range(0, 7)), 128'd1);
      e.src = 8'(src);
      ready_keep(e);
      ready_op_group.push_back(cls);
      mine.push_back(e);
    end
    @(cycle_done);
  end
  ready_running--;
endtask

// A burst of misses of one class on fresh lines of pipeline 0, their fills
// due in cycle due
function automatic void ready_burst(int src, int cls, int n, longint due);
  for (int i = 0; i < n; i++) begin
    bit [39:0] line = fresh_line(0);
    amo_exp    e = amo_op(OP_ADD, 3, line + 40'(8 * $urandom_range(0, 7)), 128'd1);
    ready_due(line, due);
    e.src = 8'(src + i % 2);
    ready_keep(e);
    ready_op_group.push_back(cls);
  end
endfunction

// Class 1 sends bursts of 16 misses and class 3 bursts of 6, a few cycles
// later, every 300 cycles, and each class keeps two hot lines at 4 ops
// outstanding, all on pipeline 0 with YIELD_OPS 1. The fills of both
// bursts return together, those of class 1 first, find the contexts busy
// and wait READY.
// Every op is checked against ready_bound from its acceptance.
task automatic t_ready_class_fair();
  bit [39:0] hot[4];
  int        bursts = 8;
  int        burst_a = 16;
  int        burst_b = 6;
  int        yield_ops = 1;
  int        s = 2;
  int        worst_margin[2] = '{-100000, -100000};
  int        worst_lat[2] = '{0, 0};
  int        worst_ready[2] = '{0, 0};
  int        most_gap[2] = '{0, 0};
  int        most_bound[2] = '{0, 0};
  int        n_class[2] = '{0, 0};
  int        n_late = 0;
  int        most_ahead = 0;
  int        most_position = 0;
  longint    t0;
  longint    t1;

  void'($value$plusargs("BURSTS=%d", bursts));
  void'($value$plusargs("BURST_A=%d", burst_a));
  void'($value$plusargs("BURST_B=%d", burst_b));
  void'($value$plusargs("YIELD=%d", yield_ops));
  foreach (sched[i]) begin
    sched[i].rd_credits = 64;
    sched[i].wr_credits = 64;
  end
  apply_reset(3);
  set_fixed_latency(120, 60);
  set_wb_delay(100);
  amo_follow_admit = 1;
  rsp_ready_pct    = 100;
  valid_pct        = 100;

  for (int r = 0; r < 4; r++) begin
    admit_class(READY_FIRST_A + r, READY_CLASS_A);
    admit_class(READY_FIRST_B + r, READY_CLASS_B);
  end
  admit_limit(READY_CLASS_A, ADMIT_LIMIT_MAX, ADMIT_LIMIT_MAX, READY_AGGR_LINES);
  admit_limit(READY_CLASS_B, ADMIT_LIMIT_MAX, ADMIT_LIMIT_MAX, READY_AGGR_LINES);
  admit_ctrl(1, yield_ops);
  ready_watch_start();

  // Hot lines 0 and 1 of class 1, 2 and 3 of class 3
  t0         = cycle;
  ready_stop = 0;
  foreach (hot[h]) begin
    automatic int hh = h;
    hot[h] = fresh_line(0);
    fork
      ready_hot_loop(hot[hh], hh < 2 ? READY_FIRST_A + hh : READY_FIRST_B + hh - 2,
                     hh < 2 ? READY_CLASS_A : READY_CLASS_B, 4);
    join_none
  end
  wait_cycles(300);
  for (int b = 0; b < bursts; b++) begin
    longint due = cycle + 160;
    ready_burst(READY_FIRST_A + 2, READY_CLASS_A, burst_a, due);
    wait_cycles(4);
    ready_burst(READY_FIRST_B + 2, READY_CLASS_B, burst_b, due);
    wait_cycles(296);
  end
  ready_stop = 1;
  while (ready_running > 0) @(cycle_done);
  wait_idle();
  t1 = cycle + 1;
  ready_watch_on = 0;

  // Every op against its bound
  ready_busy_build(t0, t1);
  foreach (ready_ops[i]) begin
    amo_exp e = ready_ops[i];
    int     c = (ready_op_group[i] == READY_CLASS_A) ? 0 : 1;
    int     ahead;
    int     position;
    longint bound = ready_bound(i, yield_ops, s, 0, ahead, position);
    int     margin = int'(e.t_rsp - bound);
    int     lat = int'(e.t_rsp - e.t_acc);
    int     wait_ready = int'(e.t_rsp - ready_start(e));
    n_class[c]++;
    if (lat > worst_lat[c]) worst_lat[c] = lat;
    if (margin > worst_margin[c]) worst_margin[c] = margin;
    if (int'(bound - e.t_acc) > most_bound[c]) most_bound[c] = int'(bound - e.t_acc);
    if (position == 1 && wait_ready > worst_ready[c]) worst_ready[c] = wait_ready;
    if (ahead > most_ahead) most_ahead = ahead;
    if (position > most_position) most_position = position;
    if (e.t_rsp > bound) begin
      n_late++;
      if (n_late <= 5)
        fail($sformatf("class %0d tag %h line %h: accepted %0d, available %0d, %0d lines ahead, position %0d, response %0d, bound %0d",
                       ready_op_group[i], e.tag, e.addr[39:6], e.t_acc, ready_start(e), ahead, position,
                       e.t_rsp, bound));
    end
  end

  // Longest spell without a response of a class while it had ops accepted
  for (int c = 0; c < 2; c++) begin
    int     cls = c ? READY_CLASS_B : READY_CLASS_A;
    longint last = -1;
    longint rsp[$];
    foreach (ready_ops[i]) if (ready_op_group[i] == cls) rsp.push_back(ready_ops[i].t_rsp);
    rsp.sort();
    foreach (rsp[i]) begin
      if (last >= 0) begin
        bit open = 0;
        foreach (ready_ops[j])
          if (ready_op_group[j] == cls && ready_ops[j].t_acc <= last && ready_ops[j].t_rsp > last) open = 1;
        if (open && int'(rsp[i] - last) > most_gap[c]) most_gap[c] = int'(rsp[i] - last);
      end
      last = rsp[i];
    end
    $display("MEASURED class %0d: %0d ops, worst from acceptance %0d cycles, worst READY wait of a line head %0d cycles, longest spell without a response %0d cycles, worst against the bound %0d cycles, largest bound %0d cycles",
             cls, n_class[c], worst_lat[c], worst_ready[c], most_gap[c], worst_margin[c], most_bound[c]);
    if (n_class[c] == 0) fail($sformatf("class %0d sent no op", cls));
    if (most_gap[c] > most_bound[c])
      fail($sformatf("class %0d went %0d cycles without a response, past its largest bound %0d", cls,
                     most_gap[c], most_bound[c]));
  end
  $display("MEASURED load rule bound: most lines ahead %0d, deepest position %0d, %0d ops past the bound",
           most_ahead, most_position, n_late);
  $display("figure: worst READY wait of a line head, class %0d bursts of %0d and class %0d bursts of %0d, YIELD_OPS %0d: %0d and %0d cycles",
           READY_CLASS_A, burst_a, READY_CLASS_B, burst_b, yield_ops, worst_ready[0], worst_ready[1]);
  begin
    int m = worst_margin[0] > worst_margin[1] ? worst_margin[0] : worst_margin[1];
    $display("figure: worst response against the load rule bound, YIELD_OPS %0d: %0d cycles %s", yield_ops,
             m < 0 ? -m : m, m <= 0 ? "inside" : "late");
  end
  if (worst_ready[0] < 32 && worst_ready[1] < 32) fail("no line waited READY for a context");
  set_wb_delay(64);
  finish_test();
endtask

// ============================================================================
// AXI lines of no class beside class 0 atomics, limits disabled
// ============================================================================

// A partial write of one beat to an AXI line, its strobes a random subset
// of the lanes of its size
function automatic axi_burst ready_axi_pwrite(bit [39:0] line);
  int       size = $urandom_range(0, 5);
  bit [39:0] addr = line + 40'($urandom_range(0, 64 / (1 << size) - 1) * (1 << size));
  axi_burst b = gen.write_burst(8'($urandom_range(0, 15)), addr, 0, size, BURST_INCR);
  b.wstrb[0] = b.wstrb[0] & {$urandom(), $urandom()};
  return b;
endfunction

// ENABLE stays clear and every requester in class 0. Atomics go to four hot
// lines and 24 other lines on both pipelines, AXI partial writes and line
// reads to 24 lines of their own, with YIELD_OPS 2 so that lines wait READY
// for the contexts of the hot lines. Every atomic is checked against
// ready_bound, the lines of no class counted at their most, because the
// merge of a partial write cannot be seen at the ports. The DECERR path
// answers illegal atomics, so s is 3.
task automatic t_ready_axi_mix();
  line_pool amo_lines = new();
  line_pool axi_lines = new();
  line_pool hot_lines = new();
  int       pct_axi = 50;
  int       yield_ops = 2;
  int       issued = 0;
  int       worst_amo = 0;
  int       worst_amo_acc = 0;
  int       worst_rd = 0;
  int       worst_wr = 0;
  int       n_rd = 0;
  int       n_wr = 0;
  int       n_amo = 0;
  int       n_late = 0;
  int       worst_margin = -100000;
  longint   sum_amo = 0;
  longint   sum_axi = 0;
  longint   t0 = cycle;

  void'($value$plusargs("PCT_AXI=%d", pct_axi));
  void'($value$plusargs("YIELD=%d", yield_ops));
  admit_ctrl(0, yield_ops);
  set_backpressure(100);
  amo_lines.spread(24, 0);
  axi_lines.spread(24, 0);
  hot_lines.block(fresh_line(0), 4);
  ready_watch_start();

  while (issued < n_ops) begin
    int r = $urandom_range(0, 99);
    if (r < pct_axi / 2) begin
      if (ar_q.size() < 4) begin
        axi_burst b = gen.read_burst(8'($urandom_range(0, 15)), axi_lines.pick(), 0, 6, BURST_INCR);
        axi_read(b);
        ready_bursts.push_back(b);
        issued++;
      end
    end else if (r < pct_axi) begin
      if (aw_q.size() < 4) begin
        axi_burst b = ready_axi_pwrite(axi_lines.pick());
        axi_write(b);
        ready_bursts.push_back(b);
        issued++;
      end
    end else if (amo_q.size() < 4) begin
      amo_exp e = gen.amo($urandom_range(0, 2) == 0 ? amo_lines.pick() : hot_lines.pick());
      ready_keep(e);
      ready_op_group.push_back(0);
      issued++;
    end
    if (ar_q.size() >= 2 || aw_q.size() >= 2 || amo_q.size() >= 2) @(cycle_done);
  end
  wait_idle();
  ready_watch_on = 0;

  ready_busy_build(t0, cycle + 1);
  foreach (ready_ops[i]) begin
    amo_exp e = ready_ops[i];
    int     ahead;
    int     position;
    longint bound;
    if (e.t_rsp == 0) continue;
    if (e.t_acc != 0) begin
      bound = ready_bound(i, yield_ops, 3, 1, ahead, position);
      if (int'(e.t_rsp - bound) > worst_margin) worst_margin = int'(e.t_rsp - bound);
      if (e.t_rsp > bound) begin
        n_late++;
        if (n_late <= 5)
          fail($sformatf("tag %h pipe %0d line %h: accepted %0d, available %0d, %0d lines ahead, position %0d, response %0d, bound %0d",
                         e.tag, e.pipe, e.addr[39:6], e.t_acc, ready_start(e), ahead, position, e.t_rsp, bound));
      end
    end
    n_amo++;
    sum_amo += e.t_rsp - e.t_shown;
    if (int'(e.t_rsp - e.t_shown) > worst_amo) worst_amo = int'(e.t_rsp - e.t_shown);
    if (e.t_acc != 0 && int'(e.t_rsp - e.t_acc) > worst_amo_acc) worst_amo_acc = int'(e.t_rsp - e.t_acc);
    if (e.counted && e.adm_class != 0) fail($sformatf("tag %h admitted under class %0d with every requester in class 0", e.tag, e.adm_class));
  end
  foreach (ready_bursts[i]) begin
    axi_burst b = ready_bursts[i];
    int       lat = int'(b.t_done - b.t_addr);
    sum_axi += lat;
    if (b.is_write) begin
      n_wr++;
      if (lat > worst_wr) worst_wr = lat;
    end else begin
      n_rd++;
      if (lat > worst_rd) worst_rd = lat;
    end
  end
  $display("MEASURED AXI lines beside class 0 atomics, limits disabled, YIELD_OPS %0d: %0d atomics, mean %0.2f, worst %0d cycles from presentation and %0d from acceptance; %0d reads and %0d partial writes, mean %0.2f, worst read %0d and write %0d cycles from address to the last response",
           yield_ops, n_amo, real'(sum_amo) / real'(n_amo > 0 ? n_amo : 1), worst_amo, worst_amo_acc, n_rd,
           n_wr, real'(sum_axi) / real'(n_rd + n_wr > 0 ? n_rd + n_wr : 1), worst_rd, worst_wr);
  $display("figure: worst atomic latency from presentation beside AXI lines, limits disabled: %0d cycles", worst_amo);
  $display("figure: worst atomic response against the load rule bound beside AXI lines, YIELD_OPS %0d: %0d cycles %s, %0d late",
           yield_ops, worst_margin < 0 ? -worst_margin : worst_margin, worst_margin <= 0 ? "inside" : "late", n_late);
  $display("figure: worst AXI latency from address beside class 0 atomics, limits disabled: read %0d, write %0d cycles",
           worst_rd, worst_wr);
  if (n_rd == 0 || n_wr == 0 || n_amo == 0) fail("a kind of request was never sent");
  finish_test();
endtask

// ============================================================================
// Random classes and limits, misses and hits, folding
// ============================================================================

// REQ and CLASS limits that seldom hold a class back, and LINES from 2 to
// 48, so that the classes meet at the tracker and in the READY lines rather
// than at the port
task automatic ready_rand_limit(int c);
  int req = $urandom_range(0, 3) == 0 ? ADMIT_LIMIT_MAX : $urandom_range(8, 64);
  int cls = $urandom_range(0, 3) == 0 ? ADMIT_LIMIT_MAX : $urandom_range(16, 200);
  admit_limit(c, req, cls, $urandom_range(2, 48));
endtask

bit ready_rand_done = 0;
bit ready_rand_writer_on = 0;
int n_ready_rand_writes = 0;

// LINES of one class or YIELD_OPS written in traffic, ENABLE kept set
task automatic ready_rand_writer(int gap);
  int yields[5] = '{1, 2, 4, 16, 64};
  ready_rand_writer_on = 1;
  while (!ready_rand_done) begin
    wait_cycles($urandom_range(gap / 2, gap * 3 / 2));
    if (ready_rand_done) break;
    if ($urandom_range(0, 2) == 0) admit_ctrl(1, yields[$urandom_range(0, 4)]);
    else ready_rand_limit($urandom_range(0, 3));
    n_ready_rand_writes++;
  end
  ready_rand_writer_on = 0;
endtask

// Random class table, limits from ready_rand_limit with ENABLE set, and a
// YIELD_OPS drawn from 1, 2, 4, 16 and 64, rewritten in traffic every
// +LIMIT_GAP cycles on average, over a pool of hot lines and lines that
// miss on both pipelines, with AXI traffic. The reference model checks
// every response, and the age watchdog ends a run in which a request waits
// past READY_AGE_LIMIT cycles.
task automatic t_ready_rand();
  int       yields[5] = '{1, 2, 4, 16, 64};
  int       yield_ops;
  int       hot = 4;
  int       many = 48;
  int       pct_read = 15;
  int       pct_write = 15;
  int       gap = 400;
  int       worst[READY_GROUPS] = '{default: 0};
  int       n_group[READY_GROUPS] = '{default: 0};
  line_pool p;

  void'($value$plusargs("HOT=%d", hot));
  void'($value$plusargs("MANY=%d", many));
  void'($value$plusargs("PCT_READ=%d", pct_read));
  void'($value$plusargs("PCT_WRITE=%d", pct_write));
  void'($value$plusargs("LIMIT_GAP=%d", gap));
  yield_ops = yields[$urandom_range(0, 4)];
  void'($value$plusargs("YIELD=%d", yield_ops));
  gen.src_max        = 255;
  admit_rand_src_max = 255;
  amo_follow_admit   = 1;
  for (int i = 0; i < ADMIT_TABLE_REGS; i++) admit_rand_table(i);
  for (int c = 0; c < ADMIT_CLASSES; c++) ready_rand_limit(c);
  admit_ctrl(1, yield_ops);
  $display("MEASURED limits at the start: YIELD_OPS %0d, LINES %0d %0d %0d %0d", yield_ops,
           adm_lines_limit(rm_admit_limit[0]), adm_lines_limit(rm_admit_limit[1]),
           adm_lines_limit(rm_admit_limit[2]), adm_lines_limit(rm_admit_limit[3]));
  p = mixed_pool(hot, many);
  set_backpressure(90);
  ready_watch_start();
  ready_rand_done = 0;
  if (gap > 0)
    fork
      ready_rand_writer(gap);
    join_none

  // The random stream of run_random, with every atomic recorded
  begin
    int issued = 0;
    while (issued < n_ops) begin
      int r = $urandom_range(0, 99);
      if (r < pct_read) begin
        if (ar_q.size() < 4) begin
          axi_read(gen.burst(0, p.pick()));
          issued++;
        end
      end else if (r < pct_read + pct_write) begin
        if (aw_q.size() < 4) begin
          axi_write(gen.burst(1, p.pick()));
          issued++;
        end
      end else if (amo_q.size() < 4) begin
        amo_exp e = gen.amo(p.pick());
        ready_keep(e);
        ready_op_group.push_back(0);
        issued++;
      end
      if (ar_q.size() >= 2 || aw_q.size() >= 2 || amo_q.size() >= 2) @(cycle_done);
    end
  end
  ready_rand_done = 1;
  while (ready_rand_writer_on) @(cycle_done);
  wait_idle();
  ready_watch_on = 0;

  foreach (ready_ops[i]) begin
    amo_exp e = ready_ops[i];
    int     g;
    if (e.t_acc == 0 || e.t_rsp == 0) continue;
    g = ready_group_of(e);
    n_group[g]++;
    if (int'(e.t_rsp - e.t_acc) > worst[g]) worst[g] = int'(e.t_rsp - e.t_acc);
  end
  $display("MEASURED accepted atomics by class 0 to 3: %0d %0d %0d %0d, worst from acceptance %0d %0d %0d %0d cycles, oldest request seen %0d cycles, %0d limit and YIELD_OPS writes in traffic",
           n_group[0], n_group[1], n_group[2], n_group[3], worst[0], worst[1], worst[2], worst[3],
           ready_age_worst, n_ready_rand_writes);
  finish_test();
  if (n_adm_rule_checked == 0) fail("no admission was checked against limits in force");
endtask
