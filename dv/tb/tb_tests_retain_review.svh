// ============================================================================
// tb_tests_retain_review.svh : review cases of the retained line cache
// ============================================================================

// ============================================================================
// Helpers
// ============================================================================

function automatic bit [32:0] sub_line(bit [39:0] addr);
  return addr[39:7];
endfunction

function automatic int wr_count_of(bit [39:0] addr);
  return wr_cmd_count.exists(addr[39:6]) ? wr_cmd_count[addr[39:6]] : 0;
endfunction

// A line's write commands so far must all decode clean
function automatic void expect_clean_writes(bit [39:0] addr, string what);
  int    status;
  int    device;
  bit    marked;
  line_t data;
  if (!wr_cmd_data_last.exists(addr[39:6])) return;
  decode(wr_cmd_data_last[addr[39:6]], 0, 0, status, data, device, marked);
  if (status != DEC_CLEAN)
    fail($sformatf("%s: line %h written to DRAM with a codeword that decodes %0d", what, addr[39:6],
                   status));
endfunction

task automatic wait_writes(bit [39:0] addr, int n);
  longint t0 = cycle;
  while (wr_count_of(addr) < n) begin
    if (cycle - t0 > 5000) begin
      fail($sformatf("line %h: %0d write commands after 5000 cycles, expected %0d", addr[39:6],
                     wr_count_of(addr), n));
      return;
    end
    @(cycle_done);
  end
endtask

// ============================================================================
// RC-1: a transient two-device error on a fill shared by two atomics
// ============================================================================

// The fill of a fresh line is returned with a two-device error that DRAM does
// not hold. Both atomics see the line poisoned, neither is performed, and the
// residency ends clean and hot. The line must not be retained, so the next
// read of it goes to DRAM and returns the good line, and DRAM is never written
// with the poison pattern.
task automatic t_retain_rc1();
  set_wb_delay(8);
  retain_setup(1, 2);
  for (int i = 0; i < 8; i++) begin
    int        sub = i % 2;
    bit [39:0] l = fresh_line(sub);
    bit [32:0] sl = sub_line(l);
    amo_exp    e1 = amo_op(OP_ADD, 3, l + 40'd8, 128'd5);
    amo_exp    e2 = amo_op(OP_ADD, 2, l + 40'd20, 128'd7);
    amo_exp    later[$];
    axi_burst  r;
    axi_burst  w;

    // Two atomics on one poisoned fill
    sched[sub].transient_err[l[39:6]] = ERR_TWO_DEVICES;
    amo_send(e1);
    amo_send(e2);
    wait_amo(e1);
    wait_amo(e2);
    if (!e1.exp_poison || !e2.exp_poison)
      fail($sformatf("line %h: the atomics of the transient error were not predicted poisoned", l));
    if (sched_reads_of(sub, sl) != 1)
      fail($sformatf("line %h: %0d read commands for the two atomics, expected one shared fill", l,
                     sched_reads_of(sub, sl)));

    // The clean poisoned line is released with no write
    wait_cycles(300);
    if (wr_count_of(l) != 0)
      fail($sformatf("line %h: a clean poisoned line was written to DRAM", l));
    model.transient_over(l[39:6]);

    // A read, two atomics and a partial write see DRAM's good line
    r = rd_line(l);
    axi_read(r);
    later.push_back(amo_op(OP_ADD, 3, l + 40'd8, 128'd11));
    later.push_back(amo_op(OP_XOR, 3, l + 40'd32, 128'h5a5a));
    foreach (later[k]) amo_send(later[k]);
    w = wr_bytes(l + 40'd48, 3, gen.rand_line());
    axi_write(w);
    wait_burst(r);
    foreach (later[k]) wait_amo(later[k]);
    wait_burst(w);
    if (r.exp_poison[0]) fail($sformatf("line %h: the read after the transient error was predicted poisoned", l));
    if (ret_served_of(sub, sl) != 0)
      fail($sformatf("line %h: served by the cache after a poisoned clean residency", l));
    if (sched_reads_of(sub, sl) != 2)
      fail($sformatf("line %h: %0d read commands, expected a second one from DRAM", l,
                     sched_reads_of(sub, sl)));

    // The dirty line is written back clean and retained, and served from then on
    wait_writes(l, 1);
    expect_clean_writes(l, "after the transient error");
    wait_cycles(300);
    r = rd_line(l);
    axi_read(r);
    wait_burst(r);
    if (ret_served_of(sub, sl) != 1)
      fail($sformatf("line %h: the read after the hot write-back was not served by the cache", l));
  end

  // A line stored poisoned and written back poisoned by a hot residency is
  // retained with the poison pattern. Its served read returns it poisoned
  // with no error event, and its next write-back is poisoned again.
  for (int sub = 0; sub < 2; sub++) begin
    bit [39:0] l = fresh_line(sub);
    bit [32:0] sl = sub_line(l);
    amo_exp    ops[$];
    axi_burst  r;
    axi_burst  w;
    sched[sub].force_err[l[39:6]] = ERR_TWO_DEVICES;
    ops.push_back(amo_op(OP_ADD, 3, l + 40'd8, 128'd1));
    ops.push_back(amo_op(OP_ADD, 3, l + 40'd16, 128'd2));
    foreach (ops[k]) amo_send(ops[k]);
    w = wr_bytes(l + 40'd40, 3, gen.rand_line());
    axi_write(w);
    foreach (ops[k]) wait_amo(ops[k]);
    wait_burst(w);
    wait_writes(l, 1);
    wait_cycles(300);
    r = rd_line(l);
    axi_read(r);
    w = wr_bytes(l + 40'd48, 3, gen.rand_line());
    axi_write(w);
    wait_burst(r);
    wait_burst(w);
    if (!r.exp_poison[0]) fail($sformatf("line %h: the read of a line stored poisoned was predicted clean", l));
    if (ret_served_of(sub, sl) != 1)
      fail($sformatf("line %h: the read after the poisoned hot write-back was not served by the cache", l));
    wait_writes(l, 2);
  end
  finish_test();
endtask

// ============================================================================
// RC-2: hot lines that fit the cache, hit again after their write-back
// ============================================================================

// Sixteen lines per pipeline take one atomic after another, each sent when the
// line's last one has responded. With WB_DELAY 0 every op ends in a write-back,
// and the next op of the line is served by the cache once the write completes.
// After the first pass no line may be read from DRAM. A line then takes about
// W + 12 cycles per op, so N lines give N / (W + 12) lines per cycle.
task automatic t_retain_rc2();
  localparam int LINES = 16;
  localparam int ROUNDS = 24;
  int        wr_lat = 60;
  bit [39:0] lines[2][$];
  amo_exp    last[2][LINES];
  int        done[2][LINES];
  int        reads_after[2][LINES];
  longint    t_pass;
  longint    t_end;
  bit        busy;
  int        writes_at[2][$];

  set_fixed_latency(120, wr_lat);
  foreach (sched[s]) begin
    sched[s].rd_credits = 64;
    sched[s].wr_credits = 64;
  end
  apply_reset(3);
  set_wb_delay(0);
  retain_setup(1, 1);
  for (int s = 0; s < 2; s++)
    for (int i = 0; i < LINES; i++) lines[s].push_back(40'h21_0000_0000 + 40'(128 * i) + 40'(64 * s));

  // First pass, from DRAM
  for (int s = 0; s < 2; s++)
    for (int i = 0; i < LINES; i++) begin
      last[s][i] = amo_op(OP_ADD, 3, lines[s][i] + 40'(8 * (i % 8)), 128'(i + 1));
      amo_send(last[s][i]);
      done[s][i] = 1;
    end
  for (int s = 0; s < 2; s++) for (int i = 0; i < LINES; i++) wait_amo(last[s][i]);
  for (int s = 0; s < 2; s++)
    for (int i = 0; i < LINES; i++) reads_after[s][i] = sched_reads_of(s, sub_line(lines[s][i]));
  t_pass = cycle;

  // Each line's next op as soon as its last one responded
  busy = 1;
  while (busy) begin
    busy = 0;
    for (int s = 0; s < 2; s++)
      for (int i = 0; i < LINES; i++) begin
        if (done[s][i] >= ROUNDS) continue;
        busy = 1;
        if (last[s][i].t_rsp == 0) continue;
        last[s][i] = amo_op(OP_ADD, 3, lines[s][i] + 40'(8 * ((i + done[s][i]) % 8)), 128'(done[s][i]));
        amo_send(last[s][i]);
        done[s][i]++;
      end
    for (int s = 0; s < 2; s++) writes_at[s].push_back(sched[s].n_wr);
    @(cycle_done);
  end
  for (int s = 0; s < 2; s++) for (int i = 0; i < LINES; i++) wait_amo(last[s][i]);
  t_end = cycle;

  for (int s = 0; s < 2; s++) begin
    int  extra = 0;
    real rate;
    real bound = real'(LINES) / real'(wr_lat + 12);
    for (int i = 0; i < LINES; i++) begin
      int n = sched_reads_of(s, sub_line(lines[s][i])) - reads_after[s][i];
      if (n != 0) begin
        extra += n;
        fail($sformatf("pipe %0d line %h read %0d times from DRAM after the first pass", s,
                       lines[s][i][39:6], n));
      end
    end
    begin
      int n = writes_at[s].size();
      rate = real'(writes_at[s][3 * n / 4] - writes_at[s][n / 4]) / real'(3 * n / 4 - n / 4);
    end
    $display("MEASURED hot lines per cycle on pipeline %0d, %0d lines served by the cache after their write-back: %0.3f lines/cycle, N / (W + 12) = %0.3f at W = %0d",
             s, LINES, rate, bound, wr_lat);
    $display("MEASURED DRAM reads of the hot lines after the first pass on pipeline %0d: %0d", s, extra);
  end

  // A patrol read of a retained line goes to DRAM and leaves the entry, so
  // the next atomic on the line is still served
  begin
    bit [39:0] l = lines[0][0];
    bit [32:0] sl = sub_line(l);
    int        reads = sched_reads_of(0, sl);
    int        served;
    amo_exp    e;
    set_patrol(l[39:6], l[39:6], 64);
    patrol_enable(1);
    for (int t = 0; t < 2000 && sched_reads_of(0, sl) == reads; t++) @(cycle_done);
    patrol_enable(0);
    if (sched_reads_of(0, sl) == reads) fail($sformatf("line %h: no patrol read in 2000 cycles", l[39:6]));
    wait_cycles(300);
    reads  = sched_reads_of(0, sl);
    served = ret_served_of(0, sl);
    e = amo_op(OP_ADD, 3, l + 40'd24, 128'd9);
    amo_send(e);
    wait_amo(e);
    if (sched_reads_of(0, sl) != reads || ret_served_of(0, sl) != served + 1)
      fail($sformatf("line %h: the atomic after a patrol read was not served by the cache", l[39:6]));
  end
  finish_test();
endtask

// ============================================================================
// RC-4: the enable cleared around hot write-backs
// ============================================================================

// A hot residency ends by a write-back or, for a failed CAS, by a retain
// write. ENABLE is cleared at each cycle offset from the line's data return,
// so the clear lands before, in and after the cycle in which the cache takes
// the line. A second line has just been served, so the cache holds valid
// entries at the clear. The first line is then changed with the cache off,
// the cache is turned on again, and both lines are read. The cache starts
// empty, so both reads must go to DRAM, and a stale entry would show as old
// data.
task automatic t_retain_rc4();
  set_fixed_latency(60, 40);
  set_wb_delay(0);
  for (int kind = 0; kind < 2; kind++) begin
    for (int off = 0; off <= 14; off++) begin
      int        sub = off % 2;
      bit [39:0] l = fresh_line(sub);
      bit [32:0] sl = sub_line(l);
      bit [39:0] warm = 40'h23_0000_0000 + 40'(64 * sub);
      lval_t     v = model.get(l[39:6]).current();
      amo_exp    e1;
      amo_exp    e2;
      amo_exp    ew;
      axi_burst  r;
      int        served;
      int        warm_writes = wr_count_of(warm);
      int        warm_served = ret_served_of(sub, sub_line(warm));
      retain_setup(1, 1);

      // A line the cache serves, so that entries are valid at the clear
      for (int k = 0; k < 2; k++) begin
        ew = amo_op(OP_ADD, 3, warm + 40'(8 * k), 128'(off + 1));
        amo_send(ew);
        wait_amo(ew);
        wait_writes(warm, warm_writes + k + 1);
      end
      if (ret_served_of(sub, sub_line(warm)) != warm_served + 1)
        fail($sformatf("line %h: the second atomic after the hot write-back was not served by the cache",
                       warm[39:6]));

      if (kind == 0) e1 = amo_op(OP_ADD, 3, l + 40'd16, 128'(off + 1));
      else e1 = amo_op(OP_CAS, 3, l + 40'd16, ~128'(v.data[128+:64]), 128'h77);
      amo_send(e1);
      while (!rd_data_cycle.exists(l[39:6])) @(cycle_done);
      wait_cycles(off);
      retain_setup(0, 1);
      wait_amo(e1);

      // Changed with the cache off, and written before the cache is on again
      e2 = amo_op(OP_ADD, 3, l + 40'd16, 128'h1000);
      amo_send(e2);
      wait_amo(e2);
      wait_writes(l, (kind == 0) ? 2 : 1);

      // On again, and both lines read
      retain_setup(1, 1);
      served      = ret_served_of(sub, sl);
      warm_served = ret_served_of(sub, sub_line(warm));
      r = rd_line(l);
      axi_read(r);
      axi_read(rd_line(warm));
      wait_idle();
      if (ret_served_of(sub, sl) != served || ret_served_of(sub, sub_line(warm)) != warm_served)
        fail($sformatf("%s, clear %0d cycles after the data: a read after ENABLE was set again was served by the cache",
                       kind ? "retain write" : "write-back", off));
      wait_cycles(100);
    end
  end
  finish_test();
endtask

// ============================================================================
// RC-5: strict mode, failing CAS ops queued on hot lines
// ============================================================================

// In strict mode every turn runs one op, and a clean line with ops still
// queued is released and read again with no retain write. Failing CAS ops
// keep the line clean, so two lines per pipeline cycle through release,
// re-read and retain writes with MIN_OPS 1. Every op must get exactly one
// response. Then 512 atomics per pipeline are held behind slow fills, which
// only a pipeline with every pool slot, buffer and entry free can accept.
task automatic t_retain_rc5();
  bit [39:0] lines[$];
  int        acc_before[2];
  longint    t0;
  set_mode(1, 0);
  retain_setup(1, 1);
  for (int i = 0; i < 4; i++) lines.push_back(fresh_line(i % 2));
  for (int round = 0; round < 6; round++) begin
    amo_exp ops[$];
    foreach (lines[i]) begin
      int n = 8 + $urandom_range(0, 16);
      for (int k = 0; k < n; k++) begin
        bit [39:0] a = lines[i] + 40'(8 * $urandom_range(0, 7));
        lval_t     v = model.get(a[39:6]).current();
        amo_exp    e = amo_op(OP_CAS, 3, a, ~128'(v.data >> (8 * int'(a[5:0]))), 128'(k));
        amo_send(e);
        ops.push_back(e);
        if (k % 5 == 4) axi_read(rd_line(lines[i]));
      end
    end
    foreach (ops[k]) wait_amo(ops[k]);
    wait_cycles($urandom_range(0, 200));
  end
  wait_idle();
  begin
    int served = ret_served_in(0) + ret_served_in(1);
    $display("retain: %0d served reads in the strict rounds", served);
    if (served == 0) fail("no read of the strict rounds was served by the cache");
  end

  // Every pool slot still free
  set_mode(0, 0);
  foreach (sched[s]) begin
    sched[s].rd_lat_min = 3000;
    sched[s].rd_lat_max = 3000;
  end
  gen.pct_illegal = 0;
  for (int s = 0; s < 2; s++) acc_before[s] = rc5_amo_accepted(s);
  for (int i = 0; i < 1024; i++) amo_send(amo_op(OP_ADD, 3, 40'h22_0000_0000 + 40'(64 * (i % 128)), 128'd1));
  t0 = cycle;
  while (cycle - t0 < 2500 && (rc5_amo_accepted(0) - acc_before[0] < 512 ||
                               rc5_amo_accepted(1) - acc_before[1] < 512))
    @(cycle_done);
  for (int s = 0; s < 2; s++) begin
    int n = rc5_amo_accepted(s) - acc_before[s];
    $display("retain: pipe %0d accepted %0d of 512 atomics behind held fills", s, n);
    if (n != 512) fail($sformatf("pipe %0d accepted only %0d of 512 atomics: a pool slot, buffer or entry leaked", s, n));
  end
  foreach (sched[s]) begin
    sched[s].rd_lat_min = 20;
    sched[s].rd_lat_max = 160;
  end
  finish_test();
endtask

// Atomics accepted by one pipeline's tracker so far
int rc5_acc[2] = '{0, 0};

// Called by the cycle loop out of reset
function automatic void rc5_sample();
  if (acc_valid[0] === 1'b1 && acc_kind[0] == 3'(KIND_AMO)) rc5_acc[0]++;
  if (acc_valid[1] === 1'b1 && acc_kind[1] == 3'(KIND_AMO)) rc5_acc[1]++;
endfunction

function automatic int rc5_amo_accepted(int sub);
  return rc5_acc[sub];
endfunction
