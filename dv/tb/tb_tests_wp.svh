// ============================================================================
// tb_tests_wp.svh : lines with a write pending, reset and early write-back
// ============================================================================

// ============================================================================
// Helpers
// ============================================================================

localparam int WP_READ = 0;
localparam int WP_PWRITE = 1;
localparam int WP_AMO = 2;
localparam int WP_FADD = 3;
localparam int WP_FWRITE = 4;
localparam int WP_KINDS = 5;

// How a write is kept pending
localparam int WP_LONG = 0;
localparam int WP_NO_CREDIT = 1;
localparam int WP_DONE_HELD = 2;

string wp_kind_name[WP_KINDS] = '{"read", "partial write", "atomic", "FP add", "full write"};

// One request of a kind to a line
task automatic wp_send(int kind, bit [39:0] l, output amo_exp e, output axi_burst b);
  e = null;
  b = null;
  case (kind)
    WP_READ: b = rd_line(l);
    WP_PWRITE: b = wr_bytes(l + 40'd24, 3, gen.rand_line());
    WP_AMO: e = amo_op(OP_ADD, 3, l + 40'd8, 128'h1_0000);
    WP_FADD: e = amo_op(OP_FADD, 3, l + 40'd16, 128'h3ff0_0000_0000_0000);
    default: b = wr_full(l, gen.rand_line());
  endcase
  if (e != null) amo_send(e);
  else if (kind == WP_READ) axi_read(b);
  else axi_write(b);
endtask

function automatic longint wp_acc_cycle(amo_exp e, axi_burst b);
  if (e != null) return e.t_acc;
  return b.t_first_acc;
endfunction

// Dirty line with its write-back decided at once. The op is not waited for,
// because it is not executed while write credits are withheld and the
// write-out queue and the contexts are full.
task automatic wp_dirty(bit [39:0] l, int k);
  amo_exp e = amo_op(OP_ADD, 3, l + 40'd8, 128'(k + 1));
  amo_send(e);
  while (!rd_data_cycle.exists(l[39:6])) @(cycle_done);
  wait_cycles(6);
endtask

task automatic wp_hold(int how, bit on);
  foreach (sched[s]) begin
    case (how)
      WP_NO_CREDIT: sched[s].hold_wr = on;
      WP_DONE_HELD: sched[s].hold_done = on;
      default: ;
    endcase
  end
endtask

task automatic wp_setup(int how);
  if (how == WP_LONG) begin
    foreach (sched[s]) begin
      sched[s].wr_lat_min = 1500;
      sched[s].wr_lat_max = 1600;
    end
  end
  wp_hold(how, 1);

  // No write credit may be in the engine when the credits are withheld
  if (how == WP_NO_CREDIT) apply_reset(3);
  set_wb_delay(0);
  hang_cycles = 60000;
endtask

// ============================================================================
// Each kind of request to a line whose write is pending
// ============================================================================

// Requests sent to a line with a write pending, checked at the end
typedef struct {
  bit [33:0] line;
  int        kind;
  amo_exp    amo;
  axi_burst  burst;
  longint    t_first_write;
} wp_case_t;

wp_case_t wp_cases[$];

// The cycle of the first write command of a line, once it comes
task automatic wp_note_first_write(int index);
  bit [33:0] idx = wp_cases[index].line;
  while (!wr_cmd_count.exists(idx)) @(cycle_done);
  wp_cases[index].t_first_write = wr_cmd_cycle[idx];
endtask

// One kind swept over the cycles after the first op's read data return, so
// that the first few join the line before its write-back is decided
task automatic wp_kind_sweep(int kind, int offsets);
  for (int off = 0; off < offsets; off++) begin
    bit [39:0] l = fresh_line((off + kind) % 2);
    amo_exp    first = amo_op(OP_ADD, 3, l + 40'd8, 128'(off + 1));
    wp_case_t  c;
    amo_send(first);
    while (!rd_data_cycle.exists(l[39:6])) @(cycle_done);
    wait_cycles(off);
    c.line          = l[39:6];
    c.kind          = kind;
    c.t_first_write = -1;
    wp_send(kind, l, c.amo, c.burst);
    wp_cases.push_back(c);
    begin
      automatic int index = wp_cases.size() - 1;
      fork
        wp_note_first_write(index);
      join_none
    end
  end
endtask

// A request accepted after the line's write command was sent found the
// write-back decided, so it must be served by a new read of the line. This
// holds for a full write too.
function automatic void wp_check_rereads();
  int n = 0;
  foreach (wp_cases[i]) begin
    wp_case_t c = wp_cases[i];
    longint   t_acc = wp_acc_cycle(c.amo, c.burst);
    if (c.t_first_write < 0 || t_acc <= c.t_first_write) continue;
    n++;
    if (!rd_cmd_count.exists(c.line) || rd_cmd_count[c.line] < 2)
      fail($sformatf("%s of line %h accepted in cycle %0d after its write command in cycle %0d, served without a new read",
                     wp_kind_name[c.kind], c.line, t_acc, c.t_first_write));
  end
  $display("write pending: %0d requests, %0d of them accepted after the line's write command",
           wp_cases.size(), n);
endfunction

task automatic t_wp_hit(int how);
  wp_setup(how);
  for (int kind = 0; kind < WP_KINDS; kind++) begin
    automatic int k = kind;
    fork
      wp_kind_sweep(k, 28);
    join_none
  end
  wait_cycles(1);
  while (wp_cases.size() < 28 * WP_KINDS) @(cycle_done);
  wait_cycles(400);
  wp_hold(how, 0);
  finish_test();
  wp_check_rereads();
endtask

// ============================================================================
// Second and third write-backs of a line whose first write is pending
// ============================================================================

// Full writes, an atomic and a partial write follow a line's write-back
// while its write is pending, with completions held long or with credits
// withheld. Each new residency waits for the completion and a new read, so
// the writes of a line reach the scheduler one at a time and in order, and
// the last one carries every request.
task automatic t_wp_second_wb(int how);
  bit [39:0] lines[$];
  wp_setup(how);
  for (int i = 0; i < 24; i++) begin
    bit [39:0] l = fresh_line(i % 2);
    lines.push_back(l);
    wp_dirty(l, i);
    wait_cycles(i % 6);
    axi_write(wr_full(l, gen.rand_line()));
    if (i % 3 != 0) begin
      wait_cycles(i % 5);
      axi_write(wr_full(l, gen.rand_line()));
    end
    if (i % 4 == 1) amo_send(amo_op(OP_ADD, 3, l + 40'd8, 128'd5));
    if (i % 4 == 2) axi_write(wr_bytes(l + 40'd40, 3, gen.rand_line()));
  end
  wait_cycles(600);
  wp_hold(how, 0);

  // Reads after the writes see the last of them
  foreach (lines[i]) axi_read(rd_line(lines[i]));
  finish_test();

  // With credits withheld the requests may all join one residency
  if (how != WP_LONG) return;
  foreach (lines[i]) begin
    bit [33:0] idx = lines[i][39:6];
    if (!wr_cmd_count.exists(idx) || wr_cmd_count[idx] < 2)
      fail($sformatf("line %h written %0d times, expected a second write-back", idx,
                     wr_cmd_count.exists(idx) ? wr_cmd_count[idx] : 0));
  end
endtask

// ============================================================================
// Write-pending table full
// ============================================================================

// First with write credits withheld: each subchannel queues 4 codewords and
// its four contexts then hold lines waiting to be written back, after which
// no queued op is executed but requests are accepted until buffers run out.
// ADDs go to distinct lines of pipeline 0 and partial writes to distinct
// lines of pipeline 1. Then with credits and 300 to 400-cycle completions,
// random traffic over many lines keeps all 128 slots busy, which shows as
// 128 writes outstanding at the scheduler.
task automatic t_wp_table_full();
  int       n = 400;
  int       contexts = 4;
  int       queued = 4;
  int       buffers = 64;
  longint   t_quiet;
  int       answered;
  int       accepted_wr;
  line_pool p = new();
  foreach (sched[s]) begin
    sched[s].wr_lat_min = 300;
    sched[s].wr_lat_max = 400;
  end
  wp_hold(WP_NO_CREDIT, 1);
  apply_reset(3);
  set_wb_delay(0);
  hang_cycles = 60000;
  max_writes = 512;
  for (int i = 0; i < n; i++) begin
    amo_send(amo_op(OP_ADD, 3, 40'h40_0000_0000 + 40'(128 * i) + 40'd8, 128'd1));
    axi_write(wr_bytes(40'h50_0000_0000 + 40'(128 * i) + 40'd64 + 40'd16, 3, gen.rand_line()));
  end

  // Until nothing moves for 2000 cycles
  t_quiet = cycle;
  answered = 0;
  accepted_wr = 0;
  while (cycle - t_quiet < 2000) begin
    @(cycle_done);
    if (model.n_amo_rsp != answered || model.n_acc[KIND_PWRITE] != accepted_wr) t_quiet = cycle;
    answered    = model.n_amo_rsp;
    accepted_wr = model.n_acc[KIND_PWRITE];
  end
  $display("MEASURED write credits withheld: %0d of %0d ADDs answered on pipeline 0, %0d of %0d partial writes accepted on pipeline 1",
           answered, n, accepted_wr, n);
  if (answered != queued + contexts)
    fail($sformatf("%0d ADDs to distinct lines answered with no write credit, expected %0d queued and %0d in contexts",
                   answered, queued, contexts));
  if (accepted_wr != queued + contexts + buffers)
    fail($sformatf("%0d partial writes to distinct lines accepted with no write credit, expected %0d",
                   accepted_wr, queued + contexts + buffers));
  if (sched[0].n_wr != 0 || sched[1].n_wr != 0) fail("write commands sent without write credits");

  // Every request accepted gets its answer once the writes flow
  wp_hold(WP_NO_CREDIT, 0);
  wait_idle();

  // Then every slot busy behind slow completions
  foreach (sched[s]) begin
    sched[s].wr_credits = 200;
    sched[s].rd_credits = 64;
  end
  apply_reset(3);
  set_wb_delay(0);
  p.spread(2000, 0);
  set_backpressure(95);
  gen.pct_full = 40;
  run_random(n_ops, p, 10, 45);
  finish_test();
  $display("MEASURED most writes outstanding at the scheduler: %0d and %0d of 128 slots",
           sched[0].wr_out_most, sched[1].wr_out_most);
  if (sched[0].wr_out_most < 128 && sched[1].wr_out_most < 128)
    fail("the write-pending table never filled");
  if (sched[0].wr_out_most > 128 || sched[1].wr_out_most > 128)
    fail("more writes outstanding than write-pending slots");
endtask

// ============================================================================
// Reset with writes pending
// ============================================================================

// Random traffic with slow completions. Before each reset the completions,
// or in odd rounds the write credits, are held for a while, so that many
// lines have their write pending when reset comes. With first_access, an
// access on every port is presented in cycle 0 after reset, and the atomic
// and APB ports are driven with requests while in reset.
task automatic t_wp_reset(bit first_access);
  line_pool p = mixed_pool(6, 64);
  bit       done = 0;
  int       rounds = 0;
  reg_map_build();
  reset_noise       = first_access;
  foreach (sched[s]) begin
    sched[s].wr_lat_min = 100;
    sched[s].wr_lat_max = 400;
  end
  set_wb_delay(8);
  fork
    begin
      run_random(n_ops, p, 30, 35);
      done = 1;
    end
    begin
      for (int i = 0; i < 4 && !done; i++) begin
        int how = (i % 2) ? WP_NO_CREDIT : WP_DONE_HELD;
        wait_cycles($urandom_range(200, 800));
        if (done) break;
        wp_hold(how, 1);
        wait_cycles($urandom_range(150, 400));
        if (done) begin
          wp_hold(how, 0);
          break;
        end
        rounds++;
        if (first_access) begin
          axi_read(rd_line(p.pick()));
          axi_write(gen.burst(1, p.pick()));
          amo_send(gen.amo(p.pick()));
          apb_first_write = i % 2;
          apb_first_addr  = apb_first_write ? REG_WB_DELAY : REG_MODE;
          apb_first_wdata = 32'd8;
          apb_first_done  = 0;
          apb_first_armed = 1;
        end
        $display("reset %0d in cycle %0d: %0d and %0d write commands outstanding", rounds, cycle,
                 sched[0].flight.size() + sched[0].waiting.size(),
                 sched[1].flight.size() + sched[1].waiting.size());
        apply_reset($urandom_range(1, 6));
        wp_hold(how, 0);
        if (first_access) begin
          while (!apb_first_done) @(cycle_done);
          if (apb_first_err) fail("PSLVERR on the first APB access after reset");
          if (!apb_first_write && apb_first_rdata != 32'h4)
            fail($sformatf("MODE reads %h in the first access after reset", apb_first_rdata));
          if (apb_first_write) wb_delay_now = 8;
          else set_wb_delay(8);
          read_all_regs();
        end else begin
          set_wb_delay(8);
        end
      end
    end
  join
  reset_noise = 0;
  finish_test();
  if (rounds < 2) fail($sformatf("only %0d resets with writes pending were applied", rounds));
endtask

// ============================================================================
// PATROL_POS read while the walk crosses a multiple of 2^32 lines
// ============================================================================

// The walk runs at one request per cycle from just below the boundary, and
// software reads PATROL_POS_LO, then PATROL_POS_HI. The monitor checks each
// read against the register model. Here the two halves must also form one
// position the walk held, also when the upper half changed between the two
// reads.
task automatic t_patrol_pos_cross();
  bit [33:0] base = 34'h0_ffff_ffc0;
  bit [33:0] limit = 34'h1_0000_0040;
  int        straddles = 0;
  int        pairs = 0;
  set_patrol(base, limit, 1);
  patrol_enable(1);
  for (int pass = 0; pass < 40 && straddles < 4; pass++) begin
    longint t0 = cycle;
    apb_write(REG_PATROL_BASE_LO, base[31:0] + 32'($urandom_range(0, 15)));
    while (cycle - t0 < 200) begin
      bit [31:0] lo;
      bit [31:0] hi;
      bit [33:0] pos_start;
      bit [33:0] pos;
      bit [33:0] pos_end;
      bit        e;
      pos_start = rm_pos;
      apb_read(REG_PATROL_POS_LO, lo, e);
      apb_read(REG_PATROL_POS_HI, hi, e);
      pos_end = rm_pos;
      pos   = {hi[1:0], lo};
      pairs++;
      if (pos_start[33:32] != pos_end[33:32]) straddles++;
      if (hi[31:2] != 0) fail($sformatf("PATROL_POS_HI reads %h", hi));
      if (pos < base || pos > limit)
        fail($sformatf("PATROL_POS reads %h, outside the walk %h to %h", pos, base, limit));
      if (pos_start <= pos_end ? (pos < pos_start || pos > pos_end) : (pos < pos_start && pos > pos_end))
        fail($sformatf("PATROL_POS reads %h, the walk went from %h to %h during the two reads",
                       pos, pos_start, pos_end));
    end
  end
  patrol_enable(0);
  $display("PATROL_POS: %0d LO and HI pairs read, %0d while the upper half changed", pairs,
           straddles);
  if (straddles == 0) fail("no read of PATROL_POS met the change of the upper half");
  wait_idle();
  finish_test();
endtask

// ============================================================================
// Early write-back when tracker entries or line buffers run short
// ============================================================================

// A dirty idle line X waits out a long WB_DELAY on pipeline 0. Requests to
// other lines then take entries or buffers and hold them behind slow fills,
// one at a time. By entries, lone reads come first (they take no buffer),
// so the buffers stay well above their mark. X must stay idle while the
// count is at its mark, and be written back once it falls below.
task automatic t_wb_early(bit by_buffers);
  int        total = by_buffers ? 64 : 128;
  int        mark = by_buffers ? 10 : 8;
  bit [39:0] x = fresh_line(0);
  bit [33:0] xi = x[39:6];
  int        held;
  int        acc_before;
  longint    t_low;
  amo_exp    e;
  set_wb_delay(30000);
  max_reads  = 256;
  max_writes = 256;
  e = amo_op(OP_ADD, 3, x + 40'd8, 128'd3);
  amo_send(e);
  wait_amo(e);
  wait_cycles(20);
  if (wr_cmd_count.exists(xi)) fail("idle line written back before its WB_DELAY");
  foreach (sched[s]) begin
    sched[s].rd_lat_min = 5000;
    sched[s].rd_lat_max = 5000;
  end

  acc_before = model.n_acc[KIND_READ] + model.n_acc[KIND_AMO];
  if (!by_buffers) begin
    for (int i = 0; i < 80; i++) axi_read(rd_line(40'h60_0000_0000 + 40'(128 * i)));
    wait_cycles(300);
  end

  // Atomics one at a time, each to a line of its own
  held = 1 + model.n_acc[KIND_READ] + model.n_acc[KIND_AMO] - acc_before;
  $display("%s held by X and %0d lone reads: %0d", by_buffers ? "buffers" : "entries", held - 1, held);
  for (int i = 0; held < total - mark + 1 && i < 100; i++) begin
    amo_send(amo_op(OP_ADD, 3, 40'h70_0000_0000 + 40'(128 * i) + 40'd8, 128'd1));
    while (1 + model.n_acc[KIND_READ] + model.n_acc[KIND_AMO] - acc_before == held) @(cycle_done);
    held++;
    if (held == total - mark) begin
      wait_cycles(400);
      if (wr_cmd_count.exists(xi))
        fail($sformatf("idle line written back with %0d of %0d free", total - held, total));
    end
  end
  t_low = cycle;
  while (!wr_cmd_count.exists(xi) && cycle - t_low < 400) @(cycle_done);
  if (!wr_cmd_count.exists(xi))
    fail($sformatf("idle line not written back with %0d of %0d free", total - held, total));
  else
    $display("MEASURED idle line written back %0d cycles after the %s free fell to %0d",
             wr_cmd_cycle[xi] - t_low, by_buffers ? "buffers" : "entries", total - held);
  finish_test();
endtask

// ============================================================================
// Read and write IDs in use together
// ============================================================================

// Lone reads between RMW lines on pipeline 0 keep about 100 reads and 60
// writes outstanding, so a read and a write carry the same ID at once
task automatic t_wp_id_overlap();
  bit writes_done = 0;
  rate_setup(100);
  fork
    begin
      for (int i = 0; i < n_ops; i++) begin
        axi_write(wr_bytes(40'h10_0000_0000 + 40'(128 * i) + 40'd8, 3, gen.rand_line()));
        while (aw_q.size() > 4) @(cycle_done);
      end
      writes_done = 1;
    end
    begin
      for (int i = 0; !writes_done; i++) begin
        axi_read(rd_line(40'h20_0000_0000 + 40'(128 * i)));
        while (ar_q.size() > 4 && !writes_done) @(cycle_done);
      end
    end
  join
  finish_test();
  $display("MEASURED commands whose ID was outstanding in the other kind: %0d on pipeline 0",
           sched[0].n_id_shared);
  if (sched[0].n_id_shared == 0) fail("no read and write carried the same ID at once");
endtask

// ============================================================================
// Strict mode with an op queued at the context end
// ============================================================================

// Two ops sent in consecutive cycles to a line that misses, so the second is
// queued when the strict context ends after the first. Variants start with a
// failed CAS (clean end), a read or a partial write.
task automatic t_wp_strict_queued();
  amo_exp waits[$];
  set_mode(1, 0);
  for (int i = 0; i < 32; i++) begin
    bit [39:0] l = fresh_line(i % 2);
    lval_t     v = model.get(l[39:6]).current();
    amo_exp    e1;
    amo_exp    e2 = amo_op(OP_ADD, 3, l + 40'd8, 128'd2);
    case (i % 4)
      0: e1 = amo_op(OP_ADD, 3, l + 40'd8, 128'd1);
      1: e1 = amo_op(OP_CAS, 3, l + 40'd8, ~128'(v.data[127:64]), 128'd5);
      2: e1 = amo_op(OP_ADD, 2, l + 40'd32, 128'd1);
      default: e1 = amo_op(OP_SWAP, 3, l + 40'd8, 128'd7);
    endcase
    e1.tag     = 10'(2 * i + 1);
    e1.tag_set = 1;
    e2.tag     = 10'(2 * i + 2);
    e2.tag_set = 1;
    amo_send(e1);
    amo_send(e2);
    if (i % 8 == 6) axi_read(rd_line(l));
    if (i % 8 == 7) axi_write(wr_bytes(l + 40'd48, 3, gen.rand_line()));
    waits.push_back(e2);
    if (i % 4 == 3) begin
      foreach (waits[k]) wait_amo(waits[k]);
      waits.delete();
    end
  end
  set_mode(0, 0);
  finish_test();
endtask

// ============================================================================
// Drain bound with the write-pending table nearly full
// ============================================================================

// Full writes to 127 lines of pipeline 0, one every 2 cycles, fill 127 slots
// behind 400-cycle completions, then a full write to line X follows. With no
// request in flight, X must send its write command within WB_DELAY + 32
// cycles of its B response.
task automatic t_wp_drain_full();
  bit [39:0] x = 40'h58_0000_0000 + 40'(128 * 200);
  axi_burst  wx;
  longint    t0;
  longint    bound;
  set_fixed_latency(120, 400);
  foreach (sched[s]) begin
    sched[s].rd_credits = 200;
    sched[s].wr_credits = 200;
  end
  apply_reset(3);
  max_writes = 256;
  wait_cycles(220);
  t0 = cycle;
  for (int i = 0; i < 127; i++) begin
    axi_write(wr_full(40'h58_0000_0000 + 40'(128 * i), gen.rand_line()));
    wait_cycles(2);
  end
  wx = wr_full(x, gen.rand_line());
  axi_write(wx);
  wait_burst(wx);
  while (!wr_cmd_count.exists(x[39:6]) && cycle - wx.t_done < 2000) @(cycle_done);
  bound = wx.t_done + wb_delay_now + 32;
  if (!wr_cmd_count.exists(x[39:6])) begin
    fail("line X was never written back");
  end else begin
    $display("MEASURED line X: full write sent at %0d, B at %0d, write command at %0d, bound %0d (WB_DELAY + 32 after B)",
             wx.t_addr - t0, wx.t_done - t0, wr_cmd_cycle[x[39:6]] - t0, bound - t0);
    if (wr_cmd_cycle[x[39:6]] > bound)
      fail($sformatf("line X sent its write command %0d cycles after the drain bound",
                     wr_cmd_cycle[x[39:6]] - bound));
  end
  finish_test();
endtask

// ============================================================================
// Scrub of a line whose write is pending
// ============================================================================

// The scrub creates the tracker entry that waits for the completion, so the
// read after it is a patrol read and its corrected error a patrol event.
// Every other line has an atomic queued ahead of the scrub, which makes the
// read a demand read as well.
task automatic t_wp_scrub_pending();
  int events = 0;
  foreach (sched[s]) begin
    sched[s].wr_lat_min = 800;
    sched[s].wr_lat_max = 800;
  end
  set_wb_delay(0);
  for (int i = 0; i < 8; i++) begin
    bit [39:0] l = fresh_line(i % 2);
    bit [33:0] idx = l[39:6];
    int        events_before = n_err_events;
    wp_dirty(l, i);
    while (!wr_cmd_count.exists(idx)) @(cycle_done);
    sched[idx[0]].force_err[idx] = ERR_DEVICE;
    if (i % 2) amo_send(amo_op(OP_ADD, 3, l + 40'd16, 128'd4));
    set_patrol(idx, idx, 40);
    patrol_enable(1);
    while (!scrub_accepted.exists(idx)) @(cycle_done);
    patrol_enable(0);
    while (n_err_events == events_before) @(cycle_done);
    if (rd_cmd_cycle[idx] < sched[idx[0]].wr_done_cycle[idx])
      fail($sformatf("line %h read again before its write completed", idx));
    events++;
    wait_idle();
  end
  $display("write pending: %0d scrubs of lines with a write pending, %0d error events", events,
           n_err_events);
  finish_test();
endtask

// ============================================================================
// Atomic latency with the write-pending table full
// ============================================================================

// One ADD every 3 cycles to a new line of pipeline 0 behind 1000-cycle write
// completions, so the 128 slots fill. Lines that end dirty then keep their
// contexts until a completion frees a slot, and the lines behind them wait
// READY as long in addition (Interface Specification, section 12.2).
task automatic t_wp_full_latency();
  int     n = 140;
  int     rd_lat = 120;
  amo_exp ops[$];
  longint done[$];
  int     worst = 0;
  int     worst_plain = 0;
  int     late = 0;
  set_fixed_latency(rd_lat, 1000);
  foreach (sched[s]) begin
    sched[s].rd_credits = 200;
    sched[s].wr_credits = 200;
  end
  apply_reset(3);
  set_wb_delay(0);
  hang_cycles = 60000;
  for (int i = 0; i < n; i++) begin
    amo_exp e = amo_op(OP_ADD, 3, 40'h68_0000_0000 + 40'(128 * i) + 40'd8, 128'(i + 1));
    ops.push_back(e);
    amo_send(e);
    wait_cycles(3);
  end
  foreach (ops[i]) wait_amo(ops[i]);
  foreach (sched[0].wr_done_cycle[l]) done.push_back(sched[0].wr_done_cycle[l]);
  done.sort();

  // The bound of an absent line with credits held, c = 3, k = 1, s = 1.
  // A line that waited READY while every context held a line without a slot
  // waits in addition for completions to free those contexts, one per
  // completion, so every such line is served by the n-th completion for n
  // waiting lines, whatever order they are taken in.
  foreach (ops[i]) begin
    int lat = int'(ops[i].t_rsp - ops[i].t_acc);
    if (lat > worst) worst = lat;
    if (lat > rd_lat + 13) late++;
    else if (lat > worst_plain) worst_plain = lat;
  end
  foreach (ops[i]) begin
    longint bound = ops[i].t_acc + rd_lat + 13;
    if (ops[i].t_rsp <= bound) continue;
    if (late > done.size()) bound = -1;
    else bound = done[late-1] + 13;
    if (ops[i].t_rsp > bound)
      fail($sformatf("ADD %0d accepted at %0d answered at %0d, after the bound %0d of the %0d lines that waited for a slot",
                     i, ops[i].t_acc, ops[i].t_rsp, bound, late));
  end
  $display("MEASURED atomic latency with the table full: worst %0d cycles, %0d lines waited for a context held without a slot, worst of the others %0d (bound R + 13 = %0d), first write completion at %0d",
           worst, late, worst_plain, rd_lat + 13, (done.size() > 0) ? done[0] : -1);
  finish_test();
endtask
