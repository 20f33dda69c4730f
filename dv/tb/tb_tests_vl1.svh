// ============================================================================
// tb_tests_vl1.svh : vector op refused beside a write-pending line
// ============================================================================

// ============================================================================
// Schedule
// ============================================================================

localparam int VL1_READ_LATENCY  = 60;
localparam int VL1_WRITE_LATENCY = 40;
localparam int VL1_WB_DELAY      = 8;
localparam int VL1_HOLD          = 200;
localparam int VL1_WAITING_OPS   = 4;
localparam int VL1_SCALAR_LINES  = 3;

// Terms of the latency bound for this schedule. Before the waiting op is
// accepted, its line is the only one of pipeline 0 with requests, so c = 0.
// Once it is accepted, the scalars behind it may fill the other contexts.
localparam int VL1_C_WAIT = 0;
localparam int VL1_C_AFTER = 3;
localparam int VL1_SOURCES = 2;
localparam int VL1_SOURCE_TURN = 4;

// Re-read command after the write completion with G_r = 0, and the
// constant of the bound in R and W, from the write-back row of the
// Interface Specification, section 12.2
localparam int REREAD_CMD_DELAY = 4;
localparam int REREAD_RW_TERM = 17;

// Re-read of the written-back line, seen from the scheduler ports
bit     vl1_watch = 0;
longint vl1_done_at = 0;
longint vl1_reread_cmd = 0;
longint vl1_reread_data = 0;
int     vl1_credits_at_done = -1;

task automatic vl1_reread_monitor(bit [33:0] index);
  while (vl1_watch) begin
    @(cycle_done);
    if (vl1_done_at == 0 && sched[0].wr_done_cycle.exists(index)) begin
      vl1_done_at = sched[0].wr_done_cycle[index];
      vl1_credits_at_done = sched[0].engine_rd;
    end
    if (vl1_done_at != 0 && vl1_reread_cmd == 0 && rd_cmd_cycle.exists(index) &&
        rd_cmd_cycle[index] >= vl1_done_at)
      vl1_reread_cmd = rd_cmd_cycle[index];
    if (vl1_reread_cmd != 0 && vl1_reread_data == 0 && rd_data_cycle.exists(index) &&
        rd_data_cycle[index] > vl1_reread_cmd)
      vl1_reread_data = rd_data_cycle[index];
  end
endtask

// ============================================================================
// Fill of the store
// ============================================================================

// 128 partial writes to the line: six FIXED bursts of 16 beats on 8-byte
// words, then single narrow beats of 1 to 32 bytes
function automatic void vl1_partial_writes(bit [39:0] line, output axi_burst writes[$]);
  for (int i = 0; i < 6; i++)
    writes.push_back(gen.write_burst(8'($urandom_range(0, 255)), line + 40'(8 * i), 15, 3,
                                     BURST_FIXED));
  for (int i = 0; i < 32; i++) begin
    int size = $urandom_range(0, 5);
    int offset = $urandom_range(0, (64 >> size) - 1) << size;
    writes.push_back(gen.write_burst(8'($urandom_range(0, 255)), line + 40'(offset), 0, size,
                                     BURST_INCR));
  end
endfunction

// ============================================================================
// Test
// ============================================================================

// A dirty idle line of pipeline 0 is written back with its completion held.
// The requests queued on it then hold every store entry (128 partial writes)
// or the vector limit (96 vector ops). Vector ops to the same line follow,
// with scalar atomics to other lines of both pipelines behind them, and an
// AXI read of the line and of another line beside them. The completion is
// released after a while. The first vector op behind the fill must be
// refused, must not hold back the re-read of its line, and must be accepted
// once an entry is returned.
task automatic t_vl1(bit strict, bit at_limit);
  bit [39:0] line = fresh_line(0);
  bit [33:0] index = line[39:6];
  int        holders = at_limit ? VEC_STORE_MAX : 128;
  int        hold = VL1_HOLD;
  int        pwrite_before;
  int        vec_before;
  axi_burst  writes[$];
  axi_burst  reads[$];
  amo_exp    fill[$];
  amo_exp    waiting[$];
  amo_exp    scalars[$];
  amo_exp    all[$];
  longint    write_back;
  longint    released;
  longint    head_bound;
  longint    longest_bound;
  longint    accept_bound;
  longint    response_bound;
  longint    first_scalar[2] = '{0, 0};
  longint    reread_cmd_bound;
  longint    reread_data_bound;
  string     mode = strict ? "strict" : "folding";
  string     cause = at_limit ? "vector limit" : "full store";

  void'($value$plusargs("HOLD=%d", hold));

  // Fixed latencies, credits for every read and write, small WB_DELAY
  set_fixed_latency(VL1_READ_LATENCY, VL1_WRITE_LATENCY);
  foreach (sched[s]) begin
    sched[s].rd_credits = 64;
    sched[s].wr_credits = 64;
  end
  apply_reset(3);
  set_wb_delay(VL1_WB_DELAY);
  if (strict) set_mode(1, 0);
  vec_peak_clear();

  // Write-back in flight
  sched[0].hold_done = 1;
  vl1_watch = 1;
  fork
    vl1_reread_monitor(index);
  join_none
  begin
    axi_burst w = wr_full(line, gen.vector_value(0));
    axi_write(w);
    wait_burst(w);
  end
  while (!wr_cmd_count.exists(index)) @(cycle_done);
  write_back = wr_cmd_cycle[index];

  // Store entries taken by requests queued on the line
  pwrite_before = model.n_acc[KIND_PWRITE];
  vec_before = model.n_vec_acc[0];
  if (at_limit) begin
    for (int k = 0; k < holders; k++) begin
      amo_exp e = vec_rand(OP_VFADD32, line);
      fill.push_back(e);
      all.push_back(e);
      amo_send(e);
    end
    while (model.n_vec_acc[0] - vec_before < holders) @(cycle_done);
  end else begin
    vl1_partial_writes(line, writes);
    foreach (writes[i]) axi_write(writes[i]);
    while (model.n_acc[KIND_PWRITE] - pwrite_before < holders) @(cycle_done);
  end
  wait_cycles(10);
  if (sched[0].wr_done_cycle.exists(index)) fail("write completion of the line returned while held");

  // Vector ops to the line, then scalars to other lines of both pipelines
  for (int k = 0; k < VL1_WAITING_OPS; k++) begin
    amo_exp e = vec_rand(OP_VFADD32, line);
    waiting.push_back(e);
    all.push_back(e);
    amo_send(e);
  end
  for (int j = 0; j < VL1_SCALAR_LINES; j++) begin
    bit [39:0] other[2] = '{fresh_line(0), fresh_line(1)};
    for (int k = 0; k < 2; k++) begin
      foreach (other[p]) begin
        amo_exp e = (k == 0) ? amo_op(OP_ADD, 3, other[p] + 40'(8 * j), 128'(j + 1)) :
            amo_op(OP_FADD, 2, other[p] + 40'(4 * j + 32), 128'h3f80_0000);
        scalars.push_back(e);
        all.push_back(e);
        amo_send(e);
      end
    end
  end

  // AXI reads beside the wait, which need no store entry
  reads.push_back(rd_line(line));
  reads.push_back(rd_line(fresh_line(0)));
  foreach (reads[i]) axi_read(reads[i]);

  // The line stays write-pending while the vector op waits
  while (waiting[0].t_req == 0) @(cycle_done);
  wait_cycles(hold);
  if (waiting[0].t_acc != 0)
    fail($sformatf("vector op accepted in cycle %0d with the %s and the line's write in flight",
                   waiting[0].t_acc, cause));
  foreach (reads[i])
    if (reads[i].acc_count == 0)
      fail($sformatf("AXI read of %h not accepted while a vector op waited", reads[i].addr));

  released = cycle;
  sched[0].hold_done = 0;
  foreach (all[i]) wait_amo(all[i]);
  foreach (reads[i]) wait_burst(reads[i]);
  set_mode(0, 0);
  finish_test();
  vl1_watch = 0;

  // Re-read of the line, with G_r = 0 while read credits are held
  if (vl1_done_at == 0 || vl1_reread_cmd == 0 || vl1_reread_data == 0) begin
    fail($sformatf("line %h: write completion at %0d, re-read command at %0d, its data at %0d",
                   line, vl1_done_at, vl1_reread_cmd, vl1_reread_data));
    return;
  end
  if (vl1_credits_at_done <= 0)
    fail("no read credit held at the write completion, so G_r of the bound is unknown");

  // Re-read command and data against the write-back row
  reread_cmd_bound = vl1_done_at + REREAD_CMD_DELAY;
  reread_data_bound = reread_cmd_bound + VL1_READ_LATENCY;
  if (vl1_reread_cmd > reread_cmd_bound)
    fail($sformatf("re-read command %0d cycles after the write completion, the bound is %0d",
                   vl1_reread_cmd - vl1_done_at, REREAD_CMD_DELAY));
  if (vl1_reread_data > reread_data_bound)
    fail($sformatf("re-read data at %0d, after the bound d <= %0d", vl1_reread_data,
                   reread_data_bound));

  // End of the wait. It ends at the first entry returned, and the oldest
  // holder, at the head of the line's queue after the re-read, returns its
  // entry within its own bound (write-back decided, k = 1). A vector op
  // holder adds 2f and its operand read. Then one turn of the source
  // arbiter.
  head_bound = reread_data_bound + 4 + (VL1_C_WAIT + 1) + 4 + (VL1_SOURCES - 1) +
      (at_limit ? 2 + 1 : 0);
  longest_bound = head_bound + (holders - 1) * (VL1_C_WAIT + 1) * VL1_SOURCES;
  accept_bound = head_bound + VL1_SOURCE_TURN;
  if (waiting[0].t_acc <= vl1_done_at)
    fail($sformatf("vector op accepted in cycle %0d, before the write completion at %0d",
                   waiting[0].t_acc, vl1_done_at));
  if (waiting[0].t_acc > accept_bound)
    fail($sformatf("vector op accepted in cycle %0d, after the end of its wait bound %0d",
                   waiting[0].t_acc, accept_bound));

  // Response, as a write-back decided line with every holder queued ahead.
  // Strict mode takes one queued op per residency, for which section 12.2
  // gives no period, so only the acceptance is held to a bound there.
  begin
    int ahead = holders;
    int c = VL1_C_AFTER;
    int period = (c + 1) * VL1_SOURCES;
    if (at_limit && 3 + c > period) period = 3 + c;
    response_bound = waiting[0].t_acc + VL1_READ_LATENCY + VL1_WRITE_LATENCY + c + REREAD_RW_TERM +
        ahead * period + 2 + (VL1_SOURCES - 1) + 1;
  end
  if (!strict && waiting[0].t_rsp > response_bound)
    fail($sformatf("vector op answered in cycle %0d, after its bound %0d", waiting[0].t_rsp,
                   response_bound));

  // First handshake of each pipeline's scalars, all sent behind the vector ops
  foreach (scalars[i]) begin
    int p = scalars[i].pipe;
    if (first_scalar[p] == 0 || scalars[i].t_req < first_scalar[p]) first_scalar[p] = scalars[i].t_req;
  end

  $display("MEASURED VL-1 %s, %s: write-back command at %0d, completion released at %0d and returned at %0d, re-read command at %0d, data at %0d",
           cause, mode, write_back, released, vl1_done_at, vl1_reread_cmd, vl1_reread_data);
  $display("MEASURED VL-1 %s, %s: re-read command %0d cycles after the completion (bound %0d), data %0d cycles inside the bound d <= completion + %0d + G_r + R",
           cause, mode, vl1_reread_cmd - vl1_done_at, REREAD_CMD_DELAY,
           reread_data_bound - vl1_reread_data, REREAD_CMD_DELAY);
  foreach (waiting[k])
    $display("MEASURED VL-1 %s, %s: vector op %0d handshake %0d, accepted %0d, answered %0d, waited %0d cycles from handshake to response",
             cause, mode, k, waiting[k].t_req, waiting[k].t_acc, waiting[k].t_rsp,
             waiting[k].t_rsp - waiting[k].t_req);
  $display("MEASURED VL-1 %s, %s: first vector op accepted %0d cycles inside its bound %0d (oldest holder), %0d inside the bound of the longest-waiting holder",
           cause, mode, accept_bound - waiting[0].t_acc, accept_bound,
           longest_bound + VL1_SOURCE_TURN - waiting[0].t_acc);
  if (strict)
    $display("MEASURED VL-1 %s, %s: first vector op answered at %0d, response bound not computed in strict mode",
             cause, mode, waiting[0].t_rsp);
  else
    $display("MEASURED VL-1 %s, %s: first vector op answered %0d cycles inside its bound %0d",
             cause, mode, response_bound - waiting[0].t_rsp, response_bound);
  $display("MEASURED VL-1 %s, %s: first scalar handshake %0d (pipeline 0) and %0d (pipeline 1), most vector ops accepted and not answered %0d",
           cause, mode, first_scalar[0], first_scalar[1], vec_held_peak[0]);
endtask

// The re-read test uses the constants of the write-back row above
`include "tb_tests_reread.svh"
