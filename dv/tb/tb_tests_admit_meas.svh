// ============================================================================
// tb_tests_admit_meas.svh : admission limit figures and random limit traffic
// ============================================================================

// ============================================================================
// Requesters, classes and targets
// ============================================================================

localparam int VICTIMS = 16;
localparam int VICTIM_FIRST = 96;
localparam int VICTIM_CLASS = 2;
localparam int AGGRESSOR_FIRST = 8;
localparam int AGGRESSOR_CLASS = 1;
localparam int VICTIM_TARGET = 16;
localparam int YIELD_TARGET = 64;

// Aggressor kinds
localparam int AGGR_FADD = 0;
localparam int AGGR_VECTOR = 1;
localparam int AGGR_MISSES = 2;
localparam int AGGR_FOUR_LINES = 3;

// Every lane of a binary64 or binary32 operand 1.0
localparam bit [127:0] FP64_ONE = 128'h3ff0_0000_0000_0000;

// ============================================================================
// ENABLE at the start, for the measuring tests run again
// ============================================================================

// With +ADMIT_ENABLE=1 ADMIT_CTRL.ENABLE is set before the test starts, at
// the reset values of the limits, and again after every reset the test
// applies. The write after a reset runs beside the test, which may already
// have started its traffic in the two cycles before the write lands.
bit admit_meas_args = 0;

task automatic admit_meas_from_args();
  int on = 0;
  if ($value$plusargs("ADMIT_ENABLE=%d", on)) admit_meas_args = (on != 0);
  if (!admit_meas_args) return;
  admit_ctrl(1);
  fork
    admit_meas_after_resets();
  join_none
endtask

task automatic admit_meas_after_resets();
  int seen = resets_done;
  forever begin
    @(cycle_done);
    if (resets_done != seen && rst_n === 1'b1 && !in_reset) begin
      seen = resets_done;
      admit_ctrl(1);
    end
  end
endtask

// ============================================================================
// Victims and aggressor
// ============================================================================

// Flags and lists read by join_none processes are static, because the
// coverage build copies an automatic variable that such a process only reads
bit [39:0] victim_line[VICTIMS][2];
amo_exp    victim_ops[$];
int        victims_running = 0;
bit        victims_stop = 0;

int        aggressor_kind = AGGR_FADD;
int        aggressor_sources = 1;
int        aggressor_depth = 8;
bit [39:0] aggressor_lines[$];
amo_exp    aggressor_ops[$];
bit        aggressor_stop = 0;
bit        aggressor_running = 0;

// Watch of the measurement window
bit        window_on = 0;
longint    window_cycles = 0;
int        aggressor_peak = 0;
longint    aggressor_at_limit = 0;
int        store_peak = 0;
longint    store_at_limit = 0;
longint    store_wait_at_limit = 0;
longint    rsp_busy = 0;
longint    rsp_busy_run = 0;
longint    rsp_busy_longest = 0;
int        victim_wr_seen[VICTIMS][2];
longint    victim_wr_cycles[$];
int        victim_wr_index[$];

// Line of each victim's next atomic, and the scheduler commands and read
// data of victim lines from the first victim atomic on
int        victim_next[VICTIMS];
bit        victim_trace_on = 0;
int        victim_trace_rd[VICTIMS][2];
int        victim_trace_wr[VICTIMS][2];
longint    victim_trace_data[VICTIMS][2];
longint    victim_trace_cycle[$];
int        victim_trace_index[$];
string     victim_trace_kind[$];

function automatic bit is_aggressor(bit [7:0] src);
  return int'(src) >= AGGRESSOR_FIRST && int'(src) < AGGRESSOR_FIRST + aggressor_sources;
endfunction

// The gate-level build has no bound checkers, and runs none of these tests
function automatic int vec_store_count0();
`ifdef SND_GATE
  return 0;
`else
  return int'(dut.u_pipe0.u_snd_vec_store_chk.vec_count);
`endif
endfunction

// One integer atomic of victim v, to its two lines in turn
function automatic amo_exp victim_op(int v);
  int         size = $urandom_range(2, 4);
  bit  [39:0] line = victim_line[v][victim_next[v]];
  bit  [39:0] addr = line + 40'($urandom_range(0, 64 / (1 << size) - 1) * (1 << size));
  bit  [ 3:0] op = 4'($urandom_range(int'(OP_SWAP), int'(OP_CAS)));
  amo_exp     e = amo_op(op, 3'(size), addr, {$urandom(), $urandom(), $urandom(), $urandom()},
                         {$urandom(), $urandom(), $urandom(), $urandom()});
  e.src = 8'(VICTIM_FIRST + v);
  victim_next[v] = 1 - victim_next[v];
  return e;
endfunction

function automatic amo_exp aggressor_op(int k);
  amo_exp e;
  case (aggressor_kind)
    AGGR_FADD:   e = amo_op(OP_FADD, 3, aggressor_lines[0] + 40'd8, FP64_ONE);
    AGGR_VECTOR: e = vec_op(OP_VFADD32, aggressor_lines[0], vec_one(OP_VFADD32));
    AGGR_MISSES: e = amo_op(OP_ADD, 3, fresh_line(k % 2) + 40'd8, 128'd1);
    default:     e = amo_op(OP_FADD, 3, aggressor_lines[k%4] + 40'd8, FP64_ONE);
  endcase
  e.src = 8'(AGGRESSOR_FIRST + k % aggressor_sources);
  return e;
endfunction

// The upstream always holds aggressor_depth aggressor requests not yet
// presented
task automatic aggressor_loop();
  int k = 0;
  aggressor_running = 1;
  while (!aggressor_stop) begin
    int queued = 0;
    foreach (amo_q[i]) if (is_aggressor(amo_q[i].src)) queued++;
    while (queued < aggressor_depth) begin
      amo_exp e = aggressor_op(k);
      k++;
      amo_send(e);
      aggressor_ops.push_back(e);
      queued++;
    end
    @(cycle_done);
  end
  aggressor_running = 0;
endtask

task automatic victim_loop(int v, int gap_min, int gap_max);
  while (!victims_stop) begin
    amo_exp e = victim_op(v);
    amo_send(e);
    victim_ops.push_back(e);
    wait_amo(e);
    wait_cycles($urandom_range(gap_min, gap_max));
  end
  victims_running--;
endtask

// Victim atomics presented from cycle t0 on
function automatic int victim_ops_since(longint t0);
  int n = 0;
  foreach (victim_ops[i]) if (victim_ops[i].t_shown >= t0) n++;
  return n;
endfunction

task automatic window_watch();
  while (window_on) begin
    int held = 0;
    int store;
    bit waiting = 0;
    @(cycle_done);
    window_cycles++;

    // Aggressor counts as the testbench keeps them from the spec
    for (int s = 0; s < aggressor_sources; s++) held += adm_count[AGGRESSOR_FIRST+s];
    if (held > aggressor_peak) aggressor_peak = held;
    if (aggressor_sources == 1 && adm_count[AGGRESSOR_FIRST] >= 32) aggressor_at_limit++;

    // Vector store of pipeline 0, and a vector op admitted for it and waiting
    store = vec_store_count0();
    if (store > store_peak) store_peak = store;
    foreach (model.exp_amo0[i]) begin
      if (is_vector_op(model.exp_amo0[i].op)) begin
        waiting = 1;
        break;
      end
    end
    if (store >= VEC_STORE_MAX) store_at_limit++;
    if (store >= VEC_STORE_MAX && waiting) store_wait_at_limit++;

    // Response channel
    if (amo_rsp_valid) begin
      rsp_busy++;
      rsp_busy_run++;
      if (rsp_busy_run > rsp_busy_longest) rsp_busy_longest = rsp_busy_run;
    end else begin
      rsp_busy_run = 0;
    end

    // Write commands of victim lines
    for (int v = 0; v < VICTIMS; v++) begin
      for (int p = 0; p < 2; p++) begin
        bit [33:0] l = victim_line[v][p][39:6];
        int        n = wr_cmd_count.exists(l) ? wr_cmd_count[l] : 0;
        if (n != victim_wr_seen[v][p]) begin
          victim_wr_seen[v][p] = n;
          victim_wr_cycles.push_back(wr_cmd_cycle[l]);
          victim_wr_index.push_back(2 * v + p);
        end
      end
    end
  end
endtask

// Read commands, read data and write commands of victim lines, kept in
// order for the account of the slowest victims
task automatic victim_trace_watch();
  for (int v = 0; v < VICTIMS; v++) begin
    for (int p = 0; p < 2; p++) begin
      bit [33:0] l = victim_line[v][p][39:6];
      victim_trace_rd[v][p]   = rd_cmd_count.exists(l) ? rd_cmd_count[l] : 0;
      victim_trace_wr[v][p]   = wr_cmd_count.exists(l) ? wr_cmd_count[l] : 0;
      victim_trace_data[v][p] = rd_data_cycle.exists(l) ? rd_data_cycle[l] : -1;
    end
  end
  while (victim_trace_on) begin
    @(cycle_done);
    for (int v = 0; v < VICTIMS; v++) begin
      for (int p = 0; p < 2; p++) begin
        bit [33:0] l = victim_line[v][p][39:6];
        int        rd = rd_cmd_count.exists(l) ? rd_cmd_count[l] : 0;
        int        wr = wr_cmd_count.exists(l) ? wr_cmd_count[l] : 0;
        longint    data = rd_data_cycle.exists(l) ? rd_data_cycle[l] : -1;
        if (rd != victim_trace_rd[v][p]) begin
          victim_trace_rd[v][p] = rd;
          victim_trace_cycle.push_back(rd_cmd_cycle[l]);
          victim_trace_index.push_back(2 * v + p);
          victim_trace_kind.push_back("read command");
        end
        if (wr != victim_trace_wr[v][p]) begin
          victim_trace_wr[v][p] = wr;
          victim_trace_cycle.push_back(wr_cmd_cycle[l]);
          victim_trace_index.push_back(2 * v + p);
          victim_trace_kind.push_back("write command");
        end
        if (data != victim_trace_data[v][p]) begin
          victim_trace_data[v][p] = data;
          victim_trace_cycle.push_back(data);
          victim_trace_index.push_back(2 * v + p);
          victim_trace_kind.push_back("read data");
        end
      end
    end
  end
endtask

// Port, accept and scheduler activity of each cycle from trace_from to
// trace_to, printed as seen by the cycle loop
task automatic victim_cycle_trace(longint trace_from, longint trace_to);
  while (cycle < trace_from) @(cycle_done);
  while (cycle <= trace_to) begin
    string text = "";
    @(cycle_done);
    if (amo_req_valid)
      text = {text, $sformatf(" req src %0d tag %h ready %b", amo_req_src, amo_req_tag, amo_req_ready)};
    if (adm_valid_w)
      text = {text, $sformatf(" adm src %0d class %0d counted %b held %b", adm_src_w, adm_class_w,
                              adm_counted_w, adm_held_w)};
    for (int p = 0; p < 2; p++)
      if (acc_valid[p])
        text = {text, $sformatf(" acc%0d src %0d class %0d line %h", p, acc_src[p], acc_class[p],
                                {acc_line_raw[p][32:0], p[0]})};
    if (amo_rsp_valid) begin
      int src = -1;
      foreach (victim_ops[i])
        if (victim_ops[i].tag == amo_rsp_tag && victim_ops[i].t_rsp == cycle) src = victim_ops[i].src;
      foreach (aggressor_ops[i])
        if (aggressor_ops[i].tag == amo_rsp_tag && aggressor_ops[i].t_rsp == cycle) src = aggressor_ops[i].src;
      text = {text, $sformatf(" rsp tag %h src %0d ready %b", amo_rsp_tag, src, amo_rsp_ready)};
    end
    for (int sub = 0; sub < 2; sub++) begin
      if (sch_rd_cmd_valid[sub]) text = {text, $sformatf(" rd_cmd%0d line %h", sub, {sch_rd_cmd_addr[sub], sub[0]})};
      if (sch_rd_data_valid[sub]) text = {text, $sformatf(" rd_data%0d id %0d", sub, sch_rd_data_id[sub])};
      if (sch_wr_cmd_valid[sub]) text = {text, $sformatf(" wr_cmd%0d line %h", sub, {sch_wr_cmd_addr[sub], sub[0]})};
    end
    $display("TRACE %0d room %b%s", cycle, adm_room_w, text);
  end
endtask

// Last victim atomic to a line accepted before cycle t, or -1
function automatic int victim_op_before(bit [39:0] line, longint t);
  int last = -1;
  foreach (victim_ops[i])
    if (victim_ops[i].addr[39:6] == line[39:6] && victim_ops[i].t_acc != 0 && victim_ops[i].t_acc < t &&
        (last < 0 || victim_ops[i].t_acc > victim_ops[last].t_acc))
      last = i;
  return last;
endfunction

// Lines of pipeline p with an op accepted and not answered in cycle a
function automatic int busy_lines(int p, longint a);
  bit busy[bit [33:0]];
  foreach (victim_ops[i]) begin
    amo_exp e = victim_ops[i];
    if (e.pipe == p && e.t_acc != 0 && e.t_acc <= a && e.t_rsp > a) busy[e.addr[39:6]] = 1;
  end
  foreach (aggressor_ops[i]) begin
    amo_exp e = aggressor_ops[i];
    if (e.legal && e.pipe == p && e.t_acc != 0 && e.t_acc <= a && e.t_rsp > a) busy[e.addr[39:6]] = 1;
  end
  return busy.size();
endfunction

// The slowest victim atomics of the window, step by step
function automatic void victim_worst_show(longint t0, int n);
  amo_exp order[$];
  foreach (victim_ops[i]) if (victim_ops[i].t_shown >= t0) order.push_back(victim_ops[i]);
  order.sort(e) with (e.t_rsp - e.t_shown);
  order.reverse();
  for (int i = 0; i < n && i < order.size(); i++) begin
    amo_exp e = order[i];
    int     prev = victim_op_before(e.addr, e.t_acc);
    longint last_wr = -1;
    $display("MEASURED slow victim tag %h requester %0d pipe %0d line %h op %0d: presented %0d, handshake %0d, accepted %0d, response %0d",
             e.tag, e.src, e.pipe, e.addr[39:6], e.op, e.t_shown, e.t_req, e.t_acc, e.t_rsp);
    if (prev >= 0)
      $display("MEASURED   previous atomic to the line: accepted %0d, response %0d, %0d cycles idle to this presentation",
               victim_ops[prev].t_acc, victim_ops[prev].t_rsp, e.t_shown - victim_ops[prev].t_rsp);
    foreach (victim_trace_cycle[j]) begin
      int     vp = victim_trace_index[j];
      longint t = victim_trace_cycle[j];
      if (victim_line[vp/2][vp%2][39:6] != e.addr[39:6]) continue;
      if (victim_trace_kind[j] == "write command" && t < e.t_shown) last_wr = t;
      if (t >= e.t_shown - 600 && t <= e.t_rsp)
        $display("MEASURED   %s of the line in cycle %0d (%0d from presentation)", victim_trace_kind[j], t,
                 t - e.t_shown);
    end
    if (last_wr >= 0) begin
      int prior = victim_op_before(e.addr, last_wr + 1);
      if (prior >= 0)
        $display("MEASURED   last write command before presentation in cycle %0d, %0d cycles after the line's last acceptance (%0d) and %0d after its response",
                 last_wr, last_wr - victim_ops[prior].t_acc, victim_ops[prior].t_acc,
                 last_wr - victim_ops[prior].t_rsp);
      else $display("MEASURED   last write command before presentation in cycle %0d", last_wr);
    end else begin
      $display("MEASURED   no write command of the line since the victims started");
    end
  end
endfunction

// Aggressor lines of pipeline p between their acceptance and their write
// command in cycle t, an upper bound of the line buffers they hold
function automatic int aggressor_lines_held(int p, longint t);
  bit held[bit [33:0]];
  foreach (aggressor_ops[i]) begin
    amo_exp    e = aggressor_ops[i];
    bit [33:0] l = e.addr[39:6];
    if (e.pipe != p || e.t_acc == 0 || e.t_acc > t) continue;
    if (wr_cmd_cycle.exists(l) && wr_cmd_cycle[l] < t) continue;
    held[l] = 1;
  end
  return held.size();
endfunction

// Cycles of [t0, t1) in which a line holds an aggressor op accepted and not
// answered
function automatic longint hot_line_busy(bit [39:0] line, longint t0, longint t1);
  int     step[longint];
  int     depth = 0;
  longint busy = 0;
  longint prev = -1;
  foreach (aggressor_ops[i]) begin
    amo_exp e = aggressor_ops[i];
    if (e.addr[39:6] != line[39:6] || e.t_acc == 0) continue;
    if (!step.exists(e.t_acc)) step[e.t_acc] = 0;
    if (!step.exists(e.t_rsp)) step[e.t_rsp] = 0;
    step[e.t_acc]++;
    step[e.t_rsp]--;
  end
  foreach (step[t]) begin
    if (prev >= 0 && depth > 0) busy += span(prev, t, t0, t1);
    depth += step[t];
    prev = t;
  end
  return busy;
endfunction

// Length of [a, b) inside [t0, t1)
function automatic longint span(longint a, longint b, longint t0, longint t1);
  longint lo = (a > t0) ? a : t0;
  longint hi = (b < t1) ? b : t1;
  return (hi > lo) ? hi - lo : 0;
endfunction

// Lines of pipeline p with an op accepted and not answered in some cycle of
// [a, r), the lines that can go ahead of a line waiting from a to r
function automatic int wait_lines(int p, longint a, longint r);
  bit held[bit [33:0]];
  foreach (victim_ops[i]) begin
    amo_exp e = victim_ops[i];
    if (e.pipe == p && e.t_acc != 0 && e.t_acc < r && e.t_rsp > a) held[e.addr[39:6]] = 1;
  end
  foreach (aggressor_ops[i]) begin
    amo_exp e = aggressor_ops[i];
    if (e.legal && e.pipe == p && e.t_acc != 0 && e.t_acc < r && e.t_rsp > a) held[e.addr[39:6]] = 1;
  end
  return held.size();
endfunction

// Bound of the Interface Specification, section 17.7, for a victim op at
// the head of its line's queue, accepted in cycle a and answered in cycle r.
// Every other line of the pipeline that holds ops in some cycle of [a, r) is
// taken as ahead of it, the lines in contexts at a included, because a line
// that yields goes back to READY and can be reached first. The line is loaded
// by the context freed at the load after those ahead, and every group of four
// loads takes at most one turn of each context. The DECERR path stays idle,
// so s is 2.
function automatic longint yield_bound(int p, longint a, longint r, int yield_ops);
  int y = (yield_ops == 0) ? 1 : yield_ops;
  int s = 2;
  int held = wait_lines(p, a, r);
  int groups = (held + 3) / 4;
  int c = (held > 4) ? 3 : held - 1;
  int turn = 4 * s > 6 ? 4 * s : 6;
  if (c < 0) c = 0;

  // Fewer than four other lines with ops at a leave a context free, and the
  // line is loaded at its acceptance
  if (busy_lines(p, a) <= 4) groups = 0;
  return amo_bound(a + longint'(groups) * (y * turn + 8), c, 1, s, 0, 0);
endfunction

// ============================================================================
// Victim latency beside an aggressor
// ============================================================================

// Sixteen victims of class 2 send integer atomics, one at a time with gaps
// of 16 to 48 cycles, about 0.4 per cycle together, to their own lines of
// both pipelines, each made idle in its buffer by a first add. The
// aggressor, of class 1, keeps requests waiting in the upstream, which
// presents only requesters whose admit bits are high. Each victim atomic is
// timed from its first cycle on amo_req_valid to its response, with
// amo_rsp_ready high and AXI idle.
task automatic t_admit_victims(int kind, bit enable, int yield_ops);
  string     label;
  amo_exp    warm[$];
  int        n_per_victim = 24;
  int        gap_min = 16;
  int        gap_max = 48;
  int        worst = 0;
  int        worst_pipe[2] = '{0, 0};
  int        over = 0;
  int        bound_late = -1000;
  int        n_bound_over = 0;
  longint    sum = 0;
  longint    t_warm;
  longint    t_window;
  int        n_measured = 0;
  int        credits = 64;
  int        wb_delay;
  longint    trace_from;
  longint    trace_to;
  bit        target_case = enable && !(kind == AGGR_FOUR_LINES && yield_ops != 1);

  void'($value$plusargs("VICTIM_OPS=%d", n_per_victim));
  void'($value$plusargs("VICTIM_GAP_MIN=%d", gap_min));
  void'($value$plusargs("VICTIM_GAP_MAX=%d", gap_max));
  case (kind)
    AGGR_FADD: label = "aggressor at its REQ limit of 32 binary64 FADDs on one hot line of pipeline 0";
    AGGR_VECTOR: label = "aggressor VFADD32 ops holding VEC_STORE_MAX entries of pipeline 0";
    AGGR_MISSES: label = "aggressor missing on distinct lines, LINES 32";
    default: label = $sformatf("aggressor queued on four hot lines of pipeline 0, YIELD_OPS %0d", yield_ops);
  endcase
  if (!enable) label = {label, ", limits disabled"};

  // Credits as the RMW rate tests grant them, taken at a reset, which
  // comes ahead of every register write
  void'($value$plusargs("CREDITS=%d", credits));
  foreach (sched[s]) begin
    sched[s].rd_credits = credits;
    sched[s].wr_credits = credits;
  end
  apply_reset(3);
  set_fixed_latency(120, 60);

  // WB_DELAY of the misses case stays at 400, because the aggressor's idle
  // lines keep their LINES entries until written back, which sets its miss
  // rate. Victims take their two lines in turn, so a victim line is idle for
  // at most two gaps and one atomic of the other line, 96 + 4 cycles plus
  // that atomic's latency, below 400 while victims answer within 300 cycles.
  // The stimulus check below fails the run if a victim line is written back
  // by its idle timer all the same.
  wb_delay = (kind == AGGR_MISSES) ? 400 : 20000;
  set_wb_delay(wb_delay);
  amo_follow_admit = 1;
  rsp_ready_pct    = 100;
  valid_pct        = 100;

  // Classes, limits and ENABLE, all before the first request
  aggressor_kind    = kind;
  aggressor_sources = (kind == AGGR_VECTOR) ? 4 : 1;
  apb_write(REG_ADMIT_CLASS + 12'(4 * (VICTIM_FIRST / 16)), {16{2'(VICTIM_CLASS)}});
  for (int s = 0; s < aggressor_sources; s++) admit_class(AGGRESSOR_FIRST + s, AGGRESSOR_CLASS);
  case (kind)
    AGGR_VECTOR: admit_limit(AGGRESSOR_CLASS, 32, 112);
    AGGR_MISSES: begin
      // The victims' LINES makes the sum 56, below which misses alone
      // leave 8 buffers free. Their 16 lines per pipeline never reach it.
      admit_limit(AGGRESSOR_CLASS, ADMIT_LIMIT_MAX, ADMIT_LIMIT_MAX, 32);
      admit_limit(VICTIM_CLASS, ADMIT_LIMIT_MAX, ADMIT_LIMIT_MAX, 24);
    end
    default:     admit_limit(AGGRESSOR_CLASS, 32);
  endcase
  admit_ctrl(enable, yield_ops);

  // Victim lines, idle and dirty in their buffers
  for (int v = 0; v < VICTIMS; v++) begin
    for (int p = 0; p < 2; p++) begin
      amo_exp e;
      victim_line[v][p] = fresh_line(p);
      e = amo_op(OP_ADD, 3, victim_line[v][p] + 40'(8 * $urandom_range(0, 7)), 128'd1);
      e.src = 8'(VICTIM_FIRST + v);
      amo_send(e);
      warm.push_back(e);
    end
  end
  foreach (warm[i]) wait_amo(warm[i]);
  wait_cycles(20);
  for (int v = 0; v < VICTIMS; v++) begin
    for (int p = 0; p < 2; p++) begin
      bit [33:0] l = victim_line[v][p][39:6];
      victim_wr_seen[v][p] = wr_cmd_count.exists(l) ? wr_cmd_count[l] : 0;
    end
  end

  // Victims from here on, so that their lines stay in use while the
  // aggressor settles
  t_warm          = cycle;
  victims_stop    = 0;
  victims_running = VICTIMS;
  victim_trace_cycle.delete();
  victim_trace_index.delete();
  victim_trace_kind.delete();
  victim_trace_on = 1;
  fork
    victim_trace_watch();
  join_none
  for (int v = 0; v < VICTIMS; v++) begin
    automatic int vv = v;
    victim_next[v] = $urandom_range(0, 1);
    fork
      victim_loop(vv, gap_min, gap_max);
    join_none
  end

  // Aggressor in its steady state
  aggressor_lines.delete();
  if (kind == AGGR_FOUR_LINES) repeat (4) aggressor_lines.push_back(fresh_line(0));
  else aggressor_lines.push_back(fresh_line(0));
  aggressor_stop = 0;
  fork
    aggressor_loop();
  join_none
  if (kind == AGGR_MISSES) begin
    wait_cycles(800);
  end else begin
    foreach (aggressor_lines[i]) while (!rd_data_cycle.exists(aggressor_lines[i][39:6])) @(cycle_done);
    wait_cycles(enable ? 300 : 800);
  end

  // Measurement window
  t_window  = cycle + 1;
  window_on = 1;
  fork
    window_watch();
  join_none
  if ($value$plusargs("VICTIM_TRACE_FROM=%d", trace_from)) begin
    trace_to = trace_from + 40;
    void'($value$plusargs("VICTIM_TRACE_TO=%d", trace_to));
    fork
      victim_cycle_trace(trace_from, trace_to);
    join_none
  end
  while (victim_ops_since(t_window) < VICTIMS * n_per_victim) @(cycle_done);
  victims_stop = 1;
  while (victims_running > 0) @(cycle_done);
  window_on       = 0;
  victim_trace_on = 0;
  aggressor_stop  = 1;
  while (aggressor_running) @(cycle_done);
  wait_idle();

  // Latency from presentation to the response
  foreach (victim_ops[i]) begin
    amo_exp e = victim_ops[i];
    int     lat = int'(e.t_rsp - e.t_shown);
    if (e.t_shown < t_window) continue;
    n_measured++;
    sum += lat;
    if (lat > worst) worst = lat;
    if (lat > worst_pipe[e.pipe]) worst_pipe[e.pipe] = lat;
    if (lat > VICTIM_TARGET) over++;
    if (kind == AGGR_FOUR_LINES) begin
      longint bound = yield_bound(e.pipe, e.t_acc, e.t_rsp, yield_ops);
      if (int'(e.t_rsp - bound) > bound_late) bound_late = int'(e.t_rsp - bound);
      if (e.t_rsp > bound) begin
        n_bound_over++;
        if (target_case && n_bound_over <= 5)
          fail($sformatf("victim tag %h requester %0d pipe %0d: presented %0d, accepted %0d, response %0d, bound of section 17.7 %0d",
                         e.tag, e.src, e.pipe, e.t_shown, e.t_acc, e.t_rsp, bound));
      end
    end
  end
  $display("MEASURED %s: %0d victim atomics from cycle %0d over %0d cycles, mean %0.2f, worst %0d (pipe 0 %0d, pipe 1 %0d), %0d above %0d cycles",
           label, n_measured, t_window, window_cycles, real'(sum) / real'(n_measured), worst, worst_pipe[0], worst_pipe[1], over,
           VICTIM_TARGET);
  $display("MEASURED aggressor: %0d requests sent, at most %0d outstanding, %0d cycles of the window at a count of 32",
           aggressor_ops.size(), aggressor_peak, aggressor_at_limit);
  $display("MEASURED response channel: amo_rsp_valid high in %0d of %0d cycles of the window, at most %0d in a row",
           rsp_busy, window_cycles, rsp_busy_longest);
  victim_worst_show(t_window, 4);

  // The condition each case is meant to create. A response lowers the
  // aggressor's count for the one cycle before its next admission, and a
  // retired vector op frees its store entry until the next one is
  // accepted, so a third of the window is asked for.
  if (enable) begin
    case (kind)
      AGGR_FADD: begin
        if (aggressor_at_limit < window_cycles / 3)
          fail($sformatf("the aggressor was at its REQ limit of 32 in only %0d of %0d cycles",
                         aggressor_at_limit, window_cycles));
      end
      AGGR_VECTOR: begin
        $display("MEASURED vector store of pipeline 0: at most %0d entries, %0d cycles at %0d, %0d of them with a vector op waiting",
                 store_peak, store_at_limit, VEC_STORE_MAX, store_wait_at_limit);
        if (store_wait_at_limit < window_cycles / 3)
          fail($sformatf("vector ops held the store limit with an op waiting in only %0d of %0d cycles",
                         store_wait_at_limit, window_cycles));
      end
      AGGR_FOUR_LINES: begin
        foreach (aggressor_lines[h]) begin
          longint busy = hot_line_busy(aggressor_lines[h], t_window, t_window + window_cycles);
          $display("MEASURED hot line %0d: ops accepted and not answered in %0d of %0d cycles", h,
                   busy, window_cycles);
          if (busy < window_cycles * 9 / 10)
            fail($sformatf("hot line %h held accepted ops in only %0d of %0d cycles",
                           aggressor_lines[h], busy, window_cycles));
        end
      end
      default: ;
    endcase
  end

  // Write-backs of victim lines in the window. One within WB_DELAY cycles
  // of the line's last request is early, and fails the misses case. One
  // later comes from the idle timer, and fails every case as a stimulus
  // fault, because the victim line was then no longer buffered.
  begin
    int n_early = 0;
    int n_idle = 0;
    foreach (victim_wr_cycles[i]) begin
      int     v = victim_wr_index[i] / 2;
      int     p = victim_wr_index[i] % 2;
      longint last = t_warm;
      foreach (victim_ops[j])
        if (victim_ops[j].addr[39:6] == victim_line[v][p][39:6] && victim_ops[j].t_acc <= victim_wr_cycles[i] &&
            victim_ops[j].t_acc > last)
          last = victim_ops[j].t_acc;
      if (victim_wr_cycles[i] - last < wb_delay) begin
        n_early++;
        $display("MEASURED early write-back of a victim line of pipe %0d in cycle %0d: %0d aggressor lines of that pipe between acceptance and write command",
                 p, victim_wr_cycles[i], aggressor_lines_held(p, victim_wr_cycles[i]));
        if (kind == AGGR_MISSES)
          fail($sformatf("victim line %h of requester %0d written back early in cycle %0d, %0d cycles after its last request",
                         victim_line[v][p], VICTIM_FIRST + v, victim_wr_cycles[i],
                         victim_wr_cycles[i] - last));
      end else begin
        n_idle++;
        fail($sformatf("stimulus: victim line %h of requester %0d written back by its idle timer in cycle %0d, %0d cycles after its last request, WB_DELAY %0d",
                       victim_line[v][p], VICTIM_FIRST + v, victim_wr_cycles[i], victim_wr_cycles[i] - last,
                       wb_delay));
      end
    end
    $display("MEASURED victim lines written back in the window: %0d, early %0d, by the idle timer %0d",
             victim_wr_cycles.size(), n_early, n_idle);
    if (kind == AGGR_MISSES) begin
      for (int p = 0; p < 2; p++) begin
        int most = 0;
        for (longint t = t_window; t < t_window + window_cycles; t += 4) begin
          int n = aggressor_lines_held(p, t);
          if (n > most) most = n;
        end
        $display("MEASURED aggressor lines of pipe %0d between acceptance and write command, most in the window: %0d",
                 p, most);
      end
      $display("figure: victim lines written back early, %s: %0d", label, n_early);
    end
  end

  $display("figure: worst victim latency from presentation, %s: %0d cycles", label, worst);
  if (kind == AGGR_FOUR_LINES)
    $display("figure: worst victim response against the bound of section 17.7, %s: %0d cycles %s", label,
             bound_late < 0 ? -bound_late : bound_late, bound_late <= 0 ? "inside" : "late");
  if (target_case) begin
    int target = (kind == AGGR_FOUR_LINES) ? YIELD_TARGET : VICTIM_TARGET;
    measured({"victim atomic latency from presentation, ", label}, real'(worst), "cycles",
             $sformatf("<= %0d", target), worst <= target);
    if (kind == AGGR_FOUR_LINES)
      measured({"victim response against the bound of section 17.7, ", label}, real'(bound_late),
               "cycles late", "<= 0", bound_late <= 0);
  end else begin
    $display("MEASURED comparison run, no target: %s", label);
  end
  set_wb_delay(0);
  finish_test();
endtask

// ============================================================================
// Random traffic of many requesters and classes
// ============================================================================

bit admit_rand_done = 0;
bit admit_rand_writer_on = 0;
int n_rand_limit_writes = 0;
int n_rand_fences = 0;
int n_rand_class_writes = 0;
int n_rand_enable_writes = 0;
int n_rand_yield_writes = 0;
int n_rand_follow_flips = 0;

function automatic int admit_draw(int low, int high, int largest);
  int r = $urandom_range(0, 9);
  if (r == 0) return largest;
  if (r < 5) return $urandom_range(1, low);
  return $urandom_range(1, high);
endfunction

// LINES is never drawn 0, which would hold a class's misses until the next
// write of its limits and could outlast the traffic. The third of every five
// limit writes fences, so that a short run fences too.
task automatic admit_rand_limit(int c, int fence_pct);
  int req = admit_draw(4, 48, ADMIT_LIMIT_MAX);
  int cls = admit_draw(8, 160, ADMIT_LIMIT_MAX);
  int lines = admit_draw(4, 48, ADMIT_LINES_MAX);
  if (roll(fence_pct) || (fence_pct > 0 && n_rand_limit_writes % 5 == 2)) begin
    if ($urandom_range(0, 1)) req = 0;
    else cls = 0;
    n_rand_fences++;
  end
  admit_limit(c, req, cls, lines);
  n_rand_limit_writes++;
endtask

// Table registers of requesters up to +SRC_MAX only
int admit_rand_src_max = 255;

task automatic admit_rand_table(int i);
  apb_write(REG_ADMIT_CLASS + 12'(4 * i), $urandom());
  n_rand_class_writes++;
endtask

// Half of the class writes go to the register of a requester with requests
// outstanding, when there is one
function automatic int admit_rand_table_pick();
  int busy[$];
  for (int r = 0; r <= admit_rand_src_max && r < ADMIT_REQUESTERS; r++) if (adm_count[r] > 0) busy.push_back(r);
  if (busy.size() > 0 && $urandom_range(0, 1)) return busy[$urandom_range(0, busy.size() - 1)] / 16;
  return $urandom_range(0, admit_rand_src_max / 16);
endfunction

task automatic admit_rand_writer(int gap, int fence_pct, bit flip_follow);
  admit_rand_writer_on = 1;
  while (!admit_rand_done) begin
    int r;
    wait_cycles($urandom_range(gap / 2, gap * 3 / 2));
    if (admit_rand_done) break;
    admit_rand_phases_due();
    r = $urandom_range(0, 99);
    if (r < 40) begin
      admit_rand_limit($urandom_range(0, 3), fence_pct);
    end else if (r < 70) begin
      admit_rand_table(admit_rand_table_pick());
    end else if (r < 80) begin
      // ENABLE clear for a spell, so that the limits are in force in most
      // of the run
      admit_ctrl(0, adm_yield_ops(rm_admit_ctrl));
      wait_cycles($urandom_range(gap / 2, gap * 2));
      admit_ctrl(1, adm_yield_ops(rm_admit_ctrl));
      n_rand_enable_writes++;
    end else if (r < 90) begin
      admit_ctrl(adm_enable(rm_admit_ctrl), $urandom_range(0, 127));
      n_rand_yield_writes++;
    end else if (flip_follow) begin
      amo_follow_admit = !amo_follow_admit;
      n_rand_follow_flips++;
    end else begin
      admit_rand_limit($urandom_range(0, 3), fence_pct);
    end
  end
  admit_rand_writer_on = 0;
endtask

// Plusargs: +SRC_MAX (highest requester), +FOLLOW (0 queue order, 1 follow
// the admit vector, 2 switch between them), +LIMIT_GAP (mean cycles between
// register writes), +FENCE (percent of limit writes that fence a class),
// +STRICT, +BP, +HOT, +MANY, +PCT_READ, +PCT_WRITE, and +PCT_VEC
task automatic t_admit_rand();
  int       src_max = 255;
  int       follow = 0;
  int       gap = 150;
  int       fence_pct = 20;
  int       hot = 4;
  int       many = 32;
  int       pct_read = 25;
  int       pct_write = 25;
  int       bp = 85;
  line_pool p;
  vec_mix(6);
  void'($value$plusargs("SRC_MAX=%d", src_max));
  void'($value$plusargs("FOLLOW=%d", follow));
  void'($value$plusargs("LIMIT_GAP=%d", gap));
  void'($value$plusargs("FENCE=%d", fence_pct));
  void'($value$plusargs("HOT=%d", hot));
  void'($value$plusargs("MANY=%d", many));
  void'($value$plusargs("PCT_READ=%d", pct_read));
  void'($value$plusargs("PCT_WRITE=%d", pct_write));
  void'($value$plusargs("BP=%d", bp));
  gen.src_max        = src_max;
  admit_rand_src_max = src_max;
  if ($test$plusargs("STRICT")) set_mode(1, 0);
  amo_follow_admit = (follow == 1);

  // Random table and limits, ENABLE set
  for (int i = 0; i < ADMIT_TABLE_REGS; i++) admit_rand_table(i);
  for (int c = 0; c < ADMIT_CLASSES; c++) admit_rand_limit(c, 0);
  admit_ctrl(1, $urandom_range(0, 3) == 0 ? $urandom_range(0, 127) : 64);

  p = mixed_pool(hot, many);
  set_backpressure(bp);
  admit_rand_phases_init(p, fence_pct);
  admit_rand_done = 0;
  fork
    admit_rand_writer(gap, fence_pct, follow == 2);
  join_none
  run_random(n_ops, p, pct_read, pct_write);
  admit_rand_done = 1;
  while (admit_rand_writer_on) @(cycle_done);
  admit_rand_phases_left();

  // A following upstream would keep a fenced requester's requests forever,
  // so the rest go in queue order and are answered DECERR
  amo_follow_admit = 0;

  $display("MEASURED admission register writes in traffic: limits %0d (%0d fencing), class table %0d, ENABLE %0d, YIELD_OPS %0d, upstream switches %0d, requests passed over by the upstream %0d",
           n_rand_limit_writes, n_rand_fences, n_rand_class_writes, n_rand_enable_writes,
           n_rand_yield_writes, n_rand_follow_flips, n_follow_skipped);
  finish_test();

  // Each row must reach the cases it is listed for. The fence phase
  // presents its requesters in queue order, so every row that fences is
  // asked for a fenced request.
  if (n_adm_rule_checked == 0) fail("no admission was checked against limits in force");
  if (follow == 0 && n_adm_waited == 0) fail("no request waited in the input register");
  if (fence_pct > 0 && n_adm_fenced + n_adm_fenced_held == 0) fail("no request was fenced");
  if (n_adm_class_deferred == 0) fail("no class write met a requester with requests outstanding");
endtask

// ============================================================================
// Scheduled phases of the random admission test
// ============================================================================

// Random writes reach a fence and a deferred class change only by chance,
// and an upstream that follows the vector never presents a fenced requester.
// Two phases make sure of both. The fence phase runs at the first writer turn
// after a tenth of +N has been admitted, the class phase after a fifth, and
// a phase not reached in the traffic runs after it.
localparam int ADMIT_PHASE_REQUESTS = 4;
localparam int ADMIT_PHASE_WAIT = 20000;
localparam int ADMIT_PHASE_TRIES = 16;

bit       admit_fence_phase_done = 0;
bit       admit_class_phase_done = 0;
int       admit_phase_fence_pct = 0;
line_pool admit_phase_pool;

task automatic admit_rand_phases_init(line_pool p, int fence_pct);
  admit_phase_pool       = p;
  admit_phase_fence_pct  = fence_pct;
  admit_fence_phase_done = 0;
  admit_class_phase_done = 0;
endtask

function automatic int admit_rand_admitted();
  return n_adm_at_once + n_adm_waited + n_adm_fenced + n_adm_fenced_held;
endfunction

task automatic admit_rand_phases_due();
  if (!admit_fence_phase_done && admit_rand_admitted() >= n_ops / 10) admit_fence_phase();
  if (!admit_class_phase_done && admit_rand_admitted() >= n_ops / 5) admit_class_phase();
endtask

task automatic admit_rand_phases_left();
  if (!admit_fence_phase_done) admit_fence_phase();
  if (!admit_class_phase_done) admit_class_phase();
endtask

function automatic bit admit_rand_class_fenced(int c);
  return adm_req_limit(rm_admit_limit[c]) == 0 || adm_class_limit(rm_admit_limit[c]) == 0;
endfunction

// Requesters whose effective class is c and stays c, because the table
// entry agrees
function automatic int admit_rand_settled(int c, int n);
  int found = 0;
  for (int r = 0; r <= admit_rand_src_max && r < ADMIT_REQUESTERS; r++)
    if (adm_eff[r] == c && adm_table_class(rm_admit_table, r) == c) found++;
  if (found == 0) return -1;
  n = n % found;
  for (int r = 0; r <= admit_rand_src_max && r < ADMIT_REQUESTERS; r++) begin
    if (adm_eff[r] == c && adm_table_class(rm_admit_table, r) == c) begin
      if (n == 0) return r;
      n--;
    end
  end
  return -1;
endfunction

function automatic amo_exp admit_rand_request(int r);
  amo_exp e = gen.amo(admit_phase_pool.pick());
  e.src = 8'(r);
  return e;
endfunction

// Fence phase. The writer is paused while it runs, so the fence holds until
// every request sent here has met it. The upstream goes in queue order for
// the phase, because a following upstream would keep those requests back.
// A limit written below a class's count can hold a request in the input
// register for thousands of cycles in strict mode, and the requests queued
// behind it with it, so the other classes get the largest REQ and CLASS
// limits for the phase and their own limits back after it.
task automatic admit_fence_phase();
  amo_exp    sent[$];
  bit [31:0] saved[ADMIT_CLASSES];
  int        c = -1;
  int        first = $urandom_range(0, ADMIT_CLASSES - 1);
  int        req = admit_draw(4, 48, ADMIT_LIMIT_MAX);
  int        cls = admit_draw(8, 160, ADMIT_LIMIT_MAX);
  int        lines = admit_draw(4, 48, ADMIT_LINES_MAX);
  int        fenced_before = n_adm_fenced + n_adm_fenced_held;
  int        admitted_before = admit_rand_admitted();
  bit        follow = amo_follow_admit;
  longint    start;
  admit_fence_phase_done = 1;
  if (admit_phase_fence_pct == 0) return;

  // A class with settled requesters
  for (int tries = 0; tries < ADMIT_PHASE_TRIES && c < 0; tries++) begin
    for (int k = 0; k < ADMIT_CLASSES && c < 0; k++)
      if (admit_rand_settled((first + k) % ADMIT_CLASSES, 0) >= 0) c = (first + k) % ADMIT_CLASSES;
    if (c < 0) wait_cycles(16);
  end
  if (c < 0) begin
    fail("fence phase: no class has a requester whose class is settled");
    return;
  end

  // Other classes open, the fence, then its requesters
  if (!adm_enable(rm_admit_ctrl)) begin
    admit_ctrl(1, adm_yield_ops(rm_admit_ctrl));
    n_rand_enable_writes++;
  end
  saved = rm_admit_limit;
  for (int d = 0; d < ADMIT_CLASSES; d++) begin
    if (d == c) continue;
    admit_limit(d, ADMIT_LIMIT_MAX, ADMIT_LIMIT_MAX, adm_lines_limit(saved[d]));
    n_rand_limit_writes++;
  end
  if ($urandom_range(0, 1)) req = 0;
  else cls = 0;
  admit_limit(c, req, cls, lines);
  n_rand_limit_writes++;
  n_rand_fences++;
  wait_cycles(2);
  amo_follow_admit = 0;
  for (int i = 0; i < ADMIT_PHASE_REQUESTS; i++) begin
    amo_exp e = admit_rand_request(admit_rand_settled(c, i));
    amo_send(e);
    sent.push_back(e);
  end

  // Every request met the fence
  start = cycle;
  foreach (sent[i]) begin
    while (sent[i].t_admit == 0 && cycle - start < ADMIT_PHASE_WAIT) @(cycle_done);
    if (sent[i].t_admit == 0)
      fail($sformatf("fence phase: request of requester %0d not taken in %0d cycles", sent[i].src,
                     ADMIT_PHASE_WAIT));
    else if (!sent[i].fenced)
      fail($sformatf("fence phase: tag %h of requester %0d admitted while class %0d is fenced",
                     sent[i].tag, sent[i].src, c));
  end
  $display("admit_rand: fence phase on class %0d from cycle %0d after %0d admissions, %0d requests fenced in it",
           c, start, admitted_before, n_adm_fenced + n_adm_fenced_held - fenced_before);
  amo_follow_admit = follow;
  for (int d = 0; d < ADMIT_CLASSES; d++) begin
    if (d == c) continue;
    apb_write(REG_ADMIT_LIMIT + 12'(4 * d), saved[d]);
    n_rand_limit_writes++;
  end
  admit_rand_limit(c, 0);
endtask

// The requester with the most requests outstanding, or -1
function automatic int admit_rand_busiest();
  int best = -1;
  for (int r = 0; r <= admit_rand_src_max && r < ADMIT_REQUESTERS; r++)
    if (adm_count[r] > 0 && (best < 0 || adm_count[r] > adm_count[best])) best = r;
  return best;
endfunction

// Requests of one requester, sent and waited for until one is counted
task automatic admit_rand_load(output int r);
  longint start;
  r = $urandom_range(0, admit_rand_src_max);
  if (admit_rand_class_fenced(adm_eff[r])) admit_rand_limit(adm_eff[r], 0);
  for (int i = 0; i < ADMIT_PHASE_REQUESTS; i++) amo_send(admit_rand_request(r));
  start = cycle;
  while (adm_count[r] == 0 && cycle - start < ADMIT_PHASE_WAIT) @(cycle_done);
  if (adm_count[r] == 0) r = -1;
endtask

// Class phase. The entry written is that of the requester with the most
// requests outstanding when the phase looks. Its requests can all be
// answered before the write lands, so the phase writes again until a write
// is deferred, at most ADMIT_PHASE_TRIES times.
task automatic admit_class_phase();
  int deferred_before = n_adm_class_deferred;
  int admitted_before = admit_rand_admitted();
  int tries = 0;
  admit_class_phase_done = 1;
  while (n_adm_class_deferred == deferred_before && tries < ADMIT_PHASE_TRIES) begin
    int r = admit_rand_busiest();
    if (r < 0) admit_rand_load(r);
    if (r >= 0) begin
      admit_class(r, (adm_table_class(rm_admit_table, r) + $urandom_range(1, ADMIT_CLASSES - 1)) %
                  ADMIT_CLASSES);
      n_rand_class_writes++;
    end
    tries++;
  end
  $display("admit_rand: class phase after %0d admissions, ended at cycle %0d after %0d writes, %0d class writes deferred in it",
           admitted_before, cycle, tries, n_adm_class_deferred - deferred_before);
endtask
