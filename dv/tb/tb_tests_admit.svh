// ============================================================================
// tb_tests_admit.svh : directed tests of the requester admission limits
// ============================================================================

// ============================================================================
// Helpers
// ============================================================================

function automatic amo_exp admit_op(int src, bit [39:0] addr, bit [3:0] op = OP_ADD,
                                    bit [2:0] size = 3);
  amo_exp e = amo_op(op, size, addr, (op == OP_FADD) ? 128'h3ff0_0000_0000_0000 : 128'd1);
  e.src = 8'(src);
  return e;
endfunction

// A line that stays buffered once an op has fetched it
task automatic admit_warm(bit [39:0] line_addr, int src = 0);
  amo_exp e = admit_op(src, line_addr);
  amo_send(e);
  wait_amo(e);
endtask

task automatic admit_wait_all(amo_exp ops[$]);
  foreach (ops[i]) wait_amo(ops[i]);
endtask

// Every limit back at its reset value, the upstream back to queue order.
// The buffered lines of a test are then written back soon, which keeps the
// drain of finish_test short.
task automatic admit_restore();
  for (int c = 0; c < ADMIT_CLASSES; c++) admit_limit(c);
  admit_ctrl(0);
  amo_follow_admit = 0;
  set_wb_delay(64);
endtask

// A value of a REQ or CLASS limit: zero now and then, mostly small
function automatic int admit_pick_limit(int pct_zero);
  int r = $urandom_range(0, 99);
  if (r < pct_zero) return 0;
  if (r < 50) return $urandom_range(1, 4);
  if (r < 80) return $urandom_range(5, 16);
  return ADMIT_LIMIT_MAX;
endfunction

// Writes of the given registers one after another, a setup and an access
// phase each with no idle cycle between, so that a write lands every second
// cycle. The register monitor takes each write from the port.
task automatic admit_write_run(bit [11:0] addrs[$], bit [31:0] values[$]);
  while (apb_lock) @(cycle_done);
  apb_lock = 1;
  @(cycle_done);
  foreach (addrs[i]) begin
    apb_psel    <= 1;
    apb_penable <= 0;
    apb_pwrite  <= 1;
    apb_paddr   <= addrs[i];
    apb_pwdata  <= values[i];
    apb_pstrb   <= 4'hf;
    @(cycle_done);
    apb_penable <= 1;
    @(cycle_done);
    if (!apb_pready_seen || apb_pslverr_seen)
      fail($sformatf("back-to-back write of %h: PREADY %b PSLVERR %b", addrs[i], apb_pready_seen,
                     apb_pslverr_seen));
  end
  apb_psel    <= 0;
  apb_penable <= 0;
  apb_lock = 0;
endtask

// Random atomics of requesters lo to hi over a pool, with some misses to
// fresh lines, at most four queued at the upstream
task automatic admit_traffic(int n, int lo, int hi, line_pool pool, int pct_miss,
                             ref amo_exp sent[$]);
  for (int i = 0; i < n; i++) begin
    amo_exp    e;
    bit [39:0] l = ($urandom_range(0, 99) < pct_miss) ? fresh_line($urandom_range(0, 1)) : pool.pick();
    while (amo_q.size() >= 4) @(cycle_done);
    e     = gen.amo(l);
    e.src = 8'($urandom_range(lo, hi));
    amo_send(e);
    sent.push_back(e);
    if ($urandom_range(0, 2) == 0) @(cycle_done);
  end
endtask

// Register writes in mid-traffic until admit_writer_on drops. Each kind
// has its weight: limits, classes of requesters lo to hi, ENABLE.
bit admit_writer_on = 0;
bit admit_writer_busy = 0;
int n_admit_writes = 0;

task automatic admit_writer(int gap_lo, int gap_hi, int w_limit, int w_class, int w_enable, int lo,
                            int hi, int pct_zero);
  bit enable = adm_enable(rm_admit_ctrl);
  admit_writer_busy = 1;
  while (admit_writer_on) begin
    int pick = $urandom_range(0, w_limit + w_class + w_enable - 1);
    wait_cycles($urandom_range(gap_lo, gap_hi));
    if (!admit_writer_on) break;
    n_admit_writes++;
    if (pick < w_limit) begin
      admit_limit($urandom_range(0, ADMIT_CLASSES - 1), admit_pick_limit(pct_zero),
                  admit_pick_limit(pct_zero), $urandom_range(0, 3) == 0 ? $urandom_range(1, 8) : 255);
    end else if (pick < w_limit + w_class) begin
      admit_class($urandom_range(lo, hi), $urandom_range(0, ADMIT_CLASSES - 1));
    end else begin
      enable = !enable;
      admit_ctrl(enable, adm_yield_ops(rm_admit_ctrl));
    end
  end
  admit_writer_busy = 0;
endtask

task automatic admit_writer_stop();
  admit_writer_on = 0;
  while (admit_writer_busy) @(cycle_done);
endtask

// Query of every requester of a range and every class count, each read
// checked by the register monitor
task automatic admit_read_counts(int lo, int hi);
  bit [31:0] d;
  for (int r = lo; r <= hi; r++) begin
    apb_write(REG_ADMIT_QUERY, 32'(r));
    reg_rd(REG_ADMIT_QUERY, d);
  end
  for (int c = 0; c < ADMIT_CLASSES; c++) reg_rd(REG_ADMIT_COUNT + 12'(4 * c), d);
  for (int c = 0; c < ADMIT_CLASSES; c++) reg_rd(REG_ADMIT_HELD + 12'(4 * c), d);
endtask

function automatic int admit_unanswered(amo_exp ops[$]);
  int n = 0;
  foreach (ops[i]) if (ops[i].t_rsp == 0) n++;
  return n;
endfunction

// ============================================================================
// AL-1: a requester moved into a fenced class, fenced requesters presented
// ============================================================================

task automatic t_admit_al1();
  bit [39:0]  l5 = fresh_line(0);
  line_pool   pool = new();
  amo_exp     ops5[$];
  amo_exp     others[$];
  amo_exp     late5[$];
  bit [11:0]  addrs[$];
  bit [31:0]  values[$];
  longint     moved_at;
  hang_cycles = 3000;
  set_fixed_latency(200, 60);
  set_wb_delay(20000);
  pool.block(fresh_line(1), 6);

  // Class 3 fenced, limits on, and requester 5 in class 0 with requests
  // outstanding on a line whose fill takes 200 cycles
  admit_limit(3, 0, ADMIT_LIMIT_MAX);
  admit_ctrl(1);
  amo_follow_admit = 1;
  for (int k = 0; k < 6; k++) begin
    amo_exp e = admit_op(5, l5 + 40'(8 * k));
    amo_send(e);
    ops5.push_back(e);
  end
  while (admit_count_of(5) < 3) @(cycle_done);

  // The move while bit 5 is high, then more requests of requester 5 while
  // its count is above zero, which stay in class 0
  if (amo_req_admit[5] !== 1'b1) fail("bit 5 low before the class write");
  admit_class(5, 3);
  moved_at = cycle;
  for (int k = 0; k < 4; k++) begin
    amo_exp e = admit_op(5, l5 + 40'(8 * k));
    amo_send(e);
    ops5.push_back(e);
  end
  admit_wait_all(ops5);
  foreach (ops5[i])
    if (ops5[i].fenced || ops5[i].adm_class != 0)
      fail($sformatf("tag %h of requester 5 admitted before its count reached zero: fenced %0d class %0d",
                     ops5[i].tag, ops5[i].fenced, ops5[i].adm_class));

  // Requester 5 is now in class 3. The upstream that follows the vector
  // keeps its requests back and the channel goes on for the others.
  wait_cycles(4);
  if (admit_class_of(5) != 3) fail($sformatf("requester 5 in class %0d, expected 3", admit_class_of(5)));
  for (int k = 0; k < 3; k++) begin
    amo_exp e = admit_op(5, l5);
    amo_send(e);
    late5.push_back(e);
  end
  for (int k = 0; k < 24; k++) begin
    amo_exp e = admit_op(6 + k % 3, pool.pick() + 40'(8 * (k % 8)));
    amo_send(e);
    others.push_back(e);
  end
  admit_wait_all(others);
  foreach (late5[i]) if (late5[i].t_req != 0) fail("a following upstream presented fenced requester 5");

  // Writes of classes and limits back to back around presentations, with
  // requests outstanding, and an upstream that ignores the vector
  amo_follow_admit = 0;
  fork
    begin
      for (int round = 0; round < 12; round++) begin
        addrs.delete();
        values.delete();
        for (int k = 0; k < 6; k++) begin
          bit [31:0] v = rm_admit_table[0];
          for (int r = 6; r <= 8; r++) v[2*r+:2] = 2'($urandom_range(0, 3));
          addrs.push_back(REG_ADMIT_CLASS);
          values.push_back(v);
          addrs.push_back(REG_ADMIT_LIMIT + 12'(4 * $urandom_range(0, 2)));
          values.push_back({2'd0, 8'd255, 11'(admit_pick_limit(20)), 11'(admit_pick_limit(20))});
        end
        admit_write_run(addrs, values);
        wait_cycles($urandom_range(0, 20));
      end
    end
    begin
      for (int k = 0; k < 120; k++) begin
        amo_exp e = admit_op(5 + k % 4, (k % 3 == 0) ? fresh_line(0) : pool.pick() + 40'(8 * (k % 8)));
        while (amo_q.size() >= 3) @(cycle_done);
        amo_send(e);
        others.push_back(e);
        if (k % 5 == 0) wait_cycles($urandom_range(1, 6));
      end
    end
  join
  admit_wait_all(late5);
  foreach (late5[i]) if (!late5[i].fenced) fail($sformatf("tag %h of requester 5 in class 3 not fenced", late5[i].tag));
  admit_wait_all(others);
  admit_restore();
  finish_test();
endtask

// ============================================================================
// AL-2: an aggressor missing on distinct lines at its LINES limit
// ============================================================================

task automatic t_admit_al2();
  bit [39:0] victim_line[16];
  amo_exp    aggressor[$];
  amo_exp    victims[$];
  int        early = 0;
  longint    first_fill = 0;
  int        worst = 0;
  int        wb_before[16];
  amo_exp    warm[$];
  set_fixed_latency(300, 60);
  set_wb_delay(200);
  for (int v = 0; v < 16; v++) begin
    victim_line[v] = fresh_line(v % 2);
    warm.push_back(admit_op(16 + v, victim_line[v]));
    amo_send(warm[v]);
  end
  admit_wait_all(warm);
  foreach (victim_line[v]) wb_before[v] = model.get(victim_line[v][39:6]).write_cmds;

  // Aggressor 40 in class 1 at LINES 8, the victims 16 to 31 in class 0
  admit_class(40, 1);
  admit_limit(1, ADMIT_LIMIT_MAX, ADMIT_LIMIT_MAX, 8);
  admit_ctrl(1);
  amo_follow_admit = 1;
  wait_cycles(4);
  for (int k = 0; k < 40; k++) begin
    amo_exp e = admit_op(40, fresh_line(0));
    amo_send(e);
    aggressor.push_back(e);
  end
  wait_cycles(30);
  for (int round = 0; round < 6; round++) begin
    for (int v = 0; v < 16; v++) begin
      amo_exp e = admit_op(16 + v, victim_line[v] + 40'(8 * (round % 8)));
      amo_send(e);
      victims.push_back(e);
    end
    wait_cycles(20);
  end
  admit_wait_all(victims);
  foreach (victims[i]) if (int'(victims[i].t_rsp - victims[i].t_shown) > worst)
    worst = int'(victims[i].t_rsp - victims[i].t_shown);

  // Victim lines stay buffered, with no early write-back
  foreach (victim_line[v])
    if (model.get(victim_line[v][39:6]).write_cmds != wb_before[v])
      fail($sformatf("victim line %h written back while its requests came every 20 cycles", victim_line[v]));

  // No aggressor entry can be freed before the first aggressor fill, so
  // exactly LINES of its lines are accepted before then
  admit_wait_all(aggressor);
  first_fill = aggressor[0].t_rsp;
  foreach (aggressor[i]) if (aggressor[i].t_rsp < first_fill) first_fill = aggressor[i].t_rsp;
  foreach (aggressor[i]) if (aggressor[i].t_acc < first_fill) early++;
  $display("MEASURED al2: %0d aggressor lines accepted before its first fill at %0d, LINES 8, victim presentation to response at most %0d cycles",
           early, first_fill, worst);
  if (early != 8) fail($sformatf("%0d aggressor lines accepted before its first fill, LINES is 8", early));
  if (worst > 32) fail($sformatf("victim atomic answered %0d cycles after its presentation", worst));
  admit_restore();
  finish_test();
endtask

// ============================================================================
// AL-3: four hot lines in the contexts, a small YIELD_OPS
// ============================================================================

task automatic t_admit_al3();
  bit [39:0] victim_line = fresh_line(0);
  int        yields[2] = '{2, 1};
  set_fixed_latency(200, 60);
  set_wb_delay(20000);
  admit_warm(victim_line, 60);
  foreach (yields[y]) begin
    bit [39:0] hot[4];
    amo_exp    fed[4][$];
    int        bound;
    amo_exp    v;
    bit        all_busy = 1;
    admit_ctrl(0, yields[y]);

    // Thirty dependent FADDs queued on each of four absent lines, so that
    // the four fills bring them into the four contexts with their queues
    foreach (hot[h]) hot[h] = fresh_line(0);
    for (int k = 0; k < 30; k++) begin
      foreach (hot[h]) begin
        amo_exp e = admit_op(50, hot[h] + 40'd16, OP_FADD);
        amo_send(e);
        fed[h].push_back(e);
      end
    end
    foreach (hot[h]) while (!rd_data_cycle.exists(hot[h][39:6])) @(cycle_done);
    wait_cycles(12);

    // The victim line waits READY for a context while every hot line has
    // ops queued. Section 17.7 bounds its wait with s = 3 and c = 3.
    v = admit_op(60, victim_line + 40'd8);
    amo_send(v);
    wait_amo(v);
    foreach (fed[h]) begin
      int queued = 0;
      for (int i = 0; i < fed[h].size(); i++)
        if (fed[h][i].t_acc != 0 && fed[h][i].t_acc < v.t_acc &&
            (fed[h][i].t_rsp == 0 || fed[h][i].t_rsp > v.t_rsp))
          queued++;
      if (queued == 0) all_busy = 0;
      $display("admit: hot line %0d holds %0d ops accepted before the victim and answered after it", h, queued);
    end
    bound = yields[y] * 12 + 8 + 4 + 4 + 2;
    $display("MEASURED al3: YIELD_OPS %0d, victim acceptance to response %0d cycles, bound %0d, hot lines all queued %0d",
             yields[y], v.t_rsp - v.t_acc, bound, all_busy);
    if (!all_busy) fail("a hot line ran out of ops before the victim was answered, so no yield was shown");
    if (v.t_rsp - v.t_acc > bound)
      fail($sformatf("victim answered %0d cycles after acceptance with YIELD_OPS %0d, bound %0d",
                     v.t_rsp - v.t_acc, yields[y], bound));
    foreach (fed[h]) admit_wait_all(fed[h]);
  end
  admit_restore();
  finish_test();
endtask

// ============================================================================
// AL-4: limits written below the counts
// ============================================================================

task automatic t_admit_al4();
  bit [39:0] a = fresh_line(0);
  bit [39:0] b = fresh_line(1);
  amo_exp    ops[$];
  set_fixed_latency(250, 60);
  set_wb_delay(20000);

  // Requester 10 with 12 outstanding, limits off
  for (int k = 0; k < 12; k++) begin
    amo_exp e = admit_op(10, a + 40'(8 * (k % 8)));
    amo_send(e);
    ops.push_back(e);
  end
  while (admit_count_of(10) < 12) @(cycle_done);

  // Limits below the counts, then ENABLE with the counts above them
  admit_limit(0, 4, 6);
  admit_read_counts(10, 12);
  admit_ctrl(1);
  for (int k = 0; k < 6; k++) begin
    amo_exp e = admit_op(10 + k % 2, a + 40'(8 * k));
    amo_send(e);
    ops.push_back(e);
  end
  wait_cycles(40);
  admit_read_counts(10, 12);
  admit_wait_all(ops);

  // Requester 12 moved to class 2 with REQ 1, then requester 10 moved while
  // it has requests outstanding
  admit_limit(2, 1, 3);
  admit_class(12, 2);
  for (int k = 0; k < 4; k++) begin
    amo_exp e = admit_op(12, b + 40'(8 * k));
    amo_send(e);
    ops.push_back(e);
  end
  for (int k = 0; k < 5; k++) begin
    amo_exp e = admit_op(10, fresh_line(1));
    amo_send(e);
    ops.push_back(e);
  end
  while (admit_count_of(10) == 0) @(cycle_done);
  admit_class(10, 2);
  wait_cycles(4);
  if (admit_class_of(10) != 0) fail("requester 10 changed class with requests outstanding");
  admit_read_counts(10, 12);

  // A lower CLASS limit with the class above it
  admit_limit(0, 4, 1);
  admit_wait_all(ops);
  wait_cycles(4);
  if (admit_class_of(10) != 2) fail("requester 10 not in class 2 once its count reached zero");
  admit_read_counts(10, 12);
  admit_restore();
  finish_test();
endtask

// ============================================================================
// AL-5 and reset with requests waiting
// ============================================================================

// A request queued in reset is presented by a following upstream in cycle 0
// and taken at the handshake of cycle 1, admitted at once
task automatic admit_first_access(int src);
  amo_exp e = admit_op(src, fresh_line(src % 2));
  amo_follow_admit = 1;
  fork
    begin
      while (!in_reset) @(cycle_done);
      amo_send(e);
    end
  join_none
  apply_reset(4);
  wait_amo(e);
  $display("MEASURED first access after reset: presented in cycle %0d, taken in cycle %0d after the release, held %0d",
           e.t_shown - admit_release_at - 1, e.t_req - admit_release_at - 1, e.held);
  if (e.t_shown != admit_release_at + 1 || e.t_req != admit_release_at + 2 || e.held || !e.admitted)
    fail($sformatf("first access after reset: presented %0d, taken %0d, held %0d, admitted %0d, release at %0d",
                   e.t_shown, e.t_req, e.held, e.admitted, admit_release_at));
endtask

task automatic t_admit_al5();
  admit_first_access(0);
  admit_first_access(201);
  admit_restore();
  finish_test();
endtask

task automatic t_admit_reset_waiting();
  amo_exp ops[$];
  set_fixed_latency(200, 60);

  // Requester 7 at its REQ limit of 1, a second request held in the input
  // register, more queued behind it
  admit_limit(0, 1);
  admit_ctrl(1);
  for (int k = 0; k < 2; k++) begin
    amo_exp e = admit_op(7, fresh_line(0));
    amo_send(e);
    ops.push_back(e);
  end
  while (adm_hold == null) @(cycle_done);
  wait_cycles(10);
  admit_read_counts(7, 7);
  if (adm_hold == null) fail("no request held taken the reset");
  admit_first_access(7);
  admit_read_counts(7, 7);
  admit_restore();
  finish_test();
endtask

// ============================================================================
// Register writes with requests waiting and outstanding
// ============================================================================

task automatic admit_random_run(int w_limit, int w_class, int w_enable, int pct_zero, bit follow,
                                int pct_miss);
  line_pool pool = new();
  amo_exp   sent[$];
  pool.block(fresh_line(0), 8);
  set_fixed_latency(60, 40);
  set_wb_delay(400);
  for (int r = 0; r < 8; r++) admit_class(r, r % 4);
  for (int c = 0; c < ADMIT_CLASSES; c++) admit_limit(c, 1 + c, 4 + 2 * c);
  admit_ctrl(1);
  amo_follow_admit = follow;
  admit_writer_on  = 1;
  fork
    admit_writer(3, 30, w_limit, w_class, w_enable, 0, 7, pct_zero);
  join_none
  fork
    admit_traffic(n_ops, 0, 7, pool, pct_miss, sent);
    while (admit_writer_on && sent.size() < n_ops) begin
      wait_cycles($urandom_range(100, 300));
      admit_read_counts(0, 1);
    end
  join
  admit_writer_stop();
  $display("admit: %0d register writes in traffic", n_admit_writes);
  admit_restore();
  finish_test();
endtask

task automatic t_admit_limit_writes();
  admit_random_run(1, 0, 0, 10, 0, 20);
endtask

task automatic t_admit_class_writes();
  admit_random_run(0, 1, 0, 0, 0, 10);
endtask

task automatic t_admit_enable_toggle();
  admit_random_run(1, 1, 2, 5, 0, 20);
endtask

task automatic t_admit_follow_writes();
  admit_random_run(1, 1, 1, 10, 1, 20);
endtask

// ============================================================================
// Fenced requesters and classes, DECERR requests at a limit
// ============================================================================

task automatic t_admit_fenced();
  bit [39:0] l = fresh_line(1);
  amo_exp    ops[$];
  amo_exp    held;
  set_fixed_latency(150, 60);
  set_wb_delay(20000);
  admit_class(20, 2);
  admit_class(21, 3);
  admit_class(22, 1);
  admit_limit(2, 0, ADMIT_LIMIT_MAX);
  admit_limit(3, ADMIT_LIMIT_MAX, 0);
  admit_limit(1, 1);
  admit_ctrl(1);

  // Fenced requesters among admitted ones, an upstream ignoring the vector
  for (int k = 0; k < 30; k++) begin
    int     r = 20 + k % 4;
    amo_exp e = admit_op(r, l + 40'(8 * (k % 8)));
    amo_send(e);
    ops.push_back(e);
  end
  admit_wait_all(ops);
  foreach (ops[i]) begin
    bit want = (ops[i].src == 20 || ops[i].src == 21);
    if (ops[i].fenced != want)
      fail($sformatf("tag %h of requester %0d fenced %0d", ops[i].tag, ops[i].src, ops[i].fenced));
  end

  // A request held at REQ 1, then its class fenced under it
  ops.delete();
  for (int k = 0; k < 2; k++) begin
    amo_exp e = admit_op(22, fresh_line(0));
    amo_send(e);
    ops.push_back(e);
  end
  while (adm_hold == null) @(cycle_done);
  held = adm_hold;
  admit_limit(1, 0);
  admit_wait_all(ops);
  if (!held.fenced) fail($sformatf("held tag %h not fenced when its class was fenced", held.tag));
  admit_read_counts(20, 22);
  admit_restore();
  finish_test();
endtask

task automatic t_admit_decerr_limit();
  amo_exp ops[$];
  set_fixed_latency(120, 60);
  admit_limit(0, 2, 3);
  admit_ctrl(1);
  rsp_ready_pct = 40;

  // Illegal requests of requesters at their limits: held, admitted and
  // counted like legal ones, answered DECERR
  for (int k = 0; k < 40; k++) begin
    amo_exp e = admit_op(30 + k % 3, fresh_line(k % 2));
    if (k % 3 == 1) e.size = 1;
    if (k % 5 == 2) e.op = 4'd14;
    amo_send(e);
    ops.push_back(e);
  end
  admit_wait_all(ops);
  admit_read_counts(30, 32);
  rsp_ready_pct = 100;
  admit_restore();
  finish_test();
endtask

// ============================================================================
// The LINES refusal
// ============================================================================

task automatic t_admit_lines();
  bit [39:0] victim = fresh_line(0);
  bit [39:0] missed[$];
  amo_exp    agg[$];
  amo_exp    vic[$];
  amo_exp    join_op;
  longint    raised_at;
  int        taken = 0;
  set_fixed_latency(400, 60);
  set_wb_delay(20000);
  admit_warm(victim, 1);
  admit_class(45, 1);
  admit_limit(1, ADMIT_LIMIT_MAX, ADMIT_LIMIT_MAX, 4);
  admit_ctrl(1);
  amo_follow_admit = 1;

  // Four misses of class 1 in pipeline 0 take its four entries. A request
  // that joins one of them allocates nothing and is accepted at once.
  for (int k = 0; k < 4; k++) begin
    bit [39:0] l = fresh_line(0);
    amo_exp    e = admit_op(45, l);
    missed.push_back(l);
    amo_send(e);
    agg.push_back(e);
  end
  wait_cycles(20);
  join_op = admit_op(45, missed[0] + 40'd8);
  amo_send(join_op);
  while (join_op.t_req == 0) @(cycle_done);
  wait_cycles(12);
  if (join_op.t_acc == 0) fail("a class 1 request joining its own entry waits at LINES 4");

  // Eight more misses are refused while a class 0 victim goes on
  for (int k = 0; k < 8; k++) begin
    amo_exp e = admit_op(45, fresh_line(0));
    amo_send(e);
    agg.push_back(e);
  end
  wait_cycles(40);
  for (int k = 0; k < 8; k++) begin
    amo_exp e = admit_op(1, victim + 40'(8 * k));
    amo_send(e);
    vic.push_back(e);
  end
  admit_wait_all(vic);
  foreach (agg[i]) if (agg[i].t_acc != 0) taken++;
  if (taken != 4) fail($sformatf("%0d lines of class 1 accepted at LINES 4 taken any fill", taken));

  // Raising the limit lets the waiting intake go on at once
  raised_at = cycle;
  admit_limit(1, ADMIT_LIMIT_MAX, ADMIT_LIMIT_MAX, 255);
  wait_cycles(40);
  taken = 0;
  foreach (agg[i]) if (agg[i].t_acc != 0) taken++;
  if (taken != 12)
    fail($sformatf("%0d of 12 class 1 misses accepted within 40 cycles of raising LINES in cycle %0d",
                   taken, raised_at));
  admit_wait_all(agg);
  wait_amo(join_op);

  // With ENABLE clear the limit refuses nothing
  agg.delete();
  admit_limit(1, ADMIT_LIMIT_MAX, ADMIT_LIMIT_MAX, 2);
  admit_ctrl(0);
  for (int k = 0; k < 6; k++) begin
    amo_exp e = admit_op(45, fresh_line(1));
    amo_send(e);
    agg.push_back(e);
  end
  wait_cycles(60);
  taken = 0;
  foreach (agg[i]) if (agg[i].t_acc != 0) taken++;
  if (taken != 6) fail($sformatf("%0d of 6 class 1 misses accepted with ENABLE clear and LINES 2", taken));
  admit_wait_all(agg);
  admit_restore();
  finish_test();
endtask

// ============================================================================
// Response backpressure at a limit
// ============================================================================

task automatic t_admit_rsp_backpressure();
  line_pool pool = new();
  amo_exp   sent[$];
  pool.block(fresh_line(1), 6);
  set_wb_delay(20000);
  for (int r = 0; r < 4; r++) admit_class(r, r);
  for (int c = 0; c < ADMIT_CLASSES; c++) admit_limit(c, 2, 3);
  admit_ctrl(1);
  rsp_ready_pct = 25;
  admit_traffic(n_ops / 2, 0, 3, pool, 10, sent);
  amo_follow_admit = 1;
  admit_traffic(n_ops / 2, 0, 3, pool, 10, sent);
  admit_wait_all(sent);
  admit_read_counts(0, 3);
  rsp_ready_pct = 100;
  admit_restore();
  finish_test();
endtask
