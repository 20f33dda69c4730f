// ============================================================================
// tb_tests_reread.svh : scalar op queued behind a write-back
// ============================================================================

// ============================================================================
// Schedule
// ============================================================================

localparam int REREAD_READ_LATENCY  = 60;
localparam int REREAD_WRITE_LATENCY = 40;
localparam int REREAD_WB_DELAY      = 8;
localparam int REREAD_HOLD          = 50;

// Terms of the bound: one line with requests in the pipeline, one source of
// responses, the op at the head of its queue and an integer ADD
localparam int REREAD_C = 0;
localparam int REREAD_S = 1;
localparam int REREAD_K = 1;

// ============================================================================
// Test
// ============================================================================

// An ADD misses on a line of pipeline 0 and leaves it dirty. Its write-back
// is sent with the completion held, and a second ADD to the line is then
// accepted and queued on the write-pending line. Once the completion is
// released, the re-read must be sent within the cycles of the write-back row
// of the Interface Specification, section 12.2, and the queued op must be
// answered within that row's bound. +STRICT runs it in strict mode, where the
// first op's context end writes the line back instead of the idle timer.
task automatic t_reread();
  bit        strict = $test$plusargs("STRICT");
  bit [39:0] line = fresh_line(0);
  bit [33:0] index = line[39:6];
  string     mode = strict ? "strict" : "folding";
  amo_exp    first;
  amo_exp    queued;
  longint    write_cmd;
  longint    done_at;
  longint    reread_cmd;
  longint    reread_data;
  longint    cmd_bound;
  longint    data_bound;
  longint    avail_bound;
  longint    rsp_bound;
  longint    rw_bound;
  int        credits_at_done = -1;

  set_fixed_latency(REREAD_READ_LATENCY, REREAD_WRITE_LATENCY);
  foreach (sched[s]) begin
    sched[s].rd_credits = 64;
    sched[s].wr_credits = 64;
  end
  apply_reset(3);
  set_wb_delay(REREAD_WB_DELAY);
  if (strict) set_mode(1, 0);

  // Miss that dirties the line, then its write-back with the completion held
  sched[0].hold_done = 1;
  first = amo_op(OP_ADD, 3, line + 40'd8, 128'd1);
  amo_send(first);
  wait_amo(first);
  while (!wr_cmd_count.exists(index)) @(cycle_done);
  write_cmd = wr_cmd_cycle[index];

  // One op queued on the write-pending line
  queued = amo_op(OP_ADD, 3, line + 40'd8, 128'd2);
  amo_send(queued);
  while (queued.t_acc == 0) @(cycle_done);
  wait_cycles(REREAD_HOLD);
  if (queued.t_rsp != 0)
    fail($sformatf("queued ADD answered in cycle %0d with the line's write in flight",
                   queued.t_rsp));
  if (rd_cmd_count[index] != 1)
    fail($sformatf("line %h read %0d times before its write completed", line,
                   rd_cmd_count[index]));

  // Completion released, then the re-read
  sched[0].hold_done = 0;
  while (!sched[0].wr_done_cycle.exists(index)) @(cycle_done);
  done_at = sched[0].wr_done_cycle[index];
  credits_at_done = sched[0].engine_rd;
  wait_amo(queued);
  reread_cmd = rd_cmd_cycle[index];
  reread_data = rd_data_cycle[index];
  set_mode(0, 0);
  finish_test();

  if (rd_cmd_count[index] != 2 || reread_cmd < done_at || reread_data <= reread_cmd) begin
    fail($sformatf("line %h: %0d read commands, write completion at %0d, last read command at %0d, its data at %0d",
                   line, rd_cmd_count[index], done_at, reread_cmd, reread_data));
    return;
  end
  if (credits_at_done <= 0)
    fail("no read credit held at the write completion, so G_r of the bound is unknown");

  // Bounds of the write-back row with G_r = 0, from the completion and, in
  // the table in R and W, from the acceptance with W as seen at the ports
  cmd_bound = done_at + REREAD_CMD_DELAY;
  data_bound = cmd_bound + REREAD_READ_LATENCY;
  avail_bound = data_bound + 4;
  rsp_bound = avail_bound + (REREAD_C + 1) + 4 + (REREAD_S - 1);
  rw_bound = queued.t_acc + REREAD_READ_LATENCY + (done_at - write_cmd) + REREAD_C +
      REREAD_RW_TERM + (REREAD_S - 1);

  $display("MEASURED re-read, %s: first ADD accepted %0d, write command %0d, queued ADD accepted %0d, completion %0d",
           mode, first.t_acc, write_cmd, queued.t_acc, done_at);
  $display("MEASURED re-read, %s: read command %0d cycles after the completion (bound %0d), data at %0d (bound %0d)",
           mode, reread_cmd - done_at, REREAD_CMD_DELAY, reread_data, data_bound);
  $display("MEASURED re-read, %s: queued ADD answered at %0d, %0d cycles inside the bound %0d from the completion and %0d inside the bound %0d from its acceptance",
           mode, queued.t_rsp, rsp_bound - queued.t_rsp, rsp_bound, rw_bound - queued.t_rsp,
           rw_bound);

  if (reread_cmd > cmd_bound)
    fail($sformatf("re-read command %0d cycles after the write completion, the bound is %0d",
                   reread_cmd - done_at, REREAD_CMD_DELAY));
  if (reread_data > data_bound)
    fail($sformatf("re-read data at %0d, after the bound d <= %0d", reread_data, data_bound));
  if (queued.t_rsp > rsp_bound)
    fail($sformatf("queued ADD answered at %0d, after the bound %0d from the completion",
                   queued.t_rsp, rsp_bound));
  if (queued.t_rsp > rw_bound)
    fail($sformatf("queued ADD answered at %0d, after the bound %0d from its acceptance",
                   queued.t_rsp, rw_bound));
endtask
