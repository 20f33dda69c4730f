// ============================================================================
// tb_tests_held.svh : corrected lone reads held for want of a buffer
// ============================================================================

// ============================================================================
// Schedule
// ============================================================================

localparam int   HELD_READ_LATENCY    = 10;
localparam int   HELD_WRITE_LATENCY   = 20;
localparam int   HELD_READ_CREDITS    = 64;
localparam int   HELD_MISSES          = 84;
localparam int   HELD_SETTLE          = 400;
localparam int   HELD_RELEASE         = 110;
localparam int   HELD_DEVICE          = 8;
localparam int   HELD_CODEWORD        = 3;
localparam int   HELD_SECOND_DEVICE   = 3;
localparam int   HELD_SECOND_CODEWORD = 6;
localparam sym_t HELD_SYMBOL          = 8'h5a;
localparam sym_t HELD_SECOND_SYMBOL   = 8'hc3;
localparam int   HELD_QUEUE_SRC       = 1;
localparam int   HELD_QUEUE_CLASS     = 1;
localparam int   HELD_MANY            = 8;
localparam int   HELD_PAGES           = 4;
localparam int   HELD_PAGE_BEATS      = 64;
localparam int   HELD_PAGE_RREADY     = 30;
localparam int   HELD_PAGE_WAIT       = 3000;

// A pipeline holds its dirty lines in 64 buffers, 4 contexts and 4
// write-out slots, so this many lines waiting for a write-back take every
// buffer
localparam int   HELD_DIRTY_FULL      = 72;

// ============================================================================
// Helpers
// ============================================================================

typedef longint held_cycles_t[$];

bit           held_taken[bit [33:0]];
int           held_events[bit [33:0]];
bit           held_watched[bit [33:0]];
held_cycles_t held_reads_at[bit [33:0]];
held_cycles_t held_events_at[bit [33:0]];
amo_exp       held_misses[$];
int           held_amo_sent = 0;
longint       held_release_at = -1;

// A line that no earlier step of the run has touched
function automatic bit [39:0] held_line(int pipe);
  bit [39:0] a;
  do a = fresh_line(pipe); while (held_taken.exists(a[39:6]) || model.lines.exists(a[39:6]));
  held_taken[a[39:6]] = 1;
  return a;
endfunction

// A 4 KB page of untouched lines
function automatic bit [39:0] held_page();
  bit [39:0] base;
  bit        clash;
  do begin
    base  = fresh_line(0) & ~40'hfff;
    clash = 0;
    for (int i = 0; i < HELD_PAGE_BEATS; i++) begin
      bit [33:0] l = base[39:6] + 34'(i);
      if (held_taken.exists(l) || model.lines.exists(l)) clash = 1;
    end
  end while (clash);
  for (int i = 0; i < HELD_PAGE_BEATS; i++) held_taken[base[39:6]+34'(i)] = 1;
  return base;
endfunction

function automatic int held_decode(cw_t cw, output line_t data, output int device);
  int status;
  bit marked;
  ecc_calls::decode_line(cw, 0, 0, status, data, device, marked);
  return status;
endfunction

function automatic int held_count(int counts[bit [33:0]], bit [33:0] l);
  return counts.exists(l) ? counts[l] : 0;
endfunction

// Error events of every line, from the copies the cycle loop samples, and
// the cycles of the read commands and events of the lone-read lines
task automatic held_watch_events();
  while (!test_done) begin
    @(cycle_done);
    for (int p = 0; p < 2; p++) begin
      if (err_valid_seen[p] === 1'b1) begin
        bit [33:0] l = {err_line_seen[p], p[0]};
        held_events[l] = held_count(held_events, l) + 1;
        if (held_watched.exists(l)) held_events_at[l].push_back(cycle);
      end
    end
    foreach (held_watched[l])
      if (rd_cmd_cycle.exists(l) && rd_cmd_cycle[l] == cycle) held_reads_at[l].push_back(cycle);
  end
endtask

function automatic string held_cycles(held_cycles_t at[bit [33:0]], bit [33:0] l);
  string        text = "";
  held_cycles_t cycles;
  if (!at.exists(l)) return "none";
  cycles = at[l];
  foreach (cycles[i]) text = {text, (i > 0) ? " " : "", $sformatf("%0d", cycles[i])};
  return text;
endfunction

function automatic void held_send(amo_exp e);
  amo_send(e);
  held_amo_sent++;
endfunction

function automatic void held_release();
  held_release_at = cycle;
  foreach (sched[s]) sched[s].hold_wr = 0;
  $display("held: write credits granted again from cycle %0d", cycle);
endfunction

// The set-up of every held test. One ADD of pipeline 0 spends the only
// write credit, and no further credit is granted. 84 ADDs to distinct
// absent lines then leave the write-out slots, the contexts and every line
// buffer of pipeline 0 with lines waiting for a write-back. The upstream
// presents only requesters whose admit bit is high, so that a later atomic
// of another class is not held at the port behind the misses that wait.
task automatic held_setup();
  bit [39:0] first;
  amo_exp    e;
  longint    start;
  int        accepted = 0;
  int        answered = 0;

  set_fixed_latency(HELD_READ_LATENCY, HELD_WRITE_LATENCY);
  foreach (sched[s]) begin
    sched[s].rd_credits = HELD_READ_CREDITS;
    sched[s].wr_credits = 1;
  end
  apply_reset(3);
  set_wb_delay(0);
  admit_class(HELD_QUEUE_SRC, HELD_QUEUE_CLASS);
  amo_follow_admit = 1;
  held_taken.delete();
  held_events.delete();
  held_watched.delete();
  held_reads_at.delete();
  held_events_at.delete();
  held_misses.delete();
  held_amo_sent = 0;
  fork
    held_watch_events();
  join_none

  // The only write credit
  while (sched[0].engine_wr == 0 || sched[1].engine_wr == 0) @(cycle_done);
  foreach (sched[s]) sched[s].hold_wr = 1;
  first = held_line(0);
  e = amo_op(OP_ADD, 3, first, 128'd1);
  held_send(e);
  while (!wr_cmd_count.exists(first[39:6])) @(cycle_done);
  if (sched[0].engine_wr != 0)
    fail($sformatf("the engine still holds %0d write credits after its first write", sched[0].engine_wr));

  // Misses, one per cycle
  start = cycle;
  for (int i = 0; i < HELD_MISSES; i++) begin
    e = amo_op(OP_ADD, 3, held_line(0) + 40'(8 * $urandom_range(0, 7)), 128'd1);
    held_send(e);
    held_misses.push_back(e);
  end
  while (cycle < start + HELD_MISSES + HELD_SETTLE) @(cycle_done);

  // A miss still waiting shows that no buffer is free. Every line in a
  // buffer has its data by now and waits for a context, so none is free
  // either.
  foreach (held_misses[i]) begin
    if (held_misses[i].t_acc != 0) accepted++;
    if (held_misses[i].t_rsp != 0) answered++;
  end
  $display("held: %0d of %0d misses accepted and %0d answered by cycle %0d, %0d write credits held",
           accepted, HELD_MISSES, answered, cycle, sched[0].engine_wr);
  if (accepted == HELD_MISSES)
    fail("every miss was accepted, so the line buffers of pipeline 0 may not all be taken");
endtask

// A lone read of a line whose fill is corrected. Its read command in cycle
// r and its data in cycle r + 10, both checked.
task automatic held_lone_read(bit [39:0] l, bit [7:0] id, output axi_burst b, output longint r);
  bit [33:0] i = l[39:6];
  held_watched[i] = 1;
  b = gen.read_burst(id, l, 0, 6, BURST_INCR);
  axi_read(b);
  while (!rd_cmd_cycle.exists(i)) @(cycle_done);
  r = rd_cmd_cycle[i];
  while (!rd_data_cycle.exists(i)) @(cycle_done);
  if (rd_data_cycle[i] != r + HELD_READ_LATENCY)
    fail($sformatf("line %h: read command in cycle %0d, data in cycle %0d", l, r, rd_data_cycle[i]));
endtask

// The DRAM copy of a line, or every read of it, with one failed symbol
function automatic void held_inject(bit [39:0] l, int device, int codeword, sym_t value,
                                    bit persist);
  cw_t   pattern = symbol_pattern(device, codeword, value);
  line_t data;
  int    dev;
  int    status;
  if (persist) sched[l[6]].persist_pattern[l[39:6]] = pattern;
  else seed_error(l[39:6], pattern);
  status = held_decode(model.dram.read(l[39:6]) ^ (persist ? pattern : '0), data, dev);
  if (status != DEC_CORRECTED || dev != device || data != model.dram.pattern(l[39:6]))
    fail($sformatf("line %h with a symbol of device %0d failed decodes %0d on device %0d", l, device,
                   status, dev));
endfunction

// A second device of the DRAM copy fails, so that a read of it is UE
function automatic void held_second_failure(bit [39:0] l, int device, int codeword, sym_t value);
  line_t data;
  int    dev;
  model.dram.mem[l[39:6]] ^= symbol_pattern(device, codeword, value);
  if (held_decode(model.dram.mem[l[39:6]], data, dev) != DEC_UE)
    fail($sformatf("line %h with devices failed in two codewords does not decode UE", l));
  note($sformatf("line %h: device %0d failed in DRAM", l, device));
endfunction

// The R beat of the lone read, sent before the credits return, as the
// model expects it: the corrected line, not poisoned
function automatic void held_check_beat(axi_burst b, line_t want, longint by);
  if (b.t_done == 0 || b.t_done > by)
    fail($sformatf("R beat of the lone read of %h not sent by cycle %0d", b.addr, by));
  else if (b.exp_poison[0] || b.exp_data[0] != want)
    fail($sformatf("the model expects the lone read of %h poisoned %0d or with other data",
                   b.addr, b.exp_poison[0]));
endfunction

// One read command, one error event and one write-back of the line, whose
// codeword and DRAM copy decode CLEAN to the given data
function automatic void held_check_line(bit [39:0] l, line_t want);
  bit [33:0] i = l[39:6];
  int        reads = held_count(rd_cmd_count, i);
  int        writes = held_count(wr_cmd_count, i);
  int        events = held_count(held_events, i);
  line_t     data;
  int        dev;
  int        status;
  $display("held: line %h, %0d read commands (cycles %s), %0d error events (cycles %s), %0d write commands%s",
           l, reads, held_cycles(held_reads_at, i), events, held_cycles(held_events_at, i), writes,
           (writes > 0) ? $sformatf(", the last in cycle %0d, %0d cycles after the credits returned",
                                    wr_cmd_cycle[i], wr_cmd_cycle[i] - held_release_at) : "");
  if (reads != 1) fail($sformatf("line %h: %0d read commands, expected 1", l, reads));
  if (events != 1) fail($sformatf("line %h: %0d error events, expected 1", l, events));
  if (writes != 1) begin
    fail($sformatf("line %h: %0d write commands, expected 1", l, writes));
    return;
  end
  status = held_decode(wr_cmd_data_last[i], data, dev);
  if (status != DEC_CLEAN || data != want)
    fail($sformatf("line %h written back with a codeword that decodes %0d, %s data", l, status,
                   (data == want) ? "the expected" : "other"));
  status = held_decode(model.dram.read(i), data, dev);
  if (status != DEC_CLEAN || data != want)
    fail($sformatf("DRAM copy of line %h decodes %0d after its write-back, %s data", l, status,
                   (data == want) ? "the expected" : "other"));
endfunction

// CE_COUNT of every device of subchannel 0, UE_COUNT0, and one record per
// line with its device, popped from the FIFO
task automatic held_check_log(bit [39:0] lines[$], int devices[$]);
  bit [31:0] value;
  bit [31:0] data0;
  bit [31:0] data1;
  int        want_ce[10];
  bit        found[bit [33:0]];
  foreach (want_ce[k]) want_ce[k] = 0;
  foreach (devices[i]) want_ce[devices[i]]++;
  for (int k = 0; k < 10; k++) begin
    reg_rd(REG_CE_COUNT + 12'(4 * k), value);
    if (value != 32'(want_ce[k]))
      fail($sformatf("CE_COUNT of subchannel 0 device %0d is %0d, expected %0d", k, value, want_ce[k]));
  end
  reg_rd(REG_UE_COUNT0, value);
  if (value != 0) fail($sformatf("UE_COUNT0 is %0d, expected 0", value));
  reg_rd(REG_LOG_STATUS, value);
  $display("held: LOG_STATUS %h, %0d records expected", value, lines.size());
  if (value[4:0] != 5'(lines.size()))
    fail($sformatf("the error log holds %0d records, expected %0d", value[4:0], lines.size()));

  // Every record shown is checked, the expected ones and any other
  for (int n = 0; n < LOG_DEPTH; n++) begin
    bit [33:0] index;
    int        at = -1;
    reg_rd(REG_LOG_DATA1, data1);
    if (!data1[31]) break;
    reg_rd(REG_LOG_DATA0, data0);
    apb_write(REG_LOG_POP, 32'd1);
    index = {data1[1:0], data0};
    foreach (lines[i]) if (lines[i][39:6] == index) at = i;
    if (at < 0 || found.exists(index)) begin
      fail($sformatf("%s error log record for line index %h, device %0d UE %0d",
                     (at < 0) ? "unexpected" : "further", index, data1[11:8], data1[16]));
      continue;
    end
    found[index] = 1;
    if (int'(data1[11:8]) != devices[at] || data1[16] || data1[17] || data1[18])
      fail($sformatf("error log record of line index %h: device %0d UE %0d patrol %0d x8 %0d, expected device %0d, corrected, demand, x4",
                     index, data1[11:8], data1[16], data1[17], data1[18], devices[at]));
  end
  foreach (lines[i])
    if (!found.exists(lines[i][39:6])) fail($sformatf("no error log record for line %h", lines[i]));
endtask

// Every atomic sent was answered once, and the model saw no other
function automatic void held_check_answers();
  int missing = 0;
  foreach (held_misses[i]) if (held_misses[i].t_rsp == 0) missing++;
  if (missing > 0) fail($sformatf("%0d misses never answered", missing));
  if (model.n_amo_rsp != held_amo_sent)
    fail($sformatf("%0d atomic responses for %0d atomics", model.n_amo_rsp, held_amo_sent));
endfunction

// ============================================================================
// One lone read held while the pipeline is full
// ============================================================================

// The lone read of line L, whose DRAM copy has a failed symbol on device 8,
// finds every context and buffer of pipeline 0 taken when its fill leaves
// the decoder, so its corrected line waits in its reorder buffer slot. 110
// cycles after its read command a second device of L fails in DRAM and
// write credits are granted again. L must be written back with the
// corrected line from the slot, with one read command and one event, so a
// later read finds it clean. With persist set the error on device 8 is seen
// by every read of L instead, and no second device fails.
task automatic t_held_lone_ce(bit persist);
  bit [39:0] l;
  bit [33:0] index;
  line_t     want;
  axi_burst  b;
  axi_burst  later;
  longint    r;
  bit [39:0] lines[$];
  int        devices[$];

  held_setup();
  l     = held_line(0);
  index = l[39:6];
  want  = model.dram.pattern(index);
  held_inject(l, HELD_DEVICE, HELD_CODEWORD, HELD_SYMBOL, persist);
  held_lone_read(l, 8'h21, b, r);
  $display("held: lone read of %h, read command in cycle %0d", l, r);

  while (cycle < r + HELD_RELEASE) @(cycle_done);
  held_check_beat(b, want, r + HELD_RELEASE);
  if (b.t_done != 0) $display("held: its R beat in cycle %0d", b.t_done);
  if (!persist) held_second_failure(l, HELD_SECOND_DEVICE, HELD_SECOND_CODEWORD, HELD_SECOND_SYMBOL);
  held_release();
  wait_idle();
  drain(0);
  held_check_line(l, want);

  // A later read of the line as written back
  if (!persist) begin
    later = gen.read_burst(8'h22, l, 0, 6, BURST_INCR);
    axi_read(later);
    wait_burst(later);
    if (later.exp_poison[0] || later.exp_data[0] != want)
      fail($sformatf("the model expects the later read of %h poisoned %0d or with other data", l,
                     later.exp_poison[0]));
    if (held_count(held_events, index) != 1)
      fail($sformatf("line %h: %0d error events after the later read, expected 1", l,
                     held_count(held_events, index)));
  end

  lines.push_back(l);
  devices.push_back(HELD_DEVICE);
  held_check_log(lines, devices);
  held_check_answers();
  finish_test();
endtask

// ============================================================================
// Requests that meet the held line
// ============================================================================

// The same held line, which an ADD (from a requester of its own class, so
// that it passes the waiting misses), a partial write and a second read of
// L meet while it waits in its slot, accepted in that order. They are
// answered as applied in that order to the corrected line, and the line is
// written back with all three.
task automatic t_held_lone_queue();
  bit [39:0] l;
  bit [33:0] index;
  line_t     want;
  line_t     after;
  axi_burst  b;
  axi_burst  w;
  axi_burst  second;
  amo_exp    add;
  longint    r;
  longint    meet_by;
  bit [39:0] lines[$];
  int        devices[$];

  held_setup();
  l     = held_line(0);
  index = l[39:6];
  want  = model.dram.pattern(index);
  held_inject(l, HELD_DEVICE, HELD_CODEWORD, HELD_SYMBOL, 0);
  held_lone_read(l, 8'h21, b, r);
  meet_by = r + HELD_RELEASE - 10;
  while (b.t_done == 0 && cycle < meet_by) @(cycle_done);

  // ADD, partial write and read, each sent once the one before is accepted
  add = amo_op(OP_ADD, 3, l + 40'd16, 128'd1);
  add.src = 8'(HELD_QUEUE_SRC);
  held_send(add);
  while (add.t_acc == 0 && cycle < meet_by) @(cycle_done);
  w = wr_bytes(l + 40'd16, 2, gen.rand_line());
  axi_write(w);
  while (w.acc_count == 0 && cycle < meet_by) @(cycle_done);
  second = gen.read_burst(8'h23, l, 0, 6, BURST_INCR);
  axi_read(second);
  while (second.acc_count == 0 && cycle < meet_by) @(cycle_done);
  $display("held: lone read of %h, read command %0d, R beat %0d, ADD accepted %0d, write %0d, read %0d",
           l, r, b.t_done, add.t_acc, w.t_first_acc, second.t_first_acc);
  if (add.t_acc == 0 || w.acc_count == 0 || second.acc_count == 0)
    fail($sformatf("the requests to %h were not all accepted by cycle %0d, while its line waits", l,
                   meet_by));
  held_check_beat(b, want, meet_by);

  while (cycle < r + HELD_RELEASE) @(cycle_done);
  held_second_failure(l, HELD_SECOND_DEVICE, HELD_SECOND_CODEWORD, HELD_SECOND_SYMBOL);
  held_release();
  wait_idle();
  drain(0);
  $display("held: ADD answered %0d, B %0d, second R beat %0d", add.t_rsp, w.t_done, second.t_done);

  // The three in arrival order on the corrected line
  after = want;
  after[128+:64] = after[128+:64] + 64'd1;
  for (int n = 16; n < 20; n++) after[8*n+:8] = w.wdata[0][8*n+:8];
  if (add.exp_data != 128'(want[128+:64]) || add.exp_poison)
    fail($sformatf("the model expects the ADD to %h to return %h poisoned %0d, the corrected word is %h",
                   l, add.exp_data, add.exp_poison, want[128+:64]));
  if (second.exp_data[0] != after || second.exp_poison[0])
    fail($sformatf("the model expects the second read of %h poisoned %0d or with other data", l,
                   second.exp_poison[0]));
  if (model.get(index).current().data != after)
    fail($sformatf("the model ends line %h with other data than the three requests give", l));
  held_check_line(l, after);

  lines.push_back(l);
  devices.push_back(HELD_DEVICE);
  held_check_log(lines, devices);
  held_check_answers();
  finish_test();
endtask

// ============================================================================
// Eight held lines
// ============================================================================

// Eight lone reads of distinct lines, each with a failed symbol on its own
// device, while pipeline 0 is full, so that eight reorder buffer slots hold
// corrected lines. Four read bursts of a 4 KB page each follow, with RREADY
// high in 30% of the cycles, so that their beats meet busy slots. Once the
// beats are back, or 3,000 cycles on, a second device of each line fails in
// DRAM and write credits are granted again. Each line is written back
// corrected, with one read command and one event, and every page beat is
// answered.
task automatic t_held_lone_many();
  int        devs[HELD_MANY] = '{0, 1, 2, 4, 5, 7, 8, 9};
  bit [39:0] lines[$];
  int        devices[$];
  line_t     wants[$];
  axi_burst  reads[$];
  axi_burst  pages[$];
  longint    last_data = 0;
  longint    last_beat = 0;
  longint    page_start;
  int        undone;
  int        pending;

  held_setup();
  for (int i = 0; i < HELD_MANY; i++) begin
    bit [39:0] l = held_line(0);
    axi_burst  b;
    held_inject(l, devs[i], i, 8'(8'h11 * (i + 1)), 0);
    held_watched[l[39:6]] = 1;
    b = gen.read_burst(8'(8'h30 + i), l, 0, 6, BURST_INCR);
    axi_read(b);
    lines.push_back(l);
    devices.push_back(devs[i]);
    wants.push_back(model.dram.pattern(l[39:6]));
    reads.push_back(b);
    wait_cycles(3);
  end

  // Page reads beside the held slots
  rready_pct = HELD_PAGE_RREADY;
  page_start = cycle;
  for (int k = 0; k < HELD_PAGES; k++) begin
    axi_burst b = gen.read_burst(8'(8'h40 + k), held_page(), HELD_PAGE_BEATS - 1, 6, BURST_INCR);
    axi_read(b);
    pages.push_back(b);
  end
  do begin
    @(cycle_done);
    undone = 0;
    pending = 0;
    foreach (reads[i]) if (reads[i].t_done == 0) undone++;
    foreach (pages[i]) pending += pages[i].beats() - pages[i].rsp_count;
  end while ((undone > 0 || pending > 0) && cycle < page_start + HELD_PAGE_WAIT);
  if (undone > 0)
    fail($sformatf("%0d of the lone reads not answered by cycle %0d, with write credits withheld",
                   undone, cycle));

  // Page beats that wait for the held slots are answered once credits
  // return, and only then counted as lost if they never come
  if (pending > 0)
    $display("held: %0d page beats not answered by cycle %0d, left for after the credits return",
             pending, cycle);
  foreach (lines[i]) begin
    bit [33:0] index = lines[i][39:6];
    if (rd_data_cycle.exists(index) && rd_data_cycle[index] > last_data) last_data = rd_data_cycle[index];
    if (reads[i].t_done > last_beat) last_beat = reads[i].t_done;
  end
  $display("held: eight lone reads, last data in cycle %0d, last R beat in cycle %0d, AR stalls %0d",
           last_data, last_beat, n_ar_stall);
  foreach (pages[i])
    $display("held: page read %s, first beat accepted %0d, done %0d", pages[i].describe(),
             pages[i].t_first_acc, pages[i].t_done);

  // Second failures, then credits
  foreach (lines[i]) held_second_failure(lines[i], (devs[i] + 5) % 10, (i + 4) % CODEWORDS, 8'h3c);
  while (cycle < last_data + HELD_RELEASE - HELD_READ_LATENCY) @(cycle_done);
  held_release();
  rready_pct = 100;
  wait_idle();
  drain(0);
  foreach (lines[i]) held_check_line(lines[i], wants[i]);
  held_check_log(lines, devices);
  held_check_answers();
  finish_test();
endtask

// ============================================================================
// Random traffic against a full pipeline
// ============================================================================

// With +HELD_COUNT=n a random test counts the CORRECTED fills of residencies
// that held only reads, and among them those that came while at least 72
// lines of their pipeline waited for a write-back, when every buffer and
// context is taken. The fullness is worked out from the model and the
// scheduler, not seen inside the engine, and the run fails with fewer than
// n such fills.
int held_rand_min = -1;
int held_rand_fills = 0;
int held_rand_full = 0;
int held_rand_dirty_most[2] = '{0, 0};

// Corrected read-only lines taken to have found a buffer or a context, by
// the cycle of their fill
longint held_rand_scrubbed[bit [33:0]];

// A write, or an atomic performed on a line that is not poisoned, a failed
// CAS excepted
function automatic bit held_dirties(req_rec r);
  if (r.kind == KIND_PWRITE || r.kind == KIND_FWRITE) return 1;
  if (r.kind != KIND_AMO || r.amo.exp_poison) return 0;
  if (r.amo.op != OP_CAS) return 1;
  return r.amo.exp_data == (r.amo.operand0 & size_mask(r.amo.size));
endfunction

// Lines of a pipeline with a request that dirtied them accepted since their
// last write command, or a corrected fill of reads alone that found room and
// was not read again, less those whose write is in flight, which hold no
// buffer
function automatic int held_dirty_lines(int pipe);
  int n = 0;
  foreach (model.lines[l]) begin
    line_rec lr;
    longint  written;
    if (l[0] != pipe[0]) continue;
    if (sched[pipe].line_busy.exists(l) && sched[pipe].line_busy[l].is_write) continue;
    lr      = model.lines[l];
    written = wr_cmd_cycle.exists(l) ? wr_cmd_cycle[l] : -1;
    if (held_rand_scrubbed.exists(l) && held_rand_scrubbed[l] > written &&
        rd_cmd_cycle[l] < held_rand_scrubbed[l]) begin
      n++;
      continue;
    end
    foreach (lr.reqs[i]) begin
      if (lr.reqs[i].t_acc >= written && held_dirties(lr.reqs[i])) begin
        n++;
        break;
      end
    end
  end
  return n;
endfunction

// Only reads since the line's previous read command, so the fill's
// residency held reads alone
function automatic bit held_read_only(bit [33:0] l);
  bit [4:0] reads = 5'd1 << KIND_READ;
  if (!read_kinds.exists(l) || read_kinds[l] != reads) return 0;
  return !acc_kinds.exists(l) || acc_kinds[l] == reads;
endfunction

task automatic held_rand_watch();
  int last = n_err_fills;
  while (!test_done) begin
    @(cycle_done);
    if (n_err_fills == last) continue;
    for (int s = 0; s < 2; s++) begin
      for (int i = 0; i < err_expected[s].size(); i++) begin
        err_event_t e = err_expected[s][i];
        int         dirty;
        if (e.fill <= last || e.status != DEC_CORRECTED || e.optional || !mode_demand_scrub) continue;
        if (!held_read_only(e.line)) continue;
        held_rand_fills++;
        dirty = held_dirty_lines(s);
        if (dirty > held_rand_dirty_most[s]) held_rand_dirty_most[s] = dirty;
        if (dirty >= HELD_DIRTY_FULL) held_rand_full++;
        else held_rand_scrubbed[e.line] = cycle;
      end
    end
    last = n_err_fills;
  end
endtask

task automatic held_rand_start();
  if (!$value$plusargs("HELD_COUNT=%d", held_rand_min)) return;
  fork
    held_rand_watch();
  join_none
endtask

function automatic void held_rand_report();
  if (held_rand_min < 0) return;
  $display("held lone reads: %0d corrected fills of read-only residencies, %0d with at least %0d dirty lines of their pipeline waiting (most seen %0d and %0d)",
           held_rand_fills, held_rand_full, HELD_DIRTY_FULL, held_rand_dirty_most[0],
           held_rand_dirty_most[1]);
  if (held_rand_full < held_rand_min)
    fail($sformatf("only %0d corrected lone reads met a full pipeline, the row asks for %0d",
                   held_rand_full, held_rand_min));
endfunction

// Write credits of both subchannels withheld for periods around the given
// length, with shorter grants between them
task automatic held_rand_traffic(int n, line_pool pool, int pct_read, int pct_write, int hold);
  bit done = 0;
  fork
    begin
      run_random(n, pool, pct_read, pct_write);
      done = 1;
    end
    begin
      while (!done) begin
        int len = $urandom_range(hold / 2, hold * 3 / 2);
        foreach (sched[s]) sched[s].hold_wr = 1;
        for (int c = 0; c < len && !done; c++) @(cycle_done);
        foreach (sched[s]) sched[s].hold_wr = 0;
        len = $urandom_range(50, 50 + hold / 4);
        for (int c = 0; c < len && !done; c++) @(cycle_done);
      end
    end
  join
  foreach (sched[s]) sched[s].hold_wr = 0;
endtask
