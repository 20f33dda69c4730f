// ============================================================================
// tb_tests_model.svh : directed tests of the protocol model rules
// ============================================================================

// ============================================================================
// Helpers
// ============================================================================

// Offsets of a second request's acceptance from an event, by test
int proto_seen[int];

task automatic wait_burst_acc(axi_burst b);
  while (b.acc_count == 0) @(cycle_done);
endtask

task automatic wait_amo_acc(amo_exp e);
  while (e.t_acc == 0) @(cycle_done);
endtask

function automatic void proto_note(longint t_acc, longint t_event);
  int off = int'(t_acc - t_event);
  if (proto_seen.exists(off)) proto_seen[off]++;
  else proto_seen[off] = 1;
endfunction

// The sweep must have put the second request on every cycle of the window
// that the engine accepts in. The engine may hold an accept off in the
// cycle of a return for its line, so a single missing offset between two
// seen ones is allowed.
function automatic void proto_window(string what, int lo, int hi);
  string s = "";
  foreach (proto_seen[off]) s = {s, $sformatf(" %0d:%0d", off, proto_seen[off])};
  $display("%s, acceptance offsets and counts:%s", what, s);
  for (int off = lo; off <= hi; off++) begin
    if (proto_seen.exists(off)) continue;
    if (proto_seen.exists(off - 1) && proto_seen.exists(off + 1))
      $display("%s: no accept at offset %0d, held off by the engine", what, off);
    else
      fail($sformatf("%s: the sweep missed offset %0d", what, off));
  end
  proto_seen.delete();
endfunction

// Line whose DRAM copy carries the poison pattern
task automatic poisoned_line(bit [39:0] l);
  int       sub = l[6];
  axi_burst w;
  sched[sub].force_err[l[39:6]] = ERR_TWO_DEVICES;
  w = wr_bytes(l + 40'd40, 3, gen.rand_line());
  axi_write(w);
  wait_burst(w);
  while (!wr_cmd_count.exists(l[39:6])) @(cycle_done);
  while (!sched[sub].wr_done_cycle.exists(l[39:6])) @(cycle_done);
  if (!model.dram.value(l[39:6]).poison) fail($sformatf("line %h was not stored poisoned", l));
endtask

// ============================================================================
// R1: a write to a line whose lone read waits for its fill
// ============================================================================

task automatic t_proto_r1();
  int early = 0;
  set_fixed_latency(80, 40);
  for (int off = 0; off < 48; off++) begin
    bit [39:0] l = fresh_line(off % 2);
    axi_burst  r = rd_line(l);
    axi_burst  w = wr_bytes(l + 40'(8 * (off % 8)), 3, gen.rand_line());
    axi_burst  again = rd_line(l);
    axi_read(r);
    wait_burst_acc(r);
    wait_cycles(off);
    axi_write(w);
    wait_burst(r);
    wait_burst(w);
    if (w.t_first_acc < rd_data_cycle[l[39:6]]) early++;
    axi_read(again);
    wait_burst(again);
  end
  $display("R1: %0d of 48 partial writes accepted before the lone read's data return", early);
  if (early < 40) fail($sformatf("only %0d partial writes met a lone read waiting for its fill", early));
  finish_test();
endtask

// ============================================================================
// R2: a full write merged ahead of a poisoned or uncorrectable fill
// ============================================================================

task automatic t_proto_r2();
  set_fixed_latency(60, 40);
  set_wb_delay(0);
  for (int i = 0; i < 24; i++) begin
    bit [39:0] l = fresh_line(i % 2);
    axi_burst  p = wr_bytes(l + 40'd8, 3, gen.rand_line());
    axi_burst  f = wr_full(l, gen.rand_line());
    axi_burst  r = rd_line(l);

    // Even lines hold the poison pattern, odd ones read as uncorrectable
    if (i % 2 == 0) poisoned_line(l);
    else sched[i%2].force_err[l[39:6]] = ERR_TWO_DEVICES;
    axi_write(p);
    wait_burst_acc(p);
    wait_cycles(2 * (i / 2));
    axi_write(f);
    wait_burst_acc(f);
    axi_read(r);
    wait_burst(r);
    if (r.exp_poison[0]) fail($sformatf("line %h still poisoned after a full write", l));
  end
  finish_test();
  foreach (model.lines[l])
    if (model.dram.value(l).poison) fail($sformatf("line %h written back poisoned", l));
endtask

// ============================================================================
// R3: a second partial write around the fill of the first
// ============================================================================

task automatic t_proto_r3();
  int lat = 40;
  set_fixed_latency(lat, 40);
  for (int round = 0; round < 2; round++) begin
    for (int off = -8; off <= 8; off++) begin
      bit [39:0] l = fresh_line((off + 8 + round) % 2);
      bit [33:0] idx = l[39:6];
      axi_burst  p1 = wr_bytes(l + 40'd16, 3, gen.rand_line());
      axi_burst  p2 = wr_bytes(l + 40'(round ? 16 : 40), 3, gen.rand_line());
      axi_burst  r = rd_line(l);
      axi_write(p1);
      while (!rd_cmd_count.exists(idx)) @(cycle_done);
      wait_cycles(lat + off - 1);
      axi_write(p2);
      wait_burst(p2);
      while (!rd_data_cycle.exists(idx)) @(cycle_done);
      proto_note(p2.t_first_acc, rd_data_cycle[idx]);
      axi_read(r);
      wait_burst(r);
    end
  end
  proto_window("R3, second partial write against the read data return", -2, 5);
  finish_test();
endtask

// ============================================================================
// R4: a request for a line around its write completion or its lone fill
// ============================================================================

task automatic t_proto_r4();
  int lat = 40;
  set_fixed_latency(lat, lat);
  set_wb_delay(0);

  // Around the write completion of a line with nothing queued
  for (int round = 0; round < 2; round++) begin
    for (int off = -8; off <= 8; off++) begin
      bit [39:0] l = fresh_line((off + 8 + round) % 2);
      bit [33:0] idx = l[39:6];
      amo_exp    e1 = amo_op(OP_ADD, 3, l + 40'd8, 128'd1);
      amo_exp    e2 = amo_op(OP_ADD, 3, l + 40'd8, 128'd2);
      axi_burst  r = rd_line(l);
      amo_send(e1);
      wait_amo(e1);
      while (!wr_cmd_count.exists(idx)) @(cycle_done);
      wait_cycles(lat + off - 1);
      if (round == 0) begin
        amo_send(e2);
        wait_amo_acc(e2);
        while (!sched[idx[0]].wr_done_cycle.exists(idx)) @(cycle_done);
        proto_note(e2.t_acc, sched[idx[0]].wr_done_cycle[idx]);
        wait_amo(e2);
      end else begin
        axi_read(r);
        wait_burst_acc(r);
        while (!sched[idx[0]].wr_done_cycle.exists(idx)) @(cycle_done);
        proto_note(r.t_first_acc, sched[idx[0]].wr_done_cycle[idx]);
        wait_burst(r);
      end
    end
  end
  proto_window("R4, request against the write completion", -2, 2);

  // Around the fill of a lone read
  for (int off = -8; off <= 8; off++) begin
    bit [39:0] l = fresh_line((off + 8) % 2);
    bit [33:0] idx = l[39:6];
    axi_burst  r1 = rd_line(l);
    amo_exp    e = amo_op(OP_ADD, 2, l + 40'd4, 128'd9);
    axi_read(r1);
    while (!rd_cmd_count.exists(idx)) @(cycle_done);
    wait_cycles(lat + off - 1);
    amo_send(e);
    wait_amo_acc(e);
    while (!rd_data_cycle.exists(idx)) @(cycle_done);
    proto_note(e.t_acc, rd_data_cycle[idx]);
    wait_amo(e);
    wait_burst(r1);
  end
  proto_window("R4, atomic against a lone read's data return", -2, 2);
  finish_test();
endtask

// ============================================================================
// R5: a request as a corrected lone read's line leaves the decoder
// ============================================================================

// The line of a corrected lone read is written back for demand scrub. A
// second request taking a buffer in that cycle must give it back. The sweep
// repeats past the number of buffers, then every buffer must be free.
task automatic t_proto_r5();
  int lat = 40;
  set_fixed_latency(lat, 40);
  set_wb_delay(0);
  for (int round = 0; round < 5; round++) begin
    for (int off = -7; off <= 10; off++) begin
      bit [39:0] l = fresh_line(round % 2);
      bit [33:0] idx = l[39:6];
      axi_burst  r1 = rd_line(l);
      axi_burst  r2 = rd_line(l);
      amo_exp    e = amo_op(OP_ADD, 3, l + 40'd24, 128'd7);
      sched[idx[0]].force_err[idx] = ERR_DEVICE;
      axi_read(r1);
      while (!rd_cmd_count.exists(idx)) @(cycle_done);
      wait_cycles(lat + off - 1);
      if (off % 2) begin
        axi_read(r2);
        wait_burst_acc(r2);
        while (!rd_data_cycle.exists(idx)) @(cycle_done);
        proto_note(r2.t_first_acc, rd_data_cycle[idx]);
      end else begin
        amo_send(e);
        wait_amo_acc(e);
        while (!rd_data_cycle.exists(idx)) @(cycle_done);
        proto_note(e.t_acc, rd_data_cycle[idx]);
      end
    end
  end
  wait_idle();
  proto_window("R5, request against a corrected lone read's data return", 0, 6);
  proto_buffers_free();
  finish_test();
endtask

// Atomics to 64 new lines of each pipeline behind slow fills must all be
// accepted, which needs every buffer
task automatic proto_buffers_free();
  bit [39:0] lines[$];
  int        taken;
  foreach (sched[s]) begin
    sched[s].rd_lat_min = 2000;
    sched[s].rd_lat_max = 2000;
  end
  for (int i = 0; i < 128; i++) begin
    bit [39:0] l = fresh_line(i % 2);
    lines.push_back(l);
    amo_send(amo_op(OP_ADD, 3, l, 128'd1));
  end
  wait_cycles(600);
  taken = 0;
  foreach (lines[i]) if (acc_first.exists(lines[i][39:6])) taken++;
  if (taken != lines.size())
    fail($sformatf("%0d of %0d atomics to new lines accepted, buffers were lost", taken,
                   lines.size()));
  wait_idle();
  set_fixed_latency(40, 40);
endtask

// ============================================================================
// DR-2: a read accepted as an idle line's write-back is requested
// ============================================================================

// A dirty idle line, made by an ADD or by a full write, waits out a long
// WB_DELAY. Atomics to new lines behind slow fills then take buffers until
// few are free, which requests its write-back, and a read of the idle line
// is sent around that atomic.
task automatic t_proto_dr2();
  set_wb_delay(20000);
  for (int off = 0; off < 12; off++) begin
    bit [39:0] x = fresh_line(0);
    amo_exp    e = amo_op(OP_ADD, 3, x + 40'd8, 128'd1);
    axi_burst  r = rd_line(x);
    int        base;
    set_fixed_latency(40, 40);

    // Odd rounds make the idle line with a full write, which reads nothing
    if (off % 2) begin
      axi_burst w = wr_full(x, gen.rand_line());
      axi_write(w);
      wait_burst(w);
      wait_cycles(10);
    end else begin
      amo_send(e);
      wait_amo(e);
    end
    foreach (sched[s]) begin
      sched[s].rd_lat_min = 400;
      sched[s].rd_lat_max = 400;
    end
    base = model.n_acc[KIND_AMO];
    for (int i = 0; i < 56; i++) amo_send(amo_op(OP_ADD, 3, fresh_line(0) + 40'd16, 128'd1));
    while (model.n_acc[KIND_AMO] - base < 45 + off) @(cycle_done);
    axi_read(r);
    wait_burst(r);
    wait_idle();
    if (!wr_cmd_count.exists(x[39:6])) fail($sformatf("idle line %h at the watermark never written back", x));
    set_wb_delay(0);
    drain(0);
    set_wb_delay(20000);
  end
  proto_seen.delete();
  finish_test();
endtask

// ============================================================================
// DR-3: contexts that end on an FP add while lines wait for a context
// ============================================================================

task automatic t_proto_dr3();
  amo_exp last[$];
  set_fixed_latency(30, 30);
  for (int round = 0; round < 8; round++) begin
    set_mode(round % 2, 0);
    for (int i = 0; i < 12; i++) begin
      bit [39:0] l = fresh_line(0);
      amo_exp    e = amo_op(OP_FADD, 3, l + 40'(8 * (i % 8)), 128'h3ff8_0000_0000_0000);
      if (i % 3 == 0) amo_send(amo_op(OP_ADD, 3, l + 40'(8 * ((i + 1) % 8)), 128'd1));
      amo_send(e);
      last.push_back(e);
    end
    foreach (last[i]) wait_amo(last[i]);
    foreach (last[i]) axi_read(rd_line({last[i].addr[39:6], 6'd0}));
    last.delete();
    wait_idle();
  end
  set_mode(0, 0);
  finish_test();
endtask

// ============================================================================
// Forwarding: an op for a line whose context is draining its queue
// ============================================================================

task automatic t_proto_forward();
  set_fixed_latency(40, 40);
  set_wb_delay(2);
  for (int round = 0; round < 2; round++) begin
    for (int off = 0; off <= 14; off++) begin
      bit [39:0] l = fresh_line((off + round) % 2);
      bit [33:0] idx = l[39:6];
      amo_exp    ops[$];
      amo_exp    late = amo_op(round ? OP_FADD : OP_ADD, 3, l + 40'd8,
                               round ? 128'h4000_0000_0000_0000 : 128'd5);
      for (int k = 0; k < 3; k++) begin
        amo_exp e = amo_op(OP_ADD, 3, l + 40'd8, 128'(k + 1));
        ops.push_back(e);
        amo_send(e);
      end
      while (!rd_data_cycle.exists(idx)) @(cycle_done);
      wait_cycles(off);
      amo_send(late);
      wait_amo(late);
      proto_note(late.t_acc, rd_data_cycle[idx]);
      foreach (ops[k]) wait_amo(ops[k]);
    end
  end
  proto_seen.delete();
  finish_test();
endtask

// ============================================================================
// R6: a request for a line in the cycle its write completes
// ============================================================================

// A full write to an absent line needs no read, so the line's write-back is
// decided at once and its write takes only the completion latency. A read or
// an ADD of the line is sent at every offset from the full write, so that
// its acceptance sweeps from the write command to 3 cycles after the
// completion. The engine may hold the accept off in the completion cycle.
task automatic t_proto_r6();
  int lats[5] = '{2, 3, 4, 6, 10};
  set_wb_delay(0);
  foreach (lats[n]) begin
    int wlat = lats[n];
    set_fixed_latency(20, wlat);
    for (int off = 0; off < wlat + 14; off++) begin
      bit [39:0] l = fresh_line(off % 2);
      bit [33:0] idx = l[39:6];
      int        sub = l[6];
      axi_burst  w = wr_full(l, gen.rand_line());
      axi_burst  r = rd_line(l);
      amo_exp    e = amo_op(OP_ADD, 3, l + 40'd24, 128'd3);
      longint    t_acc;
      axi_write(w);
      wait_cycles(off);
      if (off % 2) amo_send(e);
      else axi_read(r);
      if (off % 2) begin
        wait_amo(e);
        t_acc = e.t_acc;
      end else begin
        wait_burst(r);
        t_acc = r.t_first_acc;
      end
      wait_burst(w);
      while (!sched[sub].wr_done_cycle.exists(idx)) @(cycle_done);
      if (t_acc >= wr_cmd_cycle[idx]) proto_note(t_acc, sched[sub].wr_done_cycle[idx]);
      if (t_acc > wr_cmd_cycle[idx] && rd_cmd_count.exists(idx) &&
          rd_cmd_cycle[idx] <= sched[sub].wr_done_cycle[idx])
        fail($sformatf("line %h read at %0d, its write completed at %0d", idx, rd_cmd_cycle[idx],
                       sched[sub].wr_done_cycle[idx]));
      wait_idle();
    end
    proto_window($sformatf("R6 at a %0d-cycle write, request against the write completion", wlat),
                 1 - wlat, 3);
  end
  finish_test();
endtask
