// ============================================================================
// tb_tests_yield.svh : READY bursts behind four yielding hot lines
// ============================================================================

// One integer atomic of victim v to its line of pipeline 0
function automatic amo_exp yield_victim_op(int v);
  int         size = $urandom_range(2, 4);
  bit  [39:0] addr = victim_line[v][0] + 40'($urandom_range(0, 64 / (1 << size) - 1) * (1 << size));
  bit  [ 3:0] op = 4'($urandom_range(int'(OP_SWAP), int'(OP_CAS)));
  amo_exp     e = amo_op(op, 3'(size), addr, {$urandom(), $urandom(), $urandom(), $urandom()},
                         {$urandom(), $urandom(), $urandom(), $urandom()});
  e.src = 8'(VICTIM_FIRST + v);
  return e;
endfunction

// The aggressor keeps ops queued on four hot lines of pipeline 0 with
// YIELD_OPS 1, as in admit_victims_yield, so that every context is busy and
// yields after each op. Each round presents one atomic to each of <burst>
// buffered victim lines of pipeline 0 back to back, so that the victims wait
// READY together behind the hot lines and behind one another. Every victim
// is checked against the bound of section 17.7 as t_admit_victims works it
// out, and the smallest margin is the figure.
task automatic t_yield_burst(int burst, int rounds);
  amo_exp warm[$];
  amo_exp round_ops[$];
  string  label = $sformatf("burst of %0d victim lines behind four hot lines, YIELD_OPS 1", burst);
  int     worst = 0;
  int     late = -1000;
  int     n_over = 0;
  longint late_at = 0;

  void'($value$plusargs("ROUNDS=%d", rounds));
  if (burst > VICTIMS) burst = VICTIMS;
  foreach (sched[s]) begin
    sched[s].rd_credits = 64;
    sched[s].wr_credits = 64;
  end
  apply_reset(3);
  set_fixed_latency(120, 60);
  set_wb_delay(20000);
  amo_follow_admit = 1;
  rsp_ready_pct    = 100;
  valid_pct        = 100;

  // Classes and limits of the admission case of section 17.12
  aggressor_kind    = AGGR_FOUR_LINES;
  aggressor_sources = 1;
  apb_write(REG_ADMIT_CLASS + 12'(4 * (VICTIM_FIRST / 16)), {16{2'(VICTIM_CLASS)}});
  admit_class(AGGRESSOR_FIRST, AGGRESSOR_CLASS);
  admit_limit(AGGRESSOR_CLASS, 32);
  admit_ctrl(1, 1);

  // Victim lines, idle and dirty in their buffers
  victim_ops.delete();
  aggressor_ops.delete();
  for (int v = 0; v < burst; v++) begin
    amo_exp e;
    victim_line[v][0] = fresh_line(0);
    e = amo_op(OP_ADD, 3, victim_line[v][0], 128'd1);
    e.src = 8'(VICTIM_FIRST + v);
    amo_send(e);
    warm.push_back(e);
  end
  foreach (warm[i]) wait_amo(warm[i]);
  wait_cycles(20);

  // Hot lines in their steady state
  aggressor_lines.delete();
  repeat (4) aggressor_lines.push_back(fresh_line(0));
  aggressor_stop = 0;
  fork
    aggressor_loop();
  join_none
  foreach (aggressor_lines[i]) while (!rd_data_cycle.exists(aggressor_lines[i][39:6])) @(cycle_done);
  wait_cycles(300);

  // Bursts, each once the one before has been answered
  for (int r = 0; r < rounds; r++) begin
    round_ops.delete();
    for (int v = 0; v < burst; v++) begin
      amo_exp e = yield_victim_op(v);
      amo_send(e);
      round_ops.push_back(e);
      victim_ops.push_back(e);
    end
    foreach (round_ops[i]) wait_amo(round_ops[i]);
    wait_cycles($urandom_range(8, 40));
  end
  aggressor_stop = 1;
  while (aggressor_running) @(cycle_done);
  wait_idle();

  // Each victim against its bound
  foreach (victim_ops[i]) begin
    amo_exp e = victim_ops[i];
    longint bound = yield_bound(0, e.t_acc, e.t_rsp, 1);
    int     lat = int'(e.t_rsp - e.t_shown);
    if (lat > worst) worst = lat;
    if (int'(e.t_rsp - bound) > late) begin
      late    = int'(e.t_rsp - bound);
      late_at = e.t_acc;
    end
    if (e.t_rsp > bound) begin
      n_over++;
      if (n_over <= 5)
        fail($sformatf("victim tag %h requester %0d: presented %0d, accepted %0d, response %0d, %0d lines with ops in the wait, bound of section 17.7 %0d",
                       e.tag, e.src, e.t_shown, e.t_acc, e.t_rsp, wait_lines(0, e.t_acc, e.t_rsp), bound));
    end
  end
  $display("MEASURED %s: %0d victim atomics in %0d rounds, worst %0d cycles from presentation, %0d past the bound",
           label, victim_ops.size(), rounds, worst, n_over);
  $display("MEASURED closest victim to the bound accepted in cycle %0d with %0d lines busy", late_at,
           busy_lines(0, late_at));
  victim_worst_show(0, 4);
  $display("figure: worst victim response against the bound of section 17.7, %s: %0d cycles %s", label,
           late < 0 ? -late : late, late <= 0 ? "inside" : "late");
  measured({"victim response against the bound of section 17.7, ", label}, real'(late), "cycles late", "<= 0",
           late <= 0);
  set_wb_delay(0);
  finish_test();
endtask
