// ============================================================================
// tb_tests_retain.svh : directed tests of the retained line cache
// ============================================================================

// ============================================================================
// Lookups, read commands and returns, cycle by cycle
// ============================================================================

typedef struct {
  longint    cycle;
  bit [33:0] line;
  bit [6:0]  id;
  bit        hit;
} lookup_rec_t;

wire         cache_lookup_w[2];
wire         cache_hit_w   [2];
wire  [32:0] cache_line_w  [2];
wire  [ 6:0] cache_id_w    [2];

assign cache_lookup_w[0] = dut.u_pipe0.ret_lookup_valid;
assign cache_hit_w[0]    = dut.u_pipe0.ret_hit_valid;
assign cache_line_w[0]   = dut.u_pipe0.ret_line;
assign cache_id_w[0]     = dut.u_pipe0.ret_id;
assign cache_lookup_w[1] = dut.u_pipe1.ret_lookup_valid;
assign cache_hit_w[1]    = dut.u_pipe1.ret_hit_valid;
assign cache_line_w[1]   = dut.u_pipe1.ret_line;
assign cache_id_w[1]     = dut.u_pipe1.ret_id;

lookup_rec_t lookup_log [2][$];
longint      command_log[2][$];
longint      return_log [2][$];
longint      write_log  [bit [33:0]][$];

// Access cycle of the latest write of RETAIN_CTRL.ENABLE
longint      enable_write_at = -1;

// Called by the cycle loop, in reset and out of it
function automatic void cache_log_reset();
  command_log[0].delete();
  command_log[1].delete();
  return_log[0].delete();
  return_log[1].delete();
endfunction

function automatic void cache_sample(longint c);
  if (apb_psel && apb_penable && apb_pready && apb_pwrite && apb_paddr == REG_RETAIN_CTRL &&
      apb_pstrb[0])
    enable_write_at = c;
  for (int s = 0; s < 2; s++) begin
    if (sch_rd_cmd_valid[s] === 1'b1) command_log[s].push_back(c);
    if (sch_rd_data_valid[s] === 1'b1) return_log[s].push_back(c);
    if (sch_wr_cmd_valid[s] === 1'b1) write_log[{sch_wr_cmd_addr[s], s[0]}].push_back(c);
    if (cache_lookup_w[s] === 1'b1) begin
      lookup_rec_t r;
      r.cycle = c;
      r.line  = {cache_line_w[s], s[0]};
      r.id    = cache_id_w[s];
      r.hit   = (cache_hit_w[s] === 1'b1);
      lookup_log[s].push_back(r);
    end
  end
endfunction

function automatic int hits_of(bit [33:0] line);
  return ret_served_of(line[0], line[33:1]);
endfunction

function automatic int lookups_of(bit [33:0] line);
  int s = line[0];
  int n = 0;
  for (int i = 0; i < lookup_log[s].size(); i++) if (lookup_log[s][i].line == line) n++;
  return n;
endfunction

function automatic int reads_of(bit [33:0] line);
  return rd_cmd_count.exists(line) ? rd_cmd_count[line] : 0;
endfunction

function automatic int writes_of(bit [33:0] line);
  return wr_cmd_count.exists(line) ? wr_cmd_count[line] : 0;
endfunction

// The first lookup of a line at or after a cycle
function automatic bit lookup_after(bit [33:0] line, longint since, output lookup_rec_t r);
  int s = line[0];
  bit found = 0;
  for (int i = lookup_log[s].size() - 1; i >= 0; i--) begin
    if (lookup_log[s][i].cycle < since) break;
    if (lookup_log[s][i].line == line) begin
      r     = lookup_log[s][i];
      found = 1;
    end
  end
  return found;
endfunction

// DRAM reads of a pipeline sent by cycle c and not yet returned before it
function automatic int reads_outstanding(int sub, longint c);
  int n = 0;
  for (int i = 0; i < command_log[sub].size(); i++) if (command_log[sub][i] <= c) n++;
  for (int i = 0; i < return_log[sub].size(); i++) if (return_log[sub][i] < c) n--;
  return n;
endfunction

function automatic int commands_between(int sub, longint from, longint upto);
  int n = 0;
  for (int i = 0; i < command_log[sub].size(); i++)
    if (command_log[sub][i] >= from && command_log[sub][i] < upto) n++;
  return n;
endfunction

// ============================================================================
// Helpers
// ============================================================================

localparam int SERVED = 1;
localparam int FROM_DRAM = 0;
localparam int CACHE_LINES = 16;

// A whole-line read of a line that is not in the engine, which the cache
// either serves or sends to the scheduler, as want says
task automatic read_expect(bit [39:0] l, int want, string what, output axi_burst r);
  bit [33:0] idx = l[39:6];
  int        reads = reads_of(idx);
  int        hits = hits_of(idx);
  r = rd_line(l);
  axi_read(r);
  wait_burst(r);
  check_outcome(idx, reads, hits, want, what);
endtask

task automatic amo_expect(amo_exp e, int want, string what);
  bit [33:0] idx = e.addr[39:6];
  int        reads = reads_of(idx);
  int        hits = hits_of(idx);
  amo_send(e);
  wait_amo(e);
  check_outcome(idx, reads, hits, want, what);
endtask

function automatic void check_outcome(bit [33:0] idx, int reads, int hits, int want, string what);
  int  new_reads = reads_of(idx) - reads;
  int  new_hits = hits_of(idx) - hits;
  bit  served = (new_hits == 1 && new_reads == 0);
  bit  dram = (new_hits == 0 && new_reads == 1);
  if (want == SERVED && !served)
    fail($sformatf("%s, line %h: %0d read commands and %0d hits, expected served by the cache", what,
                   idx, new_reads, new_hits));
  if (want == FROM_DRAM && !dram)
    fail($sformatf("%s, line %h: %0d read commands and %0d hits, expected one DRAM read", what,
                   idx, new_reads, new_hits));
endfunction

// Ops of one context turn on a line that is not in the engine, n of them
// sent back to back so that they share one fill. Failed compares leave the
// line clean and adds make it dirty.
task automatic make_hot(bit [39:0] l, bit dirty, int n = 2);
  bit [33:0] idx = l[39:6];
  lval_t     v = model.get(idx).current();
  int        writes = writes_of(idx);
  amo_exp    ops[$];
  for (int k = 0; k < n; k++) begin
    bit [39:0] a = l + 40'(8 * k);
    amo_exp    e;
    if (dirty) e = amo_op(OP_ADD, 3, a, 128'(k + 1));
    else e = amo_op(OP_CAS, 3, a, ~128'(v.data >> (8 * int'(a[5:0]))), 128'(k + 5));
    amo_send(e);
    ops.push_back(e);
  end
  foreach (ops[k]) wait_amo(ops[k]);
  settle(l, writes, dirty);
endtask

// Until a dirty line's write-back has completed, so that the next request
// of the line misses the tracker
task automatic settle(bit [39:0] l, int writes, bit dirty);
  bit [33:0] idx = l[39:6];
  longint    t0 = cycle;
  if (dirty) begin
    while (writes_of(idx) == writes && cycle - t0 < wb_delay_now + 300) @(cycle_done);
    if (writes_of(idx) == writes) fail($sformatf("dirty line %h was never written back", idx));
  end
  wait_cycles(4);
  while (sched[idx[0]].line_busy.exists(idx)) @(cycle_done);
  wait_cycles(8);
endtask

// Register counts against those of the observation point since reset, with
// the engine idle
task automatic check_counters(string when);
  int unsigned lookups[2];
  int unsigned hits[2];
  retain_counters(lookups, hits);
  for (int s = 0; s < 2; s++) begin
    longint want_lookups = ret_lookups[s] - ret_lookups_at_reset[s];
    longint want_hits = ret_served[s] - ret_served_at_reset[s];
    if (longint'(lookups[s]) != want_lookups || longint'(hits[s]) != want_hits)
      fail($sformatf("%s: RETAIN_LOOKUP%0d %0d and RETAIN_HIT%0d %0d, the observation point showed %0d and %0d",
                     when, s, lookups[s], s, hits[s], want_lookups, want_hits));
  end
endtask

// Cycles from a call to the event it leads to, in an idle engine
function automatic longint first_lookup_cycle(bit [33:0] line, longint since);
  lookup_rec_t r;
  if (!lookup_after(line, since, r)) return -1;
  return r.cycle;
endfunction

// ============================================================================
// A line released clean and hit again
// ============================================================================

// Each round makes a fresh line hot in each pipeline with failed compares,
// then reads it, runs an add on it and reads it after the add's write-back.
// Every request after the first residency must be served. In the last
// round MIN_OPS is 3, and a line with two ops per turn is not retained.
task automatic t_retain_hit_again();
  int       want_lookups[2] = '{0, 0};
  int       want_hits[2] = '{0, 0};
  axi_burst r;
  set_fixed_latency(80, 40);
  retain_setup(1, 2);
  for (int round = 0; round < 4; round++) begin
    int min_ops = (round == 3) ? 3 : 2;
    if (round == 3) retain_setup(1, 3);
    for (int p = 0; p < 2; p++) begin
      bit [39:0] l = fresh_line(p);
      bit [33:0] idx = l[39:6];
      amo_exp    e;

      // First residency from DRAM, hot and clean
      make_hot(l, 0, min_ops + round % 2);
      want_lookups[p]++;
      if (reads_of(idx) != 1 || hits_of(idx) != 0 || writes_of(idx) != 0)
        fail($sformatf("line %h made hot: %0d reads, %0d hits, %0d writes, expected 1, 0, 0", idx,
                       reads_of(idx), hits_of(idx), writes_of(idx)));

      // Second residency, a read
      read_expect(l, SERVED, "read of a line released clean", r);
      want_lookups[p]++;
      want_hits[p]++;

      // Third, an add, written back after WB_DELAY
      e = amo_op(OP_ADD, 3, l + 40'(8 * (round + 1)), 128'h1234_5678 + 128'(round));
      amo_expect(e, SERVED, "add on a line released clean");
      want_lookups[p]++;
      want_hits[p]++;
      settle(l, 0, 1);
      if (writes_of(idx) != 1) fail($sformatf("line %h written %0d times", idx, writes_of(idx)));

      // Fourth, a read of the value the write-back left
      read_expect(l, SERVED, "read after the write-back of a served add", r);
      want_lookups[p]++;
      want_hits[p]++;
      if (reads_of(idx) != 1) fail($sformatf("line %h read %0d times from DRAM", idx, reads_of(idx)));
    end
  end

  // A turn below MIN_OPS leaves nothing behind
  for (int p = 0; p < 2; p++) begin
    bit [39:0] l = fresh_line(p);
    make_hot(l, 0, 2);
    read_expect(l, FROM_DRAM, "read of a line whose turn was below MIN_OPS", r);
    want_lookups[p] += 2;
  end

  // With MIN_OPS 0 one op makes a turn hot, but a lone read and the
  // write-back of a lone read's correction never enter a context, so they
  // never allocate. MIN_OPS 1 is checked with one op as well.
  retain_setup(1, 0);
  for (int p = 0; p < 2; p++) begin
    bit [39:0] lone = fresh_line(p);
    bit [39:0] fixed = fresh_line(p);
    bit [39:0] one = fresh_line(p);
    read_expect(lone, FROM_DRAM, "lone read at MIN_OPS 0", r);
    read_expect(lone, FROM_DRAM, "read after a lone read at MIN_OPS 0", r);
    sched[p].force_err[fixed[39:6]] = ERR_DEVICE;
    read_expect(fixed, FROM_DRAM, "corrected lone read at MIN_OPS 0", r);
    settle(fixed, 0, 1);
    read_expect(fixed, FROM_DRAM, "read after a lone read's correction was written back, MIN_OPS 0", r);
    make_hot(one, 0, 1);
    read_expect(one, SERVED, "read after a turn of one op at MIN_OPS 0", r);
    want_lookups[p] += 6;
    want_hits[p]++;
  end
  retain_setup(1, 1);
  for (int p = 0; p < 2; p++) begin
    bit [39:0] one = fresh_line(p);
    make_hot(one, 0, 1);
    read_expect(one, SERVED, "read after a turn of one op at MIN_OPS 1", r);
    want_lookups[p] += 2;
    want_hits[p]++;
  end

  wait_idle();
  begin
    int unsigned lookups[2];
    int unsigned hits[2];
    retain_counters(lookups, hits);
    for (int s = 0; s < 2; s++) begin
      $display("pipe %0d: RETAIN_LOOKUP %0d, RETAIN_HIT %0d, expected %0d and %0d", s, lookups[s],
               hits[s], want_lookups[s], want_hits[s]);
      if (lookups[s] != int'(want_lookups[s]) || hits[s] != int'(want_hits[s]))
        fail($sformatf("pipe %0d counters %0d lookups and %0d hits, expected %0d and %0d", s,
                       lookups[s], hits[s], want_lookups[s], want_hits[s]));
    end
  end
  check_counters("end of test");
  finish_test();
endtask

// ============================================================================
// Writes through the cache
// ============================================================================

// One residency of a kind on a line that is not in the engine, written back
// at once because WB_DELAY is 0
//   0  one or two atomics of ops that always write
//   1  a narrow partial write
//   2  a full write, which needs no read
//   3  a partial write and an atomic together
task automatic write_residency(bit [39:0] l, int kind);
  bit [33:0] idx = l[39:6];
  int        writes = writes_of(idx);
  int        reads = reads_of(idx);
  int        hits = hits_of(idx);
  int        lookups = lookups_of(idx);
  int        size = $urandom_range(0, 5);
  bit [39:0] a = l + 40'($urandom_range(0, 64 / (1 << size) - 1) * (1 << size));
  amo_exp    e1 = write_amo(l);
  amo_exp    e2 = write_amo(l);
  axi_burst  w = wr_bytes(a, size, gen.rand_line());
  case (kind)
    0: begin
      amo_send(e1);
      if ($urandom_range(0, 1)) amo_send(e2);
    end
    1: axi_write(w);
    2: axi_write(wr_full(l, gen.rand_line()));
    default: begin
      axi_write(w);
      amo_send(e1);
    end
  endcase
  wait_idle();
  settle(l, writes, 1);

  // A request that missed the first write-back makes a second residency
  wait_cycles(30);
  while (sched[idx[0]].line_busy.exists(idx)) @(cycle_done);
  if (reads_of(idx) != reads)
    fail($sformatf("residency kind %0d of line %h went to DRAM", kind, idx));
  if (kind == 2 && lookups_of(idx) != lookups)
    fail($sformatf("full write to line %h looked up the cache", idx));
  if (kind != 2 && (hits_of(idx) == hits || hits_of(idx) - hits != writes_of(idx) - writes))
    fail($sformatf("residency kind %0d of line %h: %0d hits and %0d write-backs", kind, idx,
                   hits_of(idx) - hits, writes_of(idx) - writes));
endtask

// An atomic that makes its line dirty whatever the old value
function automatic amo_exp write_amo(bit [39:0] l);
  int        op = $urandom_range(0, 9);
  int        size;
  bit [39:0] a;
  if (op == 9) op = OP_FADD;
  size = (op == OP_FADD) ? $urandom_range(2, 3) : $urandom_range(2, 4);
  a = l + 40'($urandom_range(0, 64 / (1 << size) - 1) * (1 << size));
  return amo_op(4'(op), 3'(size), a,
                (op == OP_FADD) ? 128'(gen.fp_value(size == 3)) :
                {$urandom(), $urandom(), $urandom(), $urandom()});
endfunction

task automatic t_retain_write_through();
  bit [39:0] lines[$];
  axi_burst  last_read[$];
  set_fixed_latency(60, 40);
  set_wb_delay(0);
  retain_setup(1, 2);
  gen.pct_illegal = 0;
  for (int i = 0; i < 8; i++) begin
    bit [39:0] l = fresh_line(i % 2);
    lines.push_back(l);
    make_hot(l, 1);
  end
  // Marks from round 4 on, set while no read is outstanding. A served
  // codeword decodes CLEAN under a mark as well.
  for (int round = 0; round < 8; round++) begin
    if (round == 4) begin
      set_mark(0, 3, 1);
      set_mark(1, 9, 1);
    end
    foreach (lines[i]) write_residency(lines[i], (round + i) % 4);
  end

  // Read back through AXI and by failed compares, which write nothing
  foreach (lines[i]) begin
    axi_burst  r;
    bit [39:0] a = lines[i] + 40'(8 * $urandom_range(0, 7));
    lval_t     v = model.get(a[39:6]).current();
    read_expect(lines[i], SERVED, "read back of a line written through", r);
    amo_expect(amo_op(OP_CAS, 3, a, ~128'(v.data >> (8 * int'(a[5:0]))), 128'd1), SERVED,
               "failed compare on a line written through");
    last_read.push_back(r);
  end
  finish_test();

  // The served data, the last codeword written and the DRAM agree
  foreach (lines[i]) begin
    bit [33:0] idx = lines[i][39:6];
    lval_t     dram = model.dram.value(idx);
    int        status;
    int        device;
    bit        marked;
    line_t     written;
    if (reads_of(idx) != 1) fail($sformatf("line %h read %0d times from DRAM", idx, reads_of(idx)));
    ecc_calls::decode_line(wr_cmd_data_last[idx], 0, 0, status, written, device, marked);
    if (model.dram.mem[idx] != wr_cmd_data_last[idx])
      fail($sformatf("DRAM of line %h is not the last codeword written", idx));
    if (dram.poison || dram.data != last_read[i].exp_data[0] || written != dram.data)
      fail($sformatf("line %h: DRAM, last codeword written and served read disagree", idx));
  end
  $display("write-through: %0d lines, %0d write-backs, %0d DRAM reads, %0d lookups and %0d hits",
           lines.size(), sched[0].n_wr + sched[1].n_wr, sched[0].n_rd + sched[1].n_rd,
           ret_lookups_in(0) + ret_lookups_in(1), ret_served_in(0) + ret_served_in(1));
endtask

// ============================================================================
// Replacement in LRU order
// ============================================================================

// Lines of the cache of one pipeline, least recently used first, as the
// testbench predicts them
bit [33:0] lru[$];

function automatic int lru_find(bit [33:0] line);
  foreach (lru[i]) if (lru[i] == line) return i;
  return -1;
endfunction

function automatic void lru_use(bit [33:0] line);
  int i = lru_find(line);
  if (i >= 0) lru.delete(i);
  lru.push_back(line);
endfunction

// A hot residency's write: an update when the line is held, else an
// allocation that replaces the least recently used line of a full cache
function automatic bit [33:0] lru_write(bit [33:0] line, output bit evicted);
  bit [33:0] victim = '0;
  evicted = 0;
  if (lru_find(line) < 0 && lru.size() == CACHE_LINES) begin
    victim  = lru.pop_front();
    evicted = 1;
  end
  lru_use(line);
  return victim;
endfunction

// Every line of the test read once: a line the prediction holds is served
// (a use), any other goes to DRAM
task automatic lru_check(bit [39:0] all[$], string when);
  axi_burst r;
  int       held = 0;
  foreach (all[i]) begin
    bit [33:0] idx = all[i][39:6];
    if (lru_find(idx) >= 0) begin
      read_expect(all[i], SERVED, $sformatf("%s, line predicted in the cache", when), r);
      lru_use(idx);
      held++;
    end else begin
      read_expect(all[i], FROM_DRAM, $sformatf("%s, line predicted replaced", when), r);
    end
  end
  if (held != lru.size()) fail($sformatf("%s: %0d of %0d predicted lines read", when, held, lru.size()));
endtask

// Same-cycle race of a victim's read and the write that replaces it. Rounds
// start the victim's read at cycle offsets from the replacing line's read
// data return, so that its lookup falls before, in and after the cycle of
// the cache write.
bit [39:0] race_victim;

task automatic race_read(int delay);
  wait_cycles(delay);
  axi_read(rd_line(race_victim));
endtask

task automatic t_retain_replace();
  bit [39:0] all[$];
  bit [39:0] n;
  bit [33:0] victim;
  bit        evicted;
  longint    t0;
  longint    to_fill;
  longint    to_write;
  longint    to_lookup;
  axi_burst  r;
  set_fixed_latency(60, 40);
  set_wb_delay(0);
  retain_setup(1, 2);

  // Sixteen hot lines fill the cache, clean and dirty in turn
  for (int i = 0; i < CACHE_LINES; i++) begin
    bit [39:0] l = fresh_line(0);
    all.push_back(l);
    make_hot(l, i % 2);
    void'(lru_write(l[39:6], evicted));
    if (evicted) fail("an allocation into a cache that was not full replaced a line");
  end

  // Served reads are uses, so the first two lines are no longer the oldest
  read_expect(all[0], SERVED, "read of the least recently used line", r);
  lru_use(all[0][39:6]);
  read_expect(all[3], SERVED, "read of a held line", r);
  lru_use(all[3][39:6]);

  // Three more hot lines replace three. The times from the ops of a hot
  // line to its read data return and to its write command are taken from
  // the last one.
  for (int i = 0; i < 3; i++) begin
    bit [39:0] l = fresh_line(0);
    bit [33:0] gone;
    all.push_back(l);
    t0 = cycle;
    make_hot(l, 1);
    to_fill  = rd_data_cycle[l[39:6]] - t0;
    to_write = wr_cmd_cycle[l[39:6]] - t0;
    gone = lru_write(l[39:6], evicted);
    $display("hot line %h replaces line %h", l[39:6], gone);
  end
  lru_check(all, "after 19 hot lines");

  // Time from a read call to its lookup
  t0 = cycle;
  read_expect(all[$], SERVED, "calibration read", r);
  lru_use(all[$][39:6]);
  to_lookup = first_lookup_cycle(all[$][39:6], t0) - t0;
  $display("calibration: %0d cycles from ops to read data return, %0d to write command, %0d from read to lookup",
           to_fill, to_write, to_lookup);
  if (to_lookup < 0) begin
    fail("the calibration read was not looked up, so the race cannot be timed");
    finish_test();
    return;
  end

  // The victim's read swept over the cycles after the replacing line's read
  // data return, for a replacing write-back and for a replacing retain write
  for (int dirty = 1; dirty >= 0; dirty--) begin
    int last_served = -1000;
    int first_missed = 1000;
    int served_after_miss = 0;
    for (int offset = 0; offset <= 20; offset++) begin
      longint      delay = to_fill + offset - to_lookup;
      lookup_rec_t lr;
      bit          hit;
      int          at;
      race_victim = {lru[0], 6'd0};
      victim      = lru[0];
      n           = fresh_line(0);
      all.push_back(n);
      t0 = cycle;
      fork
        begin
          if (delay < 0) wait_cycles(int'(-delay));
          make_hot(n, dirty);
        end
        race_read((delay > 0) ? int'(delay) : 0);
      join
      wait_idle();
      if (!lookup_after(victim, t0, lr)) begin
        fail($sformatf("offset %0d: no lookup of the victim %h", offset, victim));
        continue;
      end
      hit = lr.hit;
      at  = int'(lr.cycle - rd_data_cycle[n[39:6]]);
      if (dirty)
        $display("race: victim %h looked up %0d cycles after the fill and %0d from the write command of %h, %s",
                 victim, at, lr.cycle - wr_cmd_cycle[n[39:6]], n[39:6], hit ? "served" : "sent to DRAM");
      else
        $display("race: victim %h looked up %0d cycles after the fill of %h, which ends clean, %s",
                 victim, at, n[39:6], hit ? "served" : "sent to DRAM");
      if (hit) begin
        lru_use(victim);
        if (at > last_served) last_served = at;
        if (first_missed < at) served_after_miss++;
      end else if (at < first_missed) begin
        first_missed = at;
      end
      if (lru_write(n[39:6], evicted) != victim && !hit)
        fail($sformatf("offset %0d: the victim %h missed, but the prediction replaces another line", at,
                       victim));

      // The victim's state at once: held after a served read, replaced after a miss
      read_expect(race_victim, hit ? SERVED : FROM_DRAM, $sformatf("victim after the race at %0d", at), r);
      if (hit) lru_use(victim);
    end
    $display("MEASURED victim read against a replacing %s: served up to %0d cycles after the replacing fill, sent to DRAM from %0d",
             dirty ? "write-back" : "retain write", last_served, first_missed);
    if (dirty)
      $display("MEASURED the same from the replacing write command: served up to %0d cycles, sent to DRAM from %0d",
               last_served - (to_write - to_fill), first_missed - (to_write - to_fill));
    if (last_served < 0 || first_missed > 20)
      fail($sformatf("the sweep did not cross the replacing %s", dirty ? "write-back" : "retain write"));
    if (served_after_miss > 0)
      fail($sformatf("%0d victim reads were served later than one that missed", served_after_miss));
  end
  lru_check(all, "end of test");
  finish_test();
endtask

// ============================================================================
// A served read behind back-to-back read returns
// ============================================================================

// K atomics to fresh lines of pipeline 0 have their returns forced into K
// consecutive cycles. A read of a retained line is timed so that its
// codeword reaches the decoder at offsets across that train, then three
// reads of retained lines in consecutive cycles. A read's wait is its
// lookup-to-RVALID time less that of a served read in an idle engine, and
// each read must be looked up once.
task automatic t_retain_return_wait();
  int        k_reads = 32;
  bit [39:0] hots[3];
  bit [39:0] hot;
  bit [33:0] hot_idx;
  int        n_reads = 0;
  axi_burst  r;
  longint    t0;
  int        base;
  int        decode_to_r;
  int        to_lookup;
  int        worst_wait = 0;
  int        worst_margin = -1000;
  int        outstanding_at_worst = 0;
  int        waited = 0;
  set_fixed_latency(100, 40);
  foreach (sched[s]) begin
    sched[s].rd_credits = 128;
    sched[s].wr_credits = 64;
  end
  apply_reset(3);
  set_backpressure(100);
  set_wb_delay(0);
  retain_setup(1, 2);
  foreach (hots[h]) begin
    hots[h] = fresh_line(0);
    make_hot(hots[h], 0);
  end
  hot     = hots[0];
  hot_idx = hot[39:6];

  // Served read and DRAM read in an idle engine
  t0 = cycle;
  read_expect(hot, SERVED, "served read in an idle engine", r);
  to_lookup = int'(first_lookup_cycle(hot_idx, t0) - t0);
  base = int'(r.t_done - first_lookup_cycle(hot_idx, t0));
  begin
    bit [39:0] l = fresh_line(0);
    read_expect(l, FROM_DRAM, "lone read in an idle engine", r);
    decode_to_r = int'(r.t_done - rd_data_cycle[l[39:6]]);
  end
  $display("idle engine: lookup to RVALID %0d cycles for a served read, read data return to RVALID %0d, read call to lookup %0d",
           base, decode_to_r, to_lookup);
  if (to_lookup < 0) begin
    fail("the calibration read was not looked up, so the wait cannot be measured");
    finish_test();
    return;
  end

  // One served read per round, then three in consecutive cycles
  for (int phase = 0; phase < 2; phase++) begin
    int n_served = phase ? 3 : 1;
    for (int offset = -3; offset <= k_reads + 2; offset += phase ? 3 : 1) begin
      amo_exp   ops[$];
      axi_burst reads[$];
      longint   t_due = cycle + 100;
      longint   want_decoder = t_due + 1 + offset;
      longint   t_call = want_decoder - (base - decode_to_r) - to_lookup;
      for (int i = 0; i < k_reads; i++) begin
        bit [39:0] l = fresh_line(0);
        amo_exp    e = amo_op(OP_ADD, 3, l + 40'd8, 128'd1);
        sched[0].due_at[l[39:6]] = t_due;
        amo_send(e);
        ops.push_back(e);
      end
      while (cycle < t_call) @(cycle_done);
      t0 = cycle;
      for (int h = 0; h < n_served; h++) begin
        reads.push_back(gen.read_burst(8'(h + 1), hots[h], 0, 6, BURST_INCR));
        axi_read(reads[h]);
      end

      // Misses behind them that want read commands while they wait
      wait_cycles(2);
      for (int i = 0; i < 4; i++) begin
        amo_exp e = amo_op(OP_ADD, 3, fresh_line(0) + 40'd16, 128'd2);
        amo_send(e);
        ops.push_back(e);
      end
      foreach (reads[h]) wait_burst(reads[h]);
      foreach (ops[i]) wait_amo(ops[i]);
      wait_idle();
      wait_cycles(60);

      for (int h = 0; h < n_served; h++) begin
        bit [33:0]   idx = hots[h][39:6];
        lookup_rec_t lr;
        int          lookups = 0;
        int          waited_here;
        int          outstanding;
        int          in_window;
        for (int i = 0; i < lookup_log[0].size(); i++)
          if (lookup_log[0][i].line == idx && lookup_log[0][i].cycle >= t0) lookups++;
        if (!lookup_after(idx, t0, lr) || !lr.hit) begin
          fail($sformatf("offset %0d: the read of retained line %h was not served", offset, idx));
          continue;
        end
        if (lookups != 1)
          fail($sformatf("offset %0d: one read of line %h looked up %0d times", offset, idx, lookups));
        waited_here = int'(reads[h].t_done - lr.cycle) - base;
        outstanding = reads_outstanding(0, lr.cycle);
        in_window   = commands_between(0, lr.cycle + base - decode_to_r, reads[h].t_done - decode_to_r);
        if (verbose)
          $display("offset %0d read %0d: lookup %0d, returns %0d to %0d, wait %0d, %0d reads outstanding, %0d commands while waiting",
                   offset, h, lr.cycle, t_due + 1, t_due + k_reads, waited_here, outstanding, in_window);
        n_reads++;
        if (waited_here > 0) waited++;
        if (waited_here > worst_wait) begin
          worst_wait = waited_here;
          outstanding_at_worst = outstanding;
        end
        if (waited_here - outstanding > worst_margin) worst_margin = waited_here - outstanding;
        if (waited_here > outstanding || waited_here > 127)
          fail($sformatf("offset %0d: served codeword of line %h waited %0d cycles with %0d DRAM reads outstanding at its lookup",
                         offset, idx, waited_here, outstanding));
        if (in_window > 0)
          fail($sformatf("offset %0d: %0d read commands sent while the served codeword of line %h waited",
                         offset, in_window, idx));
      end
    end
  end
  $display("MEASURED served reads beside %0d back-to-back read returns: worst wait %0d cycles with %0d DRAM reads outstanding at its lookup, %0d of %0d reads waited",
           k_reads, worst_wait, outstanding_at_worst, waited, n_reads);
  measured("wait of a served codeword less one cycle per DRAM read outstanding at its lookup, worst",
           real'(worst_margin), "cycles", "<= 0", worst_margin <= 0);
  if (worst_wait == 0) fail("no served codeword waited for a read data return");
  finish_test();
endtask

// ============================================================================
// Patrol reads of retained lines with DRAM faults
// ============================================================================

// Sixteen clean hot lines fill the cache of pipeline 0 and are each served
// once. The DRAM copy of the oldest gets a single-device error and that of
// another two failed devices, and the patrol reads both. The corrected line
// is written back, which also writes its entry, so a new hot line then
// replaces the second oldest. The uncorrectable line is logged and its
// retained codeword written over the DRAM copy. It is served clean, and once
// the cache is disabled its DRAM read is clean too.
task automatic patrol_one(bit [33:0] idx);
  int events = n_err_events;
  int accepted = scrub_accepted.exists(idx) ? scrub_accepted[idx] : 0;
  set_patrol(idx, idx, 40);
  patrol_enable(1);
  while (!scrub_accepted.exists(idx) || scrub_accepted[idx] == accepted) @(cycle_done);
  patrol_enable(0);
  while (n_err_events == events) @(cycle_done);
  wait_idle();
  wait_cycles(20);
  while (sched[idx[0]].line_busy.exists(idx)) @(cycle_done);
  wait_cycles(8);
endtask

// The repair of a line after an uncorrectable patrol read: shown at the
// observation point, then one write-back, its codeword clean with the
// retained data, and the DRAM copy good once it completes
task automatic expect_repair(bit [39:0] l, int writes, lval_t kept);
  bit [33:0] idx = l[39:6];
  longint    t0 = cycle;
  while (writes_of(idx) == writes && cycle - t0 < 1000) @(cycle_done);
  while (sched[idx[0]].line_busy.exists(idx)) @(cycle_done);
  wait_cycles(4);
  if (ret_repaired.size() == 0 || ret_repaired[$] != idx)
    fail($sformatf("line %h: its uncorrectable patrol read was not shown as repaired", idx));
  if (writes_of(idx) != writes + 1) begin
    fail($sformatf("line %h: %0d write commands after its uncorrectable patrol read, expected the repaired write-back",
                   idx, writes_of(idx) - writes));
    return;
  end
  begin
    int    status;
    int    device;
    bit    marked;
    line_t data;
    ecc_calls::decode_line(wr_cmd_data_last[idx], 0, 0, status, data, device, marked);
    if (status != DEC_CLEAN || data != kept.data)
      fail($sformatf("line %h: the repaired write-back decodes %0d, %s the retained data", idx, status,
                     (data == kept.data) ? "with" : "without"));
  end
  if (model.dram.is_corrupt(idx)) fail($sformatf("line %h: DRAM copy still faulty after the repaired write-back", idx));
endtask

task automatic t_retain_patrol();
  bit [39:0] all[$];
  bit [39:0] ce_line;
  bit [39:0] ue_line;
  bit [33:0] ce_idx;
  bit [33:0] ue_idx;
  int        ce_dev = $urandom_range(0, 9);
  int        lookups;
  bit        evicted;
  cw_t       ue_cw;
  lval_t     ue_kept;
  axi_burst  r;
  set_fixed_latency(60, 40);
  set_wb_delay(0);
  retain_setup(1, 2);
  for (int i = 0; i < CACHE_LINES; i++) begin
    bit [39:0] l = fresh_line(0);
    all.push_back(l);
    make_hot(l, 0);
    void'(lru_write(l[39:6], evicted));
  end
  // Every line served once, oldest first, which keeps the order
  lru_check(all, "before the faults");
  ce_line = all[0];
  ue_line = all[5];
  ce_idx  = ce_line[39:6];
  ue_idx  = ue_line[39:6];

  // Faults in the DRAM copies only. The corrected one decodes to the same
  // data, so the model is told of the uncorrectable one alone.
  ue_kept = model.get(ue_idx).current();
  model.dram.mem[ce_idx] = model.dram.read(ce_idx) ^ sched[0].device_error(ce_dev, 0);
  if (!sched[0].corrupt_line(ue_idx)) fail($sformatf("line %h could not be made uncorrectable", ue_idx));
  ue_cw = model.dram.mem[ue_idx];
  if (decode_status(ce_line, model.dram.mem[ce_idx]) != DEC_CORRECTED)
    fail("the single-device error does not decode as CORRECTED");
  if (decode_status(ue_line, ue_cw) != DEC_UE) fail("the two-device error does not decode as UE");

  // Patrol of the corrected line: a DRAM read, never a lookup, and a write-back
  lookups = ret_lookups_in(0);
  patrol_one(ce_idx);
  if (reads_of(ce_idx) != 2) fail($sformatf("patrol of line %h: %0d DRAM reads in all", ce_idx, reads_of(ce_idx)));
  if (writes_of(ce_idx) != 1) fail($sformatf("corrected line %h written back %0d times", ce_idx, writes_of(ce_idx)));
  if (ret_lookups_in(0) != lookups) fail("a patrol read was looked up in the cache");
  if (rm_ce[0][ce_dev] != 1 || rm_log.size() != 1 || !rm_log[0].patrol || rm_log[0].ue)
    fail($sformatf("after the corrected patrol read: CE count %0d of device %0d, %0d records",
                   rm_ce[0][ce_dev], ce_dev, rm_log.size()));
  lru_use(ce_idx);

  // Patrol of the uncorrectable line: logged, repaired from the cache and
  // written back, which is a use of its entry
  patrol_one(ue_idx);
  expect_repair(ue_line, 0, ue_kept);
  lru_use(ue_idx);
  if (reads_of(ue_idx) != 2) fail($sformatf("patrol of line %h: %0d DRAM reads in all", ue_idx, reads_of(ue_idx)));
  if (ret_lookups_in(0) != lookups) fail("a patrol read was looked up in the cache");
  if (rm_ue[0] != 1 || rm_log.size() != 2 || !rm_log[1].patrol || !rm_log[1].ue)
    fail($sformatf("after the uncorrectable patrol read: UE count %0d, %0d records", rm_ue[0],
                   rm_log.size()));
  read_counters();
  log_pop_all();

  // The corrected line's write-back was a use, so the second oldest goes
  begin
    bit [39:0] l = fresh_line(0);
    bit [33:0] gone;
    all.push_back(l);
    make_hot(l, 0);
    gone = lru_write(l[39:6], evicted);
    if (gone != all[1][39:6]) fail("the prediction does not replace the second oldest line");
  end
  lru_check(all, "after the patrol reads");

  // Served reads of the repaired line return the retained data, CLEAN
  for (int i = 0; i < 3; i++) begin
    read_expect(ue_line, SERVED, "read of a retained line after its repair", r);
    lru_use(ue_idx);
    if (r.exp_poison[0] || r.exp_data[0] != ue_kept.data)
      fail("the served read was not predicted as the retained data");
  end
  begin
    lval_t v = model.get(ue_idx).current();
    amo_expect(amo_op(OP_CAS, 3, ue_line + 40'd24, ~128'(v.data[255:192]), 128'd0), SERVED,
               "failed compare on a retained line after its repair");
  end

  // A scrub is not counted toward MIN_OPS: a failed compare and a scrub in
  // one turn leave the line unretained, two compares and a scrub retain it
  set_fixed_latency(300, 40);
  for (int k = 1; k <= 2; k++) begin
    bit [39:0] l = fresh_line(0);
    bit [33:0] idx = l[39:6];
    lval_t     v = model.get(idx).current();
    amo_exp    ops[$];
    for (int i = 0; i < k; i++) begin
      amo_exp e = amo_op(OP_CAS, 3, l + 40'(8 * i), ~128'(v.data >> (64 * i)), 128'd9);
      amo_send(e);
      ops.push_back(e);
    end
    while (!sched[0].line_busy.exists(idx)) @(cycle_done);
    set_patrol(idx, idx, 1);
    patrol_enable(1);
    while (!scrub_accepted.exists(idx)) @(cycle_done);
    patrol_enable(0);
    if (rd_data_cycle.exists(idx)) fail($sformatf("the scrub of line %h came after its fill", idx));
    foreach (ops[i]) wait_amo(ops[i]);
    settle(l, 0, 0);
    read_expect(l, (k == 2) ? SERVED : FROM_DRAM,
                $sformatf("read after a turn of %0d compare%s and a scrub at MIN_OPS 2", k, (k == 2) ? "s" : ""), r);
  end
  set_fixed_latency(60, 40);

  // With the cache disabled the repaired DRAM copy is read, clean
  retain_setup(0, 2);
  read_expect(ue_line, FROM_DRAM, "read of the repaired line with the cache disabled", r);
  if (r.exp_poison[0] || r.exp_data[0] != ue_kept.data)
    fail("the DRAM read of the repaired line was not predicted as the retained data");
  wait_idle();
  read_counters();
  if (rm_ue[0] != 1) fail($sformatf("UE_COUNT0 is %0d after the demand read, expected 1", rm_ue[0]));
  log_pop_all();
  check_counters("end of test");
  finish_test();
endtask

// ============================================================================
// Repair of a retained line whose DRAM copy failed
// ============================================================================

// A hot line of pipeline 1 is retained and its DRAM copy takes two failed
// devices. A read before the patrol is served with the retained data. The
// patrol read is uncorrectable and logged with the patrol source, and the
// retained codeword is written over the DRAM copy. Sixteen other hot lines
// then replace the line in the cache, and its next read comes from DRAM,
// clean and with the retained data.
task automatic t_retain_repair();
  bit [39:0] l = fresh_line(1);
  bit [33:0] idx = l[39:6];
  lval_t     kept;
  int        events;
  bit [31:0] d1;
  bit [31:0] d0;
  axi_burst  r;
  set_fixed_latency(60, 40);
  set_wb_delay(0);
  retain_setup(1, 2);
  make_hot(l, 1);
  read_expect(l, SERVED, "read of the hot line", r);
  kept = model.get(idx).current();

  // Two failed devices in the DRAM copy, seen only by the patrol
  if (!sched[1].corrupt_line(idx)) fail($sformatf("line %h could not be made uncorrectable", idx));
  if (decode_status(l, model.dram.read(idx)) != DEC_UE) fail("the DRAM copy does not decode as UE");
  read_expect(l, SERVED, "read of the retained line with its DRAM copy failed", r);
  if (r.exp_poison[0] || r.exp_data[0] != kept.data)
    fail("the served read was not predicted as the retained data");
  if (model.n_lost_served != 1) fail($sformatf("the model saw %0d served reads of a failed line", model.n_lost_served));

  // Patrol read, event, repair and write-back
  events = n_err_events;
  patrol_one(idx);
  expect_repair(l, 1, kept);
  if (n_err_events != events + 1) fail($sformatf("%0d error events from the patrol read", n_err_events - events));
  if (rm_ue[1] != 1 || rm_log.size() != 1 || !rm_log[0].ue || !rm_log[0].patrol || rm_log[0].line != idx)
    fail($sformatf("after the patrol read: UE_COUNT1 %0d, %0d records", rm_ue[1], rm_log.size()));
  if (model.n_repairs != 1) fail($sformatf("%0d patrol reads repaired", model.n_repairs));

  // Sixteen new hot lines replace the line
  for (int i = 0; i < CACHE_LINES; i++) make_hot(fresh_line(1), 0);
  events = n_err_events;
  read_expect(l, FROM_DRAM, "read of the repaired line after it left the cache", r);
  if (r.exp_poison[0] || r.exp_data[0] != kept.data)
    fail("the DRAM read of the repaired line was not predicted as the retained data");
  wait_idle();
  wait_cycles(20);
  if (n_err_events != events) fail("the DRAM read of the repaired line raised an error event");

  // The log still shows the patrol record
  read_counters();
  if (rm_ue[1] != 1) fail($sformatf("UE_COUNT1 is %0d, expected 1", rm_ue[1]));
  reg_rd(REG_LOG_DATA1, d1);
  reg_rd(REG_LOG_DATA0, d0);
  if (!d1[31] || !d1[16] || !d1[17] || d0 != idx[31:0] || d1[1:0] != idx[33:32])
    fail($sformatf("log head reads %h %h, expected the patrol UE of line %h", d1, d0, idx));
  log_pop_all();
  check_counters("end of test");
  finish_test();
endtask

// ============================================================================
// Random traffic with DRAM faults under retained lines
// ============================================================================

// Atomics, partial and full writes and reads go to a block of lines and to
// lines spread over both pipelines, more than the caches hold, with the
// cache on and the patrol walking the block at a short interval. DRAM copies
// of block lines lose two devices in two ways. Every 50 to 200 cycles one
// fails that was served in the last 200 cycles and had no request in the
// last 40, so that it is most likely retained and out of the tracker. Such
// a line is served with its retained data, repaired by the patrol, read from
// DRAM uncorrectable once it has left the cache, or written first. And one
// scrub in three of a line served in the last 300 cycles fails its line as
// it is accepted, ahead of its read command, so that most of these patrol
// reads are repaired. The walk passes the block twice more after the
// traffic.
bit repair_traffic_done = 0;

function automatic bit recently_served(bit [33:0] idx, int span);
  int p = idx[0];
  return ret_last_hit[p].exists(idx[33:1]) && cycle - ret_last_hit[p][idx[33:1]] <= span;
endfunction

function automatic bit fault_served_line(bit [39:0] block, int n);
  int start = $urandom_range(0, n - 1);
  for (int k = 0; k < n; k++) begin
    bit [39:0] a = block + 40'(64 * ((start + k) % n));
    bit [33:0] idx = a[39:6];
    if (!recently_served(idx, 200) || model.get(idx).last_acc + 40 > cycle) continue;
    if (sched[idx[0]].corrupt_line(idx)) return 1;
  end
  return 0;
endfunction

task automatic t_rand_retain_repair();
  line_pool  p = new();
  line_pool  spread = new();
  bit [39:0] block = fresh_line(0);
  bit [33:0] lo = block[39:6];
  int        hot = hot_set(12);
  int        ivl = 6;
  int        faults = 0;
  int        scrub_faults = 0;
  int        lost_end = 0;
  bit [31:0] passes;
  longint    t0;
  void'($value$plusargs("PATROL_IVL=%d", ivl));
  p.block(block, hot);
  spread.spread(pool_size(40), 0);
  foreach (spread.lines[i]) p.lines.push_back(spread.lines[i]);
  set_backpressure(85);
  set_errors(10, 20, 0);
  set_patrol(lo, lo + 34'(hot - 1), ivl);
  patrol_enable(1);
  repair_traffic_done = 0;
  fork
    begin
      run_random(n_ops, p, 30, 30);
      repair_traffic_done = 1;
    end
    begin
      while (!repair_traffic_done) begin
        wait_cycles($urandom_range(50, 200));
        if (repair_traffic_done) break;
        if (fault_served_line(block, hot)) faults++;
        log_pop_all(4);
      end
    end
    begin
      while (!repair_traffic_done) begin
        @(cycle_done);
        if (scrub_last_at == cycle && recently_served(scrub_last_line, 300) && $urandom_range(0, 2) == 0 &&
            sched[scrub_last_line[0]].corrupt_line(scrub_last_line))
          scrub_faults++;
      end
    end
  join
  wait_idle();
  set_errors(0, 0, 0);

  // Two more passes of the walk over the block, bounded in cycles
  reg_rd(REG_PATROL_PASSES, passes);
  begin
    bit [31:0] first = passes;
    t0 = cycle;
    while (passes < first + 2 && cycle - t0 < 20000) begin
      wait_cycles(100);
      reg_rd(REG_PATROL_PASSES, passes);
      log_pop_all(4);
    end
    if (passes < first + 2) fail($sformatf("the walk made %0d passes after the traffic", passes - first));
  end
  patrol_enable(0);
  wait_idle();
  foreach (model.lines[l]) if (model.lines[l].lost) lost_end++;
  $display("repair: %0d DRAM copies failed at random and %0d at a scrub, %0d served reads and %0d DRAM reads of them, %0d repaired, %0d still failed at the end",
           faults, scrub_faults, model.n_lost_served, model.n_lost_fills, model.n_repairs, lost_end);
  $display("repair: %0d reads that may have joined either of two residencies, %0d answered as the earlier one",
           model.n_alternatives, model.n_alternatives_taken);
  if (faults + scrub_faults < 4) fail($sformatf("only %0d DRAM copies of served lines were failed", faults + scrub_faults));
  if (model.n_repairs == 0) fail("no patrol read was repaired");
  log_pop_all();
  read_counters();
  finish_test();
endtask

// ============================================================================
// Reset with lines retained and reads in flight
// ============================================================================

bit reset_traffic_stop = 0;

// A read served in this cycle or the one before, whose codeword is still
// being decoded
function automatic bit served_in_flight();
  for (int s = 0; s < 2; s++)
    if (lookup_log[s].size() > 0 && lookup_log[s][$].hit && lookup_log[s][$].cycle >= cycle - 1)
      return 1;
  return 0;
endfunction

function automatic bit dram_read_in_flight(int sub);
  sched_model m = sched[sub];
  foreach (m.line_busy[l]) if (!m.line_busy[l].is_write) return 1;
  return 0;
endfunction

task automatic reset_traffic(bit [39:0] hot[$], line_pool spread);
  while (!reset_traffic_stop) begin
    case ($urandom_range(0, 4))
      0, 1: axi_read(rd_line(hot[$urandom_range(0, hot.size() - 1)]));
      2: axi_read(rd_line(spread.pick()));
      3: amo_send(amo_op(OP_ADD, 3, spread.pick() + 40'(8 * $urandom_range(0, 7)), 128'd1));
      default: amo_send(amo_op(OP_ADD, 3, hot[$urandom_range(0, hot.size() - 1)] + 40'(8 * $urandom_range(0, 7)), 128'd1));
    endcase
    wait_cycles($urandom_range(0, 3));
    while (ar_q.size() > 4 || amo_q.size() > 4) @(cycle_done);
  end
endtask

task automatic t_retain_reset();
  bit [39:0] hot[$];
  line_pool  spread = new();
  axi_burst  r;
  int        served_resets = 0;
  set_wb_delay(8);
  spread.spread(24, 0);
  for (int i = 0; i < 12; i++) hot.push_back(fresh_line(i % 2));
  for (int round = 0; round < 3; round++) begin
    longint t0;
    bit     in_flight = 0;
    retain_setup(1, 2);
    foreach (hot[i]) make_hot(hot[i], i % 2);
    foreach (hot[i]) read_expect(hot[i], SERVED, "read of a hot line before the reset", r);

    // Reset once a served codeword and DRAM reads are in flight together
    reset_traffic_stop = 0;
    fork
      reset_traffic(hot, spread);
    join_none
    wait_cycles($urandom_range(20, 200));
    t0 = cycle;
    while (cycle - t0 < 3000) begin
      @(cycle_done);
      if (served_in_flight() && dram_read_in_flight(0) && dram_read_in_flight(1)) begin
        in_flight = 1;
        break;
      end
    end
    reset_traffic_stop = 1;
    if (in_flight) served_resets++;

    // One access of each kind in the first cycle after reset, a read of a
    // retained line and an atomic on one among them
    ar_q.push_front(rd_line(hot[round]));
    amo_q.push_front(amo_op(OP_ADD, 3, hot[round + 1] + 40'd8, 128'd7));
    axi_write(gen.burst(1, spread.pick()));
    apb_first_write = 0;
    apb_first_addr  = REG_RETAIN_CTRL;
    apb_first_done  = 0;
    apb_first_armed = 1;
    $display("reset %0d in cycle %0d, %sserved codeword in flight, %0d and %0d DRAM operations outstanding",
             round, cycle, in_flight ? "" : "no ", sched[0].line_busy.size(), sched[1].line_busy.size());
    apply_reset($urandom_range(1, 5));
    while (!apb_first_done) @(cycle_done);
    if (apb_first_err || apb_first_rdata != 32'h200)
      fail($sformatf("RETAIN_CTRL reads %h in the first access after reset", apb_first_rdata));
    set_wb_delay(8);
    wait_idle();
    drain(wb_delay_now);
    check_counters("after reset");

    // Disabled and empty: every read goes to DRAM, also once enabled again,
    // until the lines are hot again
    foreach (hot[i]) read_expect(hot[i], FROM_DRAM, "read after reset, cache disabled", r);
    retain_setup(1, 2);
    foreach (hot[i]) read_expect(hot[i], FROM_DRAM, "read after reset, cache enabled again", r);
    foreach (hot[i]) make_hot(hot[i], 0);
    foreach (hot[i]) read_expect(hot[i], SERVED, "read after reset of a line hot again", r);
    check_counters("after the lines were hot again");
    retain_setup(0, 2);
  end
  if (served_resets < 2) fail($sformatf("only %0d resets met a served codeword in flight", served_resets));
  finish_test();
endtask

// ============================================================================
// Enable cleared and set under traffic
// ============================================================================

bit toggle_stop = 0;

task automatic toggle_loop(output int toggles);
  toggles = 0;
  while (!toggle_stop) begin
    wait_cycles($urandom_range(30, 250));
    if (toggle_stop) break;
    retain_setup(!rm_retain_ctrl[0], $urandom_range(1, 3));
    toggles++;
  end
endtask

// The clear in cycle c, and the read of a retained line looked up at c + 1
// + offset. From c + 1 on the read is neither looked up nor served.
task automatic clear_race(bit [39:0] l, int offset, int to_apb, int to_lookup);
  longint      t0;
  int          delay = to_apb + 1 + offset - to_lookup;
  int          reads = reads_of(l[39:6]);
  lookup_rec_t lr;
  axi_burst    r = rd_line(l);
  t0 = cycle;
  fork
    begin
      if (delay < 0) wait_cycles(-delay);
      retain_setup(0, 2);
    end
    begin
      if (delay > 0) wait_cycles(delay);
      axi_read(r);
    end
  join
  wait_burst(r);
  if (lookup_after(l[39:6], t0, lr)) begin
    $display("clear in cycle %0d, read looked up in %0d (%0d after the clear), %s", enable_write_at,
             lr.cycle, lr.cycle - enable_write_at, lr.hit ? "served" : "sent to DRAM");
    if (lr.cycle > enable_write_at) fail("a read was looked up after the clear of ENABLE");
  end else begin
    $display("clear in cycle %0d, read not looked up, sent to DRAM in %0d", enable_write_at,
             rd_cmd_cycle[l[39:6]]);
    if (reads_of(l[39:6]) != reads + 1) fail("a read after the clear was neither looked up nor sent");
  end
endtask

task automatic t_retain_enable_toggle();
  line_pool p = mixed_pool(8, 24);
  int       toggles = 0;
  bit       done = 0;
  int       to_apb;
  int       to_lookup;
  longint   t0;
  axi_burst r;
  bit [39:0] hot;
  set_backpressure(90);
  set_wb_delay(16);
  retain_setup(1, 2);
  toggle_stop = 0;
  fork
    begin
      run_random(n_ops, p, 35, 25);
      done = 1;
      toggle_stop = 1;
    end
    toggle_loop(toggles);
  join
  wait_idle();
  drain(wb_delay_now);
  $display("enable toggled %0d times under traffic: %0d and %0d lookups, %0d and %0d hits", toggles,
           ret_lookups_in(0), ret_lookups_in(1), ret_served_in(0), ret_served_in(1));
  if (toggles < 10) fail($sformatf("only %0d toggles", toggles));
  if (ret_served_in(0) + ret_served_in(1) == 0) fail("no read was served under traffic");
  check_counters("after random traffic");

  // Calibration with a retained line in an idle engine
  set_wb_delay(0);
  retain_setup(1, 2);
  hot = fresh_line(1);
  make_hot(hot, 0);
  t0 = cycle;
  read_expect(hot, SERVED, "calibration read", r);
  to_lookup = int'(first_lookup_cycle(hot[39:6], t0) - t0);
  t0 = cycle;
  retain_setup(1, 2);
  to_apb = int'(enable_write_at - t0);
  if (to_lookup < 0) begin
    fail("the calibration read was not looked up, so the clear cannot be timed");
    finish_test();
    return;
  end

  // A clear met by a read at offsets around it, the line retained each time
  for (int offset = -5; offset <= 3; offset++) begin
    retain_setup(1, 2);
    hot = fresh_line(offset & 1);
    make_hot(hot, 0);
    clear_race(hot, offset, to_apb, to_lookup);

    // Enabled again, the cache starts empty
    retain_setup(1, 2);
    read_expect(hot, FROM_DRAM, "first read after the enable was set again", r);
  end
  check_counters("end of test");
  finish_test();
endtask

// ============================================================================
// Measurements
// ============================================================================

// Integer atomics that miss the tracker and hit the cache, one at a time in
// an otherwise idle engine, from acceptance to amo_rsp_valid
task automatic t_meas_retain_hit();
  bit [39:0] lines[$];
  int        worst = 0;
  int        n = 0;
  set_fixed_latency(60, 40);
  set_wb_delay(0);
  set_backpressure(100);
  retain_setup(1, 2);
  for (int i = 0; i < 8; i++) begin
    bit [39:0] l = fresh_line(i % 2);
    lines.push_back(l);
    make_hot(l, i % 4 < 2);
  end
  for (int op = 0; op <= 9; op++) begin
    for (int size = 2; size <= 4; size++) begin
      bit [39:0] l = lines[n % lines.size()];
      bit [39:0] a = l + 40'(16 * (op % 4));
      lval_t     v = model.get(l[39:6]).current();
      bit [127:0] o0 = 128'(op * 3 + size);
      int        writes = writes_of(l[39:6]);
      amo_exp    e;
      if (op == OP_CAS && size == 3) o0 = 128'(v.data >> (8 * int'(a[5:0])));
      e = amo_op(4'(op), 3'(size), a, o0, 128'h5a5a);
      amo_expect(e, SERVED, "integer atomic on a retained line");
      if (int'(e.t_rsp - e.t_acc) > worst) worst = int'(e.t_rsp - e.t_acc);
      if (verbose)
        $display("op %0d size %0d: accepted %0d, response %0d, %0d cycles", op, size, e.t_acc,
                 e.t_rsp, e.t_rsp - e.t_acc);
      n++;
      wait_cycles(16);
      settle(l, writes, writes_of(l[39:6]) != writes);
    end
  end
  $display("MEASURED %0d integer atomics served by the cache", n);
  measured("integer atomic that misses the tracker and hits the cache, acceptance to response, worst",
           real'(worst), "cycles", "<= 16", worst <= 16);
  finish_test();
endtask

// Sixteen hot lines per pipeline, two adds per line per round. A round's
// adds are sent once the line's write command of the round before is seen,
// so each round is one residency that starts when that write completes.
task automatic t_meas_retain_rate();
  int        n = CACHE_LINES;
  int        rounds = 12;
  int        w_lat = 120;
  int        extra_reads = 0;
  bit [39:0] lines[2][$];
  set_fixed_latency(120, w_lat);
  foreach (sched[s]) begin
    sched[s].rd_credits = 64;
    sched[s].wr_credits = 64;
  end
  apply_reset(3);
  set_wb_delay(0);
  set_backpressure(100);
  retain_setup(1, 2);
  for (int i = 0; i < n; i++)
    for (int p = 0; p < 2; p++) lines[p].push_back(40'h1a_0000_0000 + 40'(128 * i) + 40'(64 * p));

  for (int round = 0; round < rounds; round++) begin
    for (int i = 0; i < n; i++) begin
      for (int p = 0; p < 2; p++) begin
        bit [39:0] l = lines[p][i];
        while (writes_of(l[39:6]) < round) @(cycle_done);
        amo_send(amo_op(OP_ADD, 3, l + 40'd8, 128'(round + 1)));
        amo_send(amo_op(OP_ADD, 3, l + 40'd16, 128'(round + 1)));
      end
    end
  end
  wait_idle();
  drain(wb_delay_now);

  for (int p = 0; p < 2; p++) begin
    real period = 0.0;
    real rate;
    real reference = real'(n) / real'(w_lat + 12);
    for (int i = 0; i < n; i++) begin
      bit [33:0] idx = lines[p][i][39:6];
      extra_reads += reads_of(idx) - 1;
      if (!write_log.exists(idx) || write_log[idx].size() != rounds) begin
        fail($sformatf("line %h written back %0d times in %0d rounds", idx,
                       write_log.exists(idx) ? write_log[idx].size() : 0, rounds));
        continue;
      end
      period += real'(write_log[idx][rounds-1] - write_log[idx][1]) / real'(rounds - 2);
    end
    period = period / real'(n);
    rate   = real'(n) / period;
    $display("MEASURED pipe %0d: %0d hot lines, one residency every %0.1f cycles per line, %0.3f lines per cycle against N / (W + 12) = %0.3f at W = %0d",
             p, n, period, rate, reference, w_lat);
  end
  measured($sformatf("DRAM reads of %0d hot lines per pipeline after their first, %0d rounds", n, rounds),
           real'(extra_reads), "reads", "0", extra_reads == 0);
  finish_test();
endtask
