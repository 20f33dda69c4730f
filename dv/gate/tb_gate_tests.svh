// ============================================================================
// tb_gate_tests.svh : tests of the netlist with the admission limits on
// ============================================================================

// ----------------------------------------------------------------------------
// Requesters and limits
// ----------------------------------------------------------------------------

// Requesters 0 to 3 sit in class 1 and 4 to 7 in class 2, both with small
// REQ and CLASS limits, 8 and 9 in the fenced class 3, and 10 and 11 stay
// in class 0 at the reset limits
localparam int GATE_ADMIT_REQUESTERS = 12;
localparam int GATE_ADMIT_PCT_MISS = 15;
localparam int GATE_ADMIT_YIELD_OPS = 4;

function automatic int gate_admit_class(int r);
  if (r < 4) return 1;
  if (r < 8) return 2;
  if (r < 10) return 3;
  return 0;
endfunction

function automatic bit [31:0] gate_admit_table();
  bit [31:0] v = 0;
  for (int r = 0; r < GATE_ADMIT_REQUESTERS; r++) v[2*r+:2] = 2'(gate_admit_class(r));
  return v;
endfunction

function automatic int gate_admit_src(bit fenced_too);
  int r = $urandom_range(0, GATE_ADMIT_REQUESTERS - 1);
  while (!fenced_too && gate_admit_class(r) == 3) r = $urandom_range(0, GATE_ADMIT_REQUESTERS - 1);
  return r;
endfunction

// ----------------------------------------------------------------------------
// Traffic
// ----------------------------------------------------------------------------

// Random atomics over the pool with some misses to fresh lines, at most
// four queued at the upstream
task automatic gate_admit_traffic(int n, line_pool pool, bit fenced_too, ref amo_exp sent[$]);
  for (int i = 0; i < n; i++) begin
    amo_exp    e;
    bit [39:0] l = ($urandom_range(0, 99) < GATE_ADMIT_PCT_MISS) ? fresh_line($urandom_range(0, 1)) :
        pool.pick();
    while (amo_q.size() >= 4) @(cycle_done);
    e     = gen.amo(l);
    e.src = 8'(gate_admit_src(fenced_too));
    amo_send(e);
    sent.push_back(e);
    if ($urandom_range(0, 2) == 0) @(cycle_done);
  end
endtask

// ----------------------------------------------------------------------------
// Test
// ----------------------------------------------------------------------------

task automatic t_gate_admit();
  line_pool pool = new();
  amo_exp   sent[$];
  bit       counts_on = 1;
  int       held = 0;
  int       fenced = 0;
  pool.block(fresh_line(0), 8);
  set_fixed_latency(60, 40);
  set_wb_delay(400);
  rsp_ready_pct = 50;

  // Classes first, while every count is zero, then limits and ENABLE
  apb_write(REG_ADMIT_CLASS, gate_admit_table());
  admit_limit(1, 2, 5, 4);
  admit_limit(2, 1, 3);
  admit_limit(3, 0);
  admit_ctrl(1, GATE_ADMIT_YIELD_OPS);
  wait_cycles(4);

  // An upstream in queue order, fenced requesters among the others, then
  // one that follows the vector. The fenced requesters are left out of the
  // second half, because a following upstream never presents them.
  fork
    begin
      gate_admit_traffic(n_ops / 2, pool, 1, sent);
      foreach (sent[i]) while (sent[i].t_req == 0) @(cycle_done);
      amo_follow_admit = 1;
      gate_admit_traffic(n_ops - n_ops / 2, pool, 0, sent);
      counts_on = 0;
    end
    while (counts_on) begin
      wait_cycles($urandom_range(100, 300));
      admit_read_counts(0, 1);
    end
  join
  admit_wait_all(sent);
  admit_read_counts(0, GATE_ADMIT_REQUESTERS - 1);

  // The run must have held and fenced requests to show the limits at work
  foreach (sent[i]) begin
    if (sent[i].held) held++;
    if (sent[i].fenced) fenced++;
    if (sent[i].fenced != (gate_admit_class(int'(sent[i].src)) == 3))
      fail($sformatf("tag %h of requester %0d in class %0d fenced %0d", sent[i].tag, sent[i].src,
                     sent[i].adm_class, sent[i].fenced));
  end
  $display("gate admit: %0d requests, %0d held in the input register, %0d fenced, class peaks %0d %0d %0d %0d",
           sent.size(), held, fenced, adm_count_peak[0], adm_count_peak[1], adm_count_peak[2],
           adm_count_peak[3]);
  if (held == 0) fail("no request was held, so the REQ and CLASS limits never acted");
  if (fenced == 0) fail("no request was fenced");
  rsp_ready_pct = 100;
  admit_restore();
  finish_test();
endtask

// Claimed as the tests of the dispatch list claim theirs
initial begin
  wait (test_go);
  if (test_name == "gate_admit") begin
    test_claimed = 1;
    t_gate_admit();
    test_done = 1;
  end
end
