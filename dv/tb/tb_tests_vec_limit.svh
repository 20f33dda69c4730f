// ============================================================================
// tb_tests_vec_limit.svh : random traffic at the vector op store limit
// ============================================================================

// ============================================================================
// Limit counts
// ============================================================================

localparam int VEC_STORE_MAX = 96;

bit vec_limit_watch = 0;
bit vec_limit_was_held[2];
int vec_limit_held_cycles[2];
int vec_limit_wait_cycles[2];
int vec_limit_reached[2];
int vec_limit_most[2];

// Sampled after the cycle loop has updated vec_held. A vector op at the head
// of a pipeline's requests that the tracker has not yet accepted is taken as
// waiting at the limit.
function automatic void vec_limit_sample();
  for (int p = 0; p < 2; p++) begin
    bit held = (vec_held[p] >= VEC_STORE_MAX);
    bit waiting;
    if (p == 0) waiting = model.exp_amo0.size() > 0 && is_vector_op(model.exp_amo0[0].op);
    else waiting = model.exp_amo1.size() > 0 && is_vector_op(model.exp_amo1[0].op);
    if (held) vec_limit_held_cycles[p]++;
    if (held && waiting) vec_limit_wait_cycles[p]++;
    if (held && !vec_limit_was_held[p]) vec_limit_reached[p]++;
    if (vec_held[p] > vec_limit_most[p]) vec_limit_most[p] = vec_held[p];
    vec_limit_was_held[p] = held;
  end
endfunction

task automatic vec_limit_monitor();
  while (vec_limit_watch) begin
    @(cycle_done);
    vec_limit_sample();
  end
endtask

// ============================================================================
// Traffic
// ============================================================================

// One request per call, waiting for room in its queue, so that AXI requests
// do not pile up while the atomic port is held back
task automatic vec_limit_axi(line_pool shared, bit is_write);
  if (is_write) begin
    while (aw_q.size() >= 4) @(cycle_done);
    axi_write(gen.burst(1, shared.pick()));
  end else begin
    while (ar_q.size() >= 4) @(cycle_done);
    axi_read(gen.burst(0, shared.pick()));
  end
endtask

task automatic vec_limit_amo(amo_exp e);
  while (amo_q.size() >= 4) @(cycle_done);
  amo_send(e);
endtask

task automatic vec_limit_pace();
  if (ar_q.size() >= 2 || aw_q.size() >= 2 || amo_q.size() >= 2) @(cycle_done);
endtask

// Vector ops to the accumulators of one pipeline, with scalar atomics on
// them and on the shared lines, and AXI reads, partial and full writes on
// the shared lines
task automatic vec_limit_storm(bit [39:0] targets[$], line_pool shared, int n_vec, int pct_read,
                               int pct_write);
  int sent = 0;
  int max_len = gen.max_len;
  int pct_full = gen.pct_full;

  // Short write bursts, a third of them full. Partial writes queued on a
  // fill hold store entries for the whole read, and long bursts of them
  // would take the entries the vector ops are meant to fill.
  gen.pct_vec  = 0;
  gen.max_len  = 2;
  gen.pct_full = 35;

  while (sent < n_vec) begin
    int r = $urandom_range(0, 99);
    if (r < pct_read) begin
      vec_limit_axi(shared, 0);
    end else if (r < pct_read + pct_write) begin
      vec_limit_axi(shared, 1);
    end else begin
      bit [39:0] target = targets[$urandom_range(0, targets.size() - 1)];
      int        kind = $urandom_range(0, 99);
      if (kind < 84) begin
        vec_limit_amo(gen.vector(target));
        sent++;
      end else if (kind < 92) begin
        vec_limit_amo(gen.amo(target));
      end else if (kind < 96) begin
        vec_limit_amo(gen.vector(shared.pick()));
      end else begin
        vec_limit_amo(gen.amo(shared.pick()));
      end
    end
    vec_limit_pace();
  end

  gen.max_len  = max_len;
  gen.pct_full = pct_full;
endtask

// Reads, writes and atomics over every line, 30% of the atomics vector ops
task automatic vec_limit_mixed(line_pool shared, int n, int pct_read, int pct_write);
  gen.pct_vec = 30;
  for (int i = 0; i < n; i++) begin
    int r = $urandom_range(0, 99);
    if (r < pct_read) vec_limit_axi(shared, 0);
    else if (r < pct_read + pct_write) vec_limit_axi(shared, 1);
    else vec_limit_amo(gen.amo(shared.pick()));
    vec_limit_pace();
  end
endtask

// ============================================================================
// Test
// ============================================================================

// Storms of vector ops, each aimed at a few accumulators of one pipeline,
// alternate with mixed random traffic over every line. In folding mode three
// storms in four start after a quiet spell long enough for the accumulators
// to be written back, so that their ops queue on a fill. amo_rsp_ready stays
// high, because the count of vector ops accepted and not yet answered is the
// only view of the entries held, and a held response would inflate it.
task automatic t_vec_limit(bit strict);
  bit [39:0] hot[2][$];
  line_pool  shared = new();
  line_pool  accumulators = new();
  int        storms = 12;
  int        mixed = 120;
  int        first = $urandom_range(0, 1);
  int        storms_on[2] = '{0, 0};
  int        storms_held[2] = '{0, 0};
  int        n_vec_storms = 0;

  void'($value$plusargs("STORMS=%d", storms));
  void'($value$plusargs("MIXED=%d", mixed));

  // Four accumulators per pipeline and eight shared lines
  accumulators.block(fresh_line(0), 8);
  foreach (accumulators.lines[i]) hot[accumulators.lines[i][6]].push_back(accumulators.lines[i]);
  shared.block(fresh_line(0), 8);
  foreach (accumulators.lines[i]) shared.lines.push_back(accumulators.lines[i]);

  // Reads long enough in folding mode for a storm to fill the store on one
  // fill. Strict mode reads each op's line again, so shorter reads keep the
  // drain of 96 held ops within a few thousand cycles.
  foreach (sched[s]) begin
    sched[s].rd_lat_min = strict ? 30 : 120;
    sched[s].rd_lat_max = strict ? 120 : 360;
  end
  if (strict) set_mode(1, 0);

  // Write bursts of at most four beats, to keep partial writes from taking
  // the store entries that the vector ops are meant to fill
  gen.max_len   = 4;
  gen.pct_long  = 0;
  rready_pct    = 85;
  bready_pct    = 85;
  rsp_ready_pct = 100;

  vec_peak_clear();
  vec_limit_watch = 1;
  fork
    vec_limit_monitor();
  join_none

  for (int k = 0; k < storms; k++) begin
    int        p = (first + k) % 2;
    int        n_targets = strict ? $urandom_range(2, 4) : $urandom_range(1, 2);
    int        n_vec = strict ? $urandom_range(130, 180) : $urandom_range(150, 230);
    int        held_before = vec_limit_held_cycles[p];
    bit [39:0] targets[$];

    // Accumulators of this storm
    targets = hot[p];
    targets.shuffle();
    while (targets.size() > n_targets) void'(targets.pop_back());

    // Quiet spell, so that idle accumulators are written back
    if (!strict && $urandom_range(0, 3) != 0) begin
      wait_idle();
      wait_cycles(wb_delay_now + 300);
    end

    vec_limit_storm(targets, shared, n_vec, 8, 8);
    n_vec_storms += n_vec;

    // Mixed traffic on every line, while the storm drains
    vec_limit_mixed(shared, mixed, 20, 25);

    storms_on[p]++;
    if (vec_limit_held_cycles[p] > held_before) storms_held[p]++;
  end

  set_mode(0, 0);
  finish_test();
  vec_limit_watch = 0;

  for (int p = 0; p < 2; p++) begin
    $display("MEASURED vector store limit, pipeline %0d%s: %0d vector ops held in %0d cycles, reached %0d times, in %0d of %0d storms, a vector op waiting in %0d of those cycles, at most %0d accepted and not answered",
             p, strict ? ", strict" : "", VEC_STORE_MAX, vec_limit_held_cycles[p],
             vec_limit_reached[p], storms_held[p], storms_on[p], vec_limit_wait_cycles[p],
             vec_limit_most[p]);
    if (vec_limit_held_cycles[p] == 0)
      fail($sformatf("vector ops of pipeline %0d never held %0d store entries", p, VEC_STORE_MAX));
  end
  $display("MEASURED %0d vector ops in %0d storms, %0d vector ops in all", n_vec_storms, storms,
           model.n_vec_total);
endtask
