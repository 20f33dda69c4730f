// ============================================================================
// tb_tests.svh : top-level tests, selected by +TEST
// ============================================================================

// ============================================================================
// Helpers
// ============================================================================

task automatic wait_reset_done();
  while (in_reset || !rst_n) @(cycle_done);
  @(cycle_done);
endtask

task automatic wait_burst(axi_burst b);
  while (b.t_done == 0) @(cycle_done);
endtask

task automatic wait_amo(amo_exp e);
  while (e.t_rsp == 0) @(cycle_done);
endtask

task automatic wait_idle();
  while (!traffic_idle()) @(cycle_done);
endtask

task automatic finish_test();
  drain(wb_delay_now);
  void'(model.final_check());
  if (monitor_acc) err_final();
  retain_final();
  admit_final();

  // Runs meant to fill the write-pending table show 128 writes outstanding
  // on each subchannel, and never more
  if ($test$plusargs("TABLE_FULL") && (sched[0].wr_out_most != 128 || sched[1].wr_out_most != 128))
    fail($sformatf("the write-pending tables did not fill to 128: at most %0d and %0d writes outstanding",
                   sched[0].wr_out_most, sched[1].wr_out_most));
endtask

// Lines of the random pools, the test's own number unless +POOL is given
function automatic int pool_size(int dflt);
  int n = dflt;
  void'($value$plusargs("POOL=%d", n));
  return n;
endfunction

// Hot lines of the random pools, the test's own number unless +HOT_SET is given
function automatic int hot_set(int dflt);
  int n = dflt;
  void'($value$plusargs("HOT_SET=%d", n));
  return n;
endfunction

function automatic bit [39:0] fresh_line(int pipe);
  bit [39:0] a = {$urandom(), $urandom()};
  a[5:0] = 0;
  a[6]   = pipe[0];
  return a;
endfunction

function automatic axi_burst rd_line(bit [39:0] addr);
  return gen.read_burst(8'($urandom_range(0, 255)), addr, 0, 6, BURST_INCR);
endfunction

function automatic axi_burst wr_bytes(bit [39:0] addr, int size, line_t data);
  axi_burst b = gen.write_burst(8'($urandom_range(0, 255)), addr, 0, size, BURST_INCR);
  b.wdata[0] = data;
  return b;
endfunction

function automatic axi_burst wr_full(bit [39:0] line_addr, line_t data);
  axi_burst b = gen.write_burst(8'($urandom_range(0, 255)), line_addr, 0, 6, BURST_INCR);
  b.wdata[0] = data;
  return b;
endfunction

function automatic amo_exp amo_op(bit [3:0] op, bit [2:0] size, bit [39:0] addr,
                                  bit [127:0] o0 = 0, bit [127:0] o1 = 0);
  return gen.amo_directed(op, size, addr, o0, o1);
endfunction

// Keep every channel busy with n random requests over the pool
task automatic run_random(int n, line_pool pool, int pct_read, int pct_write);
  int issued = 0;
  while (issued < n) begin
    int r = $urandom_range(0, 99);
    if (r < pct_read) begin
      if (ar_q.size() < 4) begin
        axi_read(gen.burst(0, pool.pick()));
        issued++;
      end
    end else if (r < pct_read + pct_write) begin
      if (aw_q.size() < 4) begin
        axi_write(gen.burst(1, pool.pick()));
        issued++;
      end
    end else if (amo_q.size() < 4) begin
      amo_send(gen.amo(pool.pick()));
      issued++;
    end
    if (ar_q.size() >= 2 || aw_q.size() >= 2 || amo_q.size() >= 2) @(cycle_done);
  end
endtask

function automatic line_pool mixed_pool(int hot, int many);
  line_pool p = new();
  line_pool h = new();
  p.spread(many, 0);
  h.block(fresh_line(0), hot_set(hot));
  foreach (h.lines[i]) begin
    p.lines.push_back(h.lines[i]);
    p.lines.push_back(h.lines[i]);
    p.lines.push_back(h.lines[i]);
  end
  return p;
endfunction

task automatic set_fixed_latency(int rd, int wr);
  foreach (sched[s]) begin
    sched[s].rd_lat_min = rd;
    sched[s].rd_lat_max = rd;
    sched[s].wr_lat_min = wr;
    sched[s].wr_lat_max = wr;
    sched[s].take_max   = 0;
  end
endtask

task automatic set_errors(int pm_bit, int pm_device, int pm_two);
  foreach (sched[s]) begin
    sched[s].pm_bit    = pm_bit;
    sched[s].pm_device = pm_device;
    sched[s].pm_two    = pm_two;
  end
endtask

task automatic set_backpressure(int pct);
  rready_pct    = pct;
  bready_pct    = pct;
  rsp_ready_pct = pct;
endtask

function automatic void measured(string what, real value, string unit, string target, bit ok);
  $display("MEASURED %s: %0.2f %s (requirement %s) %s", what, value, unit, target,
           ok ? "met" : "MISSED");
  if (!ok) fail($sformatf("%s missed its requirement: %0.2f %s, needs %s", what, value, unit,
                          target));
endfunction

// ============================================================================
// Smoke tests
// ============================================================================

task automatic t_smoke_read();
  axi_burst b = rd_line(fresh_line(0));
  axi_read(b);
  wait_burst(b);
  b = gen.read_burst(3, fresh_line(1) + 40'd12, 3, 2, BURST_INCR);
  axi_read(b);
  wait_burst(b);
  b = gen.read_burst(4, fresh_line(0) + 40'd40, 7, 3, BURST_WRAP);
  axi_read(b);
  wait_burst(b);
  finish_test();
endtask

task automatic t_smoke_pwrite_read();
  for (int p = 0; p < 2; p++) begin
    bit [39:0] l = fresh_line(p);
    axi_burst  w = wr_bytes(l + 40'd8, 2, gen.rand_line());
    axi_burst  r;
    axi_write(w);
    wait_burst(w);
    r = rd_line(l);
    axi_read(r);
    wait_burst(r);
  end
  finish_test();
endtask

task automatic t_smoke_fwrite_read();
  for (int p = 0; p < 2; p++) begin
    bit [39:0] l = fresh_line(p);
    axi_burst  w = wr_full(l, gen.rand_line());
    axi_burst  r;
    axi_write(w);
    wait_burst(w);
    r = rd_line(l);
    axi_read(r);
    wait_burst(r);
  end
  finish_test();
endtask

task automatic t_smoke_amo();
  for (int op = 0; op <= 10; op++) begin
    for (int size = 2; size <= 4; size++) begin
      bit [39:0] l;
      amo_exp    e;
      if (op == OP_FADD && size == 4) continue;
      l = fresh_line($urandom_range(0, 1));
      for (int k = 0; k < 3; k++) begin
        bit [39:0] a = l + 40'($urandom_range(0, 64 / (1 << size) - 1) * (1 << size));
        bit [127:0] o0 = {$urandom(), $urandom(), $urandom(), $urandom()};
        if (op == OP_FADD) o0 = {64'd0, gen.fp_value(size == 3)};
        if (op == OP_CAS && k == 1) begin
          lval_t v = model.get(a[39:6]).current();
          o0 = 128'(v.data >> (8 * int'(a[5:0])));
        end
        e = amo_op(4'(op), 3'(size), a, o0, {$urandom(), $urandom(), $urandom(), $urandom()});
        amo_send(e);
        wait_amo(e);
      end
    end
  end

  // Illegal requests
  begin
    amo_exp bad[$];
    bad.push_back(amo_op(4'd11, 2, fresh_line(0)));
    bad.push_back(amo_op(4'd15, 3, fresh_line(1)));
    bad.push_back(amo_op(OP_ADD, 1, fresh_line(0)));
    bad.push_back(amo_op(OP_ADD, 5, fresh_line(1)));
    bad.push_back(amo_op(OP_FADD, 4, fresh_line(0)));
    bad.push_back(amo_op(OP_ADD, 3, fresh_line(1) + 40'd4));
    bad.push_back(amo_op(OP_SWAP, 4, fresh_line(0) + 40'd8));
    bad.push_back(amo_op(OP_CAS, 2, fresh_line(1) + 40'd2));
    foreach (bad[i]) amo_send(bad[i]);
    foreach (bad[i]) wait_amo(bad[i]);
  end
  finish_test();
endtask

task automatic t_smoke_apb();
  bit [31:0] d;
  bit        e;
  apb_read(REG_ID, d, e);
  if (d != ID_VALUE || e) fail($sformatf("ID reads %h err %b", d, e));
  apb_read(REG_MODE, d, e);
  if (d != 32'h4 || e) fail($sformatf("MODE resets to %h err %b", d, e));
  apb_read(REG_WB_DELAY, d, e);
  if (d != 32'd64 || e) fail($sformatf("WB_DELAY resets to %h err %b", d, e));
  apb_read(REG_MARK0, d, e);
  if (d != 0 || e) fail($sformatf("MARK0 resets to %h err %b", d, e));
  apb_read(REG_MARK1, d, e);
  if (d != 0 || e) fail($sformatf("MARK1 resets to %h err %b", d, e));
  apb_read(12'hffc, d, e);
  if (d != 0 || !e) fail($sformatf("unmapped read gives %h err %b", d, e));
  apb_access(1, 12'hff0, 32'hffff_ffff, 4'hf, d, e);
  if (!e) fail("unmapped write gives no PSLVERR");
  apb_access(1, REG_ID, 32'h0, 4'hf, d, e);
  if (e) fail("write to ID gives PSLVERR");
  apb_read(REG_ID, d, e);
  if (d != ID_VALUE) fail($sformatf("ID changed to %h by a write", d));
  apb_write(REG_WB_DELAY, 32'h0000_1234);
  apb_access(1, REG_WB_DELAY, 32'h0000_56ff, 4'b0010, d, e);
  apb_read(REG_WB_DELAY, d, e);
  if (d[15:0] != 16'h5634) fail($sformatf("WB_DELAY after a byte-strobed write is %h", d));
  set_wb_delay(64);
  set_mark(1, 7, 1);
  apb_read(REG_MARK1, d, e);
  if (d[8] != 1 || d[3:0] != 7) fail($sformatf("MARK1 reads %h", d));
  set_mark(1, 0, 0);
  set_mode(1, 1, 0);
  apb_read(REG_MODE, d, e);
  if (d[2:0] != 3'b011) fail($sformatf("MODE reads %h", d));
  set_mode(0, 0, 1);
  finish_test();
endtask

// ============================================================================
// Random traffic
// ============================================================================

task automatic t_rand_axi();
  line_pool p = mixed_pool(4, pool_size(48));
  int       pct_read = 50;
  void'($value$plusargs("PCT_READ=%d", pct_read));
  set_backpressure(70);
  run_random(n_ops, p, pct_read, 100 - pct_read);
  finish_test();
endtask

task automatic t_rand_amo_hot();
  line_pool p = new();
  vec_mix(8);
  p.block(fresh_line(0), hot_set(4));
  rsp_ready_pct = 80;
  run_random(n_ops, p, 0, 0);
  finish_test();
endtask

// With +TABLE_FULL the scheduler holds write completions until 128 writes
// are outstanding on the subchannel, and lets them go once every request is
// issued, so that a run short of the goal drains and fails its check.
task automatic t_rand_mixed();
  line_pool p = mixed_pool(6, pool_size(40));
  longint   issue_end;
  vec_mix(6);
  set_backpressure(85);
  if ($test$plusargs("TABLE_FULL")) foreach (sched[s]) sched[s].hold_done_until = 128;
  run_random(n_ops, p, 30, 30);
  issue_end = cycle;
  foreach (sched[s]) sched[s].hold_done_until = 0;
  finish_test();
  if ($test$plusargs("TABLE_FULL"))
    $display("MEASURED most writes outstanding: %0d in cycle %0d and %0d in cycle %0d of 128 slots, requests issued by cycle %0d",
             sched[0].wr_out_most, sched[0].wr_out_most_cycle, sched[1].wr_out_most,
             sched[1].wr_out_most_cycle, issue_end);
endtask

task automatic t_rand_mixed_strict();
  line_pool p = mixed_pool(6, 40);
  vec_mix(6);
  set_mode(1, 0);
  set_backpressure(85);
  run_random(n_ops, p, 30, 30);
  finish_test();
endtask

task automatic t_mode_switch();
  line_pool p = mixed_pool(6, 24);
  bit done = 0;
  vec_mix(6);
  set_wb_delay(200);
  fork
    begin
      run_random(n_ops, p, 25, 35);
      done = 1;
    end
    begin
      while (!done) begin
        wait_cycles($urandom_range(50, 400));
        if (!done) set_mode(!mode_strict, 0);
      end
    end
  join
  finish_test();
endtask

task automatic t_backpressure();
  line_pool p = mixed_pool(4, 32);
  vec_mix(6);
  set_backpressure(30);
  valid_pct = 50;
  run_random(n_ops, p, 35, 35);
  finish_test();
endtask

task automatic t_long_bursts();
  line_pool p = mixed_pool(2, 16);
  vec_mix(6);
  gen.pct_long = 40;
  gen.max_len  = 64;
  set_backpressure(60);
  run_random(n_ops, p, 45, 45);
  finish_test();
endtask

// Random traffic shaped by plusargs, for sweeps and new list entries
task automatic t_rand_knobs();
  int hot = 4;
  int many = 32;
  int pct_read = 30;
  int pct_write = 30;
  int bp = 90;
  int wbd = 64;
  int pm_bit = 0;
  int pm_dev = 0;
  int pm_two = 0;
  int lat_min = 20;
  int lat_max = 160;
  int hold_wr = 0;
  line_pool p;
  vec_mix(6);
  void'($value$plusargs("HOT=%d", hot));
  void'($value$plusargs("MANY=%d", many));
  void'($value$plusargs("PCT_READ=%d", pct_read));
  void'($value$plusargs("PCT_WRITE=%d", pct_write));
  void'($value$plusargs("BP=%d", bp));
  void'($value$plusargs("WB_DELAY=%d", wbd));
  void'($value$plusargs("ERR_BIT=%d", pm_bit));
  void'($value$plusargs("ERR_DEV=%d", pm_dev));
  void'($value$plusargs("ERR_TWO=%d", pm_two));
  void'($value$plusargs("RD_LAT_MIN=%d", lat_min));
  void'($value$plusargs("RD_LAT_MAX=%d", lat_max));
  void'($value$plusargs("PCT_FULL=%d", gen.pct_full));
  void'($value$plusargs("ID_MAX=%d", gen.id_max));
  void'($value$plusargs("HOLD_WR=%d", hold_wr));
  foreach (sched[s]) begin
    sched[s].rd_lat_min = lat_min;
    sched[s].rd_lat_max = lat_max;
  end
  if ($test$plusargs("STRICT")) set_mode(1, $test$plusargs("UE_ERROR"));
  else if ($test$plusargs("UE_ERROR")) set_mode(0, 1);
  if (wbd != 64) set_wb_delay(wbd);
  p = mixed_pool(hot, many);
  set_backpressure(bp);
  set_errors(pm_bit, pm_dev, pm_two);
  held_rand_start();
  if (hold_wr > 0) held_rand_traffic(n_ops, p, pct_read, pct_write, hold_wr);
  else run_random(n_ops, p, pct_read, pct_write);
  finish_test();
  held_rand_report();
endtask

// ============================================================================
// Errors
// ============================================================================

task automatic t_err_correctable();
  line_pool p = mixed_pool(4, 48);
  vec_mix(6);
  set_errors(60, 120, 0);
  run_random(n_ops, p, 35, 30);
  finish_test();
endtask

task automatic t_err_mixed(bit ue_error);
  line_pool p = mixed_pool(4, 64);
  vec_mix(6);
  set_mode(0, ue_error);
  set_errors(40, 80, 120);
  run_random(n_ops, p, 35, 30);
  finish_test();
endtask

task automatic t_err_ue_toggle();
  line_pool p = mixed_pool(4, 40);
  bit done = 0;
  vec_mix(6);
  set_errors(20, 40, 150);
  fork
    begin
      run_random(n_ops, p, 35, 30);
      done = 1;
    end
    begin
      while (!done) begin
        wait_cycles($urandom_range(100, 600));
        if (!done) set_mode(0, !mode_ue_error);
      end
    end
  join
  finish_test();
endtask

task automatic t_err_marked();
  line_pool p = mixed_pool(4, 48);
  vec_mix(6);
  set_mark(0, 3, 1);
  set_mark(1, 9, 1);
  set_errors(40, 150, 40);
  run_random(n_ops, p, 35, 30);
  finish_test();
endtask

// ============================================================================
// Scheduler behaviour
// ============================================================================

task automatic t_wr_credit_hold();
  line_pool p = mixed_pool(6, 32);
  bit done = 0;
  vec_mix(6);
  set_wb_delay(16);
  hang_cycles = 60000;
  fork
    begin
      run_random(n_ops, p, 25, 40);
      done = 1;
    end
    begin
      while (!done) begin
        sched[0].hold_wr = 1;
        sched[1].hold_wr = $urandom_range(0, 1);
        wait_cycles($urandom_range(500, 3000));
        sched[0].hold_wr = 0;
        sched[1].hold_wr = 0;
        wait_cycles($urandom_range(100, 1500));
      end
    end
  join
  sched[0].hold_wr = 0;
  sched[1].hold_wr = 0;
  finish_test();
endtask

task automatic t_few_credits();
  line_pool p = mixed_pool(4, 40);
  vec_mix(6);
  foreach (sched[s]) begin
    sched[s].rd_credits = 1 + s;
    sched[s].wr_credits = 1;
    sched[s].grant_gap  = 3;
  end
  apply_reset(4);
  run_random(n_ops, p, 35, 35);
  finish_test();
endtask

task automatic t_reset_mid();
  line_pool p = mixed_pool(6, 32);
  bit done = 0;
  vec_mix(6);
  set_errors(20, 40, 40);
  fork
    begin
      run_random(n_ops, p, 30, 35);
      done = 1;
    end
    begin
      for (int i = 0; i < 4 && !done; i++) begin
        wait_cycles($urandom_range(300, 1500));
        if (!done) begin
          // Present one access of each kind in the first cycle after reset
          axi_read(rd_line(p.pick()));
          axi_write(gen.burst(1, p.pick()));
          amo_send(gen.amo(p.pick()));
          apply_reset($urandom_range(1, 6));
          set_errors(20, 40, 40);
        end
      end
    end
  join
  finish_test();
  if (resets_done < 2) fail($sformatf("only %0d resets were applied", resets_done));
endtask

// ============================================================================
// Corner cases of the requirements
// ============================================================================

// A partial write merged into a line whose fill was corrected
task automatic t_pwrite_corrected();
  foreach (sched[s]) begin
    sched[s].rd_lat_min = 150;
    sched[s].rd_lat_max = 150;
  end
  for (int i = 0; i < 8; i++) begin
    bit [39:0] l = fresh_line(i % 2);
    axi_burst  w1;
    axi_burst  w2;
    axi_burst  r;
    sched[i%2].force_err[l[39:6]] = (i < 6) ? ERR_DEVICE : ERR_BIT;
    w1 = wr_bytes(l + 40'd16, 3, gen.rand_line());
    axi_write(w1);
    if (i % 2) begin
      while (!rd_data_cycle.exists(l[39:6])) @(cycle_done);
    end
    w2 = wr_bytes(l + 40'd40, 2, gen.rand_line());
    axi_write(w2);
    r = rd_line(l);
    axi_read(r);
    wait_burst(r);
  end
  finish_test();
endtask

// A partial write merged into a poisoned line; the poison must survive
task automatic t_pwrite_poisoned(bit ue_error);
  set_mode(0, ue_error);
  for (int i = 0; i < 6; i++) begin
    bit [39:0] l = fresh_line(i % 2);
    axi_burst  w;
    axi_burst  r;
    sched[i%2].force_err[l[39:6]] = ERR_TWO_DEVICES;
    w = wr_bytes(l + 40'd24, 3, gen.rand_line());
    axi_write(w);
    r = rd_line(l);
    axi_read(r);
    wait_burst(r);
    if (!r.exp_poison[0]) fail($sformatf("line %h was expected to be poisoned", l));
  end
  finish_test();
  foreach (model.lines[l]) begin
    if (!model.dram.value(l).poison) fail($sformatf("line %h lost its poison", l));
    if (!wr_cmd_count.exists(l)) fail($sformatf("poisoned dirty line %h never written back", l));
  end
endtask

// A failed compare-and-swap must not dirty the line
task automatic t_cas_fail_clean();
  set_wb_delay(16);
  for (int i = 0; i < 8; i++) begin
    bit [39:0] l = fresh_line(i % 2);
    lval_t     v = model.get(l[39:6]).current();
    bit [39:0] a = l + 40'(8 * (i % 8));
    amo_exp    e = amo_op(OP_CAS, 3, a, ~128'(v.data >> (8 * int'(a[5:0]))), 128'hdead);
    amo_send(e);
    wait_amo(e);
  end
  finish_test();
  foreach (model.lines[l]) begin
    if (wr_cmd_count.exists(l))
      fail($sformatf("clean line %h written back %0d times after a failed CAS", l,
                     wr_cmd_count[l]));
  end
endtask

// FP adds of NaN, infinities, zeros and subnormals
task automatic t_fadd_special();
  bit [31:0] a32[$];
  bit [31:0] b32[$];
  bit [31:0] r32[$];
  bit [63:0] a64[$];
  bit [63:0] b64[$];
  bit [63:0] r64[$];

  // Values worked out by hand from IEEE 754 and the RISC-V NaN rule
  a32 = '{32'h8000_0000, 32'h8000_0000, 32'h0000_0000, 32'h3f80_0000, 32'h7fc0_0000,
          32'h7f80_0001, 32'h7f80_0000, 32'hffc1_2345, 32'h0000_0001, 32'h7f7f_ffff,
          32'h8000_0001, 32'h3f80_0000};
  b32 = '{32'h8000_0000, 32'h0000_0000, 32'h8000_0000, 32'hbf80_0000, 32'h3f80_0000,
          32'h0000_0000, 32'hff80_0000, 32'h7f80_0000, 32'h0000_0001, 32'h7f7f_ffff,
          32'h0000_0001, 32'h3380_0000};
  r32 = '{32'h8000_0000, 32'h0000_0000, 32'h0000_0000, 32'h0000_0000, 32'h7fc0_0000,
          32'h7fc0_0000, 32'h7fc0_0000, 32'h7fc0_0000, 32'h0000_0002, 32'h7f80_0000,
          32'h0000_0000, 32'h3f80_0000};
  a64 = '{64'h8000_0000_0000_0000, 64'h8000_0000_0000_0000, 64'h7ff8_0000_0000_0000,
          64'h7ff0_0000_0000_0000, 64'hfff0_0000_0000_0001, 64'h0000_0000_0000_0001,
          64'h3ff0_0000_0000_0000};
  b64 = '{64'h8000_0000_0000_0000, 64'h0000_0000_0000_0000, 64'h3ff0_0000_0000_0000,
          64'hfff0_0000_0000_0000, 64'h3ff0_0000_0000_0000, 64'h8000_0000_0000_0001,
          64'hbff0_0000_0000_0000};
  r64 = '{64'h8000_0000_0000_0000, 64'h0000_0000_0000_0000, 64'h7ff8_0000_0000_0000,
          64'h7ff8_0000_0000_0000, 64'h7ff8_0000_0000_0000, 64'h0000_0000_0000_0000,
          64'h0000_0000_0000_0000};

  // The reference itself first
  foreach (a32[i])
    if (snd_fp_add32(a32[i], b32[i]) != r32[i])
      fail($sformatf("FP32 reference: %h + %h = %h, expected %h", a32[i], b32[i],
                     snd_fp_add32(a32[i], b32[i]), r32[i]));
  foreach (a64[i])
    if (snd_fp_add64(a64[i], b64[i]) != r64[i])
      fail($sformatf("FP64 reference: %h + %h = %h, expected %h", a64[i], b64[i],
                     snd_fp_add64(a64[i], b64[i]), r64[i]));

  // Then the engine: store a, add b, read the sum back with a SWAP
  for (int i = 0; i < a32.size() + a64.size(); i++) begin
    bit        dbl = (i >= a32.size());
    int        k = dbl ? i - a32.size() : i;
    bit [39:0] l = fresh_line(i % 2);
    bit [39:0] a = l + 40'(dbl ? 8 * (k % 8) : 4 * (k % 16));
    line_t     d = gen.rand_line();
    axi_burst  w;
    amo_exp    e1;
    amo_exp    e2;
    if (dbl) d[8*int'(a[5:0])+:64] = a64[k];
    else d[8*int'(a[5:0])+:32] = a32[k];
    w = wr_full(l, d);
    axi_write(w);
    wait_burst(w);
    e1 = amo_op(OP_FADD, dbl ? 3 : 2, a, dbl ? 128'(b64[k]) : 128'(b32[k]));
    e2 = amo_op(OP_SWAP, dbl ? 3 : 2, a, 0);
    amo_send(e1);
    amo_send(e2);
    wait_amo(e2);
    if (e2.exp_data != (dbl ? 128'(r64[k]) : 128'(r32[k])))
      fail($sformatf("model sum %h differs from the hand value", e2.exp_data));
  end
  finish_test();
endtask

// Ops arriving around a write-back that waits for write credits (DR-1)
task automatic t_wb_inflight();
  bit [39:0] lines[$];
  foreach (sched[s]) sched[s].hold_wr = 1;
  apply_reset(3);
  set_wb_delay(8);
  hang_cycles = 20000;

  // Second op on line k k cycles after the first one's response, across the
  // write-back decision, with no write credit in the engine
  for (int k = 0; k < 32; k++) begin
    bit [39:0] l = fresh_line(k % 2);
    amo_exp    e = amo_op(OP_ADD, 3, l + 40'd8, 128'(k + 1));
    lines.push_back(l);
    amo_send(e);
    wait_amo(e);
    wait_cycles(k);
    amo_send(amo_op(OP_ADD, 3, l + 40'd8, 128'h100));
    if (k % 4 == 3) axi_write(wr_bytes(l + 40'd32, 3, gen.rand_line()));
  end
  wait_cycles(600);
  foreach (sched[s]) sched[s].hold_wr = 0;

  // And a third op while the replay read is in flight
  foreach (lines[k]) amo_send(amo_op(OP_ADD, 3, lines[k] + 40'd8, 128'h10000));
  finish_test();
endtask

// A full write cancels the merge of partial writes queued ahead of it
task automatic t_fwrite_cancel();
  foreach (sched[s]) begin
    sched[s].rd_lat_min = 250;
    sched[s].rd_lat_max = 250;
  end
  for (int i = 0; i < 6; i++) begin
    bit [39:0] l = fresh_line(i % 2);
    axi_burst  r1;
    axi_burst  r2;
    amo_send(amo_op(OP_ADD, 2, l + 40'd4, 128'd5));
    axi_write(wr_bytes(l + 40'd16, 3, gen.rand_line()));
    if (i >= 3) begin
      r1 = rd_line(l);
      axi_read(r1);
    end
    axi_write(wr_bytes(l + 40'd32, 4, gen.rand_line()));
    axi_write(wr_full(l, gen.rand_line()));
    amo_send(amo_op(OP_ADD, 2, l + 40'd4, 128'd7));
    r2 = rd_line(l);
    axi_read(r2);
    wait_burst(r2);
  end
  finish_test();
endtask

// An atomic against the last op of a clean line, swept cycle by cycle (DR-2)
task automatic t_release_race();
  set_wb_delay(4);
  for (int off = 0; off < 40; off++) begin
    bit [39:0] l = fresh_line(off % 2);
    lval_t     v = model.get(l[39:6]).current();
    amo_exp    e1 = amo_op(OP_CAS, 2, l, ~128'(v.data[31:0]), 128'h1);
    amo_exp    e2 = amo_op(OP_ADD, 2, l, 128'h3);
    axi_burst  r;
    if (off % 3 == 0) begin
      r = rd_line(l);
      axi_read(r);
    end else begin
      amo_send(e1);
    end
    wait_cycles(off);
    amo_send(e2);
    wait_amo(e2);
  end
  finish_test();
endtask

// Strict mode must write back a line that is dirty for any reason (DR-4)
task automatic t_strict_dirty();
  bit [39:0] l1 = fresh_line(0);
  bit [39:0] l2 = fresh_line(1);
  bit [39:0] l3 = fresh_line(0);
  amo_exp    e;
  axi_burst  r;
  axi_burst  w;
  set_wb_delay(3000);

  // Dirty idle line from folding, then a strict read turn
  e = amo_op(OP_ADD, 3, l1 + 40'd16, 128'd99);
  amo_send(e);
  wait_amo(e);
  set_mode(1, 0);
  r = rd_line(l1);
  axi_read(r);
  wait_burst(r);
  wait_cycles(400);
  if (!wr_cmd_count.exists(l1[39:6])) fail("strict read turn left a dirty line unwritten");

  // Strict partial write then read
  w = wr_bytes(l2 + 40'd2, 1, gen.rand_line());
  axi_write(w);
  r = rd_line(l2);
  axi_read(r);
  wait_burst(r);
  wait_cycles(400);
  if (!wr_cmd_count.exists(l2[39:6])) fail("strict partial write never written back");

  // Corrected fill then read, with demand scrub on
  sched[0].force_err[l3[39:6]] = ERR_DEVICE;
  r = rd_line(l3);
  axi_read(r);
  wait_burst(r);
  wait_cycles(400);
  if (!wr_cmd_count.exists(l3[39:6])) fail("corrected line not scrubbed in strict mode");
  set_mode(0, 0);
  set_wb_delay(64);
  finish_test();
endtask

// Strict mode with ops queued behind a corrected fill
task automatic t_strict_corrected();
  amo_exp last[$];
  set_mode(1, 0);
  for (int i = 0; i < 6; i++) begin
    bit [39:0] l = fresh_line(i % 2);
    sched[i%2].force_err[l[39:6]] = ERR_DEVICE;
    for (int k = 0; k < 4; k++) begin
      amo_exp e = amo_op(OP_ADD, 3, l + 40'(8 * k), 128'(k + 1));
      amo_send(e);
      last.push_back(e);
    end
    if (i >= 3) axi_read(rd_line(l));
    if (i >= 4) axi_write(wr_bytes(l + 40'd40, 3, gen.rand_line()));
    foreach (last[k]) wait_amo(last[k]);
    last.delete();
  end
  set_mode(0, 0);
  finish_test();
endtask

// Two partial writes covering a poisoned line, before and around the fill (DR-6)
task automatic t_poison_cover();
  foreach (sched[s]) begin
    sched[s].rd_lat_min = 200;
    sched[s].rd_lat_max = 200;
  end
  for (int i = 0; i < 4; i++) begin
    bit [39:0] l = fresh_line(i % 2);
    axi_burst  w1 = gen.write_burst(1, l, 0, 5, BURST_INCR);
    axi_burst  w2 = gen.write_burst(2, l + 40'd32, 0, 5, BURST_INCR);
    axi_burst  r;
    sched[i%2].force_err[l[39:6]] = ERR_TWO_DEVICES;
    axi_write(w1);
    if (i >= 2) begin
      while (!rd_data_cycle.exists(l[39:6])) @(cycle_done);
      wait_cycles(2);
    end
    axi_write(w2);
    r = rd_line(l);
    axi_read(r);
    wait_burst(r);
    if (!r.exp_poison[0]) fail($sformatf("line %h expected poisoned", l));
  end
  finish_test();
endtask

// The write data store full while atomics keep flowing (DR-12)
task automatic t_store_full();
  bit [39:0] hot[$];
  amo_exp    probes[$];
  longint    t_fill;
  set_wb_delay(5000);
  foreach (sched[s]) begin
    sched[s].rd_lat_min = 600;
    sched[s].rd_lat_max = 600;
  end
  for (int i = 0; i < 4; i++) begin
    amo_exp e;
    hot.push_back(fresh_line(0));
    e = amo_op(OP_ADD, 3, hot[i], 128'd1);
    amo_send(e);
    wait_amo(e);
  end

  // 34 lines with an atomic queued ahead of four partial writes each, more
  // than the 128 entries of the store
  for (int i = 0; i < 34; i++) begin
    bit [39:0] l = fresh_line(0);
    amo_send(amo_op(OP_ADD, 2, l, 128'd1));
    for (int k = 0; k < 4; k++) axi_write(wr_bytes(l + 40'(16 * k), 3, gen.rand_line()));
  end
  t_fill = cycle;
  wait_cycles(300);

  // Hits on the hot lines must not wait for the fills
  for (int i = 0; i < 16; i++) begin
    amo_exp e = amo_op(OP_ADD, 3, hot[i%4], 128'd2);
    amo_send(e);
    probes.push_back(e);
  end
  foreach (probes[i]) wait_amo(probes[i]);
  foreach (probes[i]) begin
    if (probes[i].t_rsp - probes[i].t_req > 60)
      fail($sformatf("atomic hit took %0d cycles while the write store was full",
                     probes[i].t_rsp - probes[i].t_req));
  end
  if (cycle - t_fill > 590) fail("probes finished only after the fills returned");
  finish_test();
endtask

// Every tag outstanding at once, with fills slow enough to hold them all
task automatic t_tag_full(bit blocked);
  line_pool p = new();
  int       most = 0;
  longint   t0;
  longint   t_sent = 0;
  p.block(fresh_line(0), 64);
  gen.pct_illegal = 0;
  if (blocked) begin
    rsp_ready_pct = 0;
  end else begin
    foreach (sched[s]) begin
      sched[s].rd_lat_min = 3000;
      sched[s].rd_lat_max = 3100;
    end
  end
  // Exactly 512 per pipeline, the pool size
  for (int i = 0; i < 1024; i++) amo_send(gen.amo(p.lines[i % 64]));
  t0 = cycle;
  while (cycle - t0 < 10000 && !(amo_idle() && model.amo_out.size() == 1024)) begin
    @(cycle_done);
    if (amo_idle() && t_sent == 0) t_sent = cycle - t0;
    if (model.amo_out.size() > most) most = model.amo_out.size();
  end
  if (model.amo_out.size() > most) most = model.amo_out.size();
  $display("MEASURED 1024 atomic requests sent in %0d cycles", t_sent);
  $display("MEASURED tags outstanding at once: %0d of 1024 (%0d accepted by the trackers)%s", most,
           model.n_acc[KIND_AMO], blocked ? " with amo_rsp_ready low" : "");
  if (most != 1024) fail($sformatf("only %0d tags were outstanding at once", most));
  rsp_ready_pct = 100;
  wait_idle();
  foreach (sched[s]) begin
    sched[s].rd_lat_min = 20;
    sched[s].rd_lat_max = 160;
  end
  run_random(n_ops, p, 0, 0);
  finish_test();
endtask

// ============================================================================
// Measurements
// ============================================================================

task automatic t_meas_hit_latency();
  int worst = 0;
  set_wb_delay(20000);
  for (int p = 0; p < 2; p++) begin
    bit [39:0] l = fresh_line(p);
    amo_exp    e = amo_op(OP_ADD, 3, l, 128'd1);
    amo_send(e);
    wait_amo(e);
    wait_cycles(20);
    for (int op = 0; op <= 10; op++) begin
      for (int size = 2; size <= 4; size++) begin
        if (op == OP_FADD && size == 4) continue;
        e = amo_op(4'(op), 3'(size), l + 40'(16 * (op % 4)), op == OP_FADD ? 128'h3f80_0000 : 128'(op));
        amo_send(e);
        wait_amo(e);
        if (op != OP_FADD && e.t_rsp - e.t_req > worst) worst = int'(e.t_rsp - e.t_req);
        wait_cycles(10);
      end
    end
  end
  measured("integer atomic hit latency, worst", real'(worst), "cycles", "<= 6", worst <= 6);
  finish_test();
endtask

task automatic t_meas_fold();
  bit [39:0] l = fresh_line(0);
  amo_exp    ops[$];
  amo_exp    order[$];
  longint    d;
  int        worst = -1000;
  set_fixed_latency(120, 60);
  for (int k = 0; k < 64; k++) begin
    amo_exp e = amo_op(OP_ADD, 3, l + 40'd8, 128'(k + 1));
    ops.push_back(e);
    amo_send(e);
  end
  foreach (ops[k]) wait_amo(ops[k]);
  d = rd_data_cycle[l[39:6]];
  order = ops;
  order.sort(x) with (x.t_rsp);
  foreach (order[k]) begin
    int late = int'(order[k].t_rsp - (d + k + 1 + 8));
    if (late > worst) worst = late;
  end
  $display("MEASURED folding: data at %0d, first response at %0d, last at %0d", d, order[0].t_rsp,
           order[63].t_rsp);
  measured("folding, k-th of 64 adds after data, worst margin over k+8", real'(worst),
           "cycles late", "<= 0", worst <= 0);
  finish_test();
endtask

task automatic t_meas_fadd_chain();
  bit [39:0] l = fresh_line(1);
  amo_exp    ops[$];
  amo_exp    order[$];
  real       rate;
  set_fixed_latency(120, 60);
  for (int k = 0; k < 48; k++) begin
    amo_exp e = amo_op(OP_FADD, 3, l + 40'd16, 128'h3ff0_0000_0000_0000);
    ops.push_back(e);
    amo_send(e);
  end
  foreach (ops[k]) wait_amo(ops[k]);
  order = ops;
  order.sort(x) with (x.t_rsp);
  rate = real'(order[47].t_rsp - order[0].t_rsp) / 47.0;
  measured("dependent FP64 adds, cycles per add", rate, "cycles", "<= 3", rate <= 3.0);
  begin
    longint d = rd_data_cycle[l[39:6]];
    int     worst = -1000;
    foreach (order[k]) begin
      int late = int'(order[k].t_rsp - (d + 3 * (k + 1) + 8));
      if (late > worst) worst = late;
    end
    measured("dependent FP64 adds, k-th after data, worst margin over 3k+8", real'(worst),
             "cycles late", "<= 0", worst <= 0);
  end
  finish_test();
endtask

task automatic t_meas_decoder();
  int        lat[4];
  string     names[4] = '{"CLEAN", "CORRECTED", "UE", "POISON"};
  bit [39:0] lp = fresh_line(1);
  axi_burst  w;
  bit        same = 1;
  set_fixed_latency(120, 60);
  set_backpressure(100);

  // A line stored with the poison pattern, for the POISON fill
  sched[1].force_err[lp[39:6]] = ERR_TWO_DEVICES;
  w = wr_bytes(lp, 2, gen.rand_line());
  axi_write(w);
  wait_burst(w);
  set_wb_delay(0);
  while (!wr_cmd_count.exists(lp[39:6])) @(cycle_done);
  wait_cycles(300);
  set_wb_delay(64);

  for (int k = 0; k < 4; k++) begin
    bit [39:0] l = (k == 3) ? lp : fresh_line(k % 2);
    axi_burst  r = rd_line(l);
    if (k == 1) sched[1].force_err[l[39:6]] = ERR_DEVICE;
    if (k == 2) sched[0].force_err[l[39:6]] = ERR_TWO_DEVICES;
    axi_read(r);
    wait_burst(r);
    lat[k] = int'(r.t_done - rd_data_cycle[l[39:6]]);
    if (lat[k] != lat[0]) same = 0;
    $display("MEASURED lone read, read data return to RVALID, %s fill: %0d cycles", names[k], lat[k]);
    wait_cycles(50);
  end
  measured("corrected minus clean lone-read latency", real'(lat[1] - lat[0]), "cycles", "= 0",
           lat[1] == lat[0]);
  if (!same) fail("lone-read latency differs between fill outcomes");
  finish_test();
endtask

// Lines per cycle written back on one pipeline, between the quarter points
function automatic real wb_rate(int sub, longint t0, longint t1);
  int n = 0;
  foreach (wr_cmd_cycle[l]) if (l[0] == sub[0] && wr_cmd_cycle[l] >= t0 && wr_cmd_cycle[l] < t1) n++;
  return real'(n) / real'(t1 - t0);
endfunction

task automatic t_meas_rmw(bit atomics, bit with_reads);
  longint t_start;
  longint t_end;
  real    rate;
  real    rd_rate;
  int     n = n_ops;
  int     rd_before;
  bit     writes_done = 0;
  set_fixed_latency(120, 120);
  foreach (sched[s]) begin
    sched[s].rd_credits = 200;
    sched[s].wr_credits = 200;
  end
  apply_reset(3);
  max_writes = 256;
  max_reads  = 256;
  t_start = cycle;
  fork
    begin
      for (int i = 0; i < n; i++) begin
        bit [39:0] l = 40'h10_0000_0000 + 40'(128 * i);
        if (atomics) amo_send(amo_op(OP_ADD, 3, l + 40'd8, 128'd1));
        else axi_write(wr_bytes(l + 40'd8, 3, gen.rand_line()));
        while (aw_q.size() > 4 || amo_q.size() > 4) @(cycle_done);
      end
      writes_done = 1;
    end

    // Lone reads on the same pipeline, offered in parallel
    if (with_reads) begin
      for (int i = 0; !writes_done; i++) begin
        axi_read(rd_line(40'h20_0000_0000 + 40'(128 * i)));
        while (ar_q.size() > 4 && !writes_done) @(cycle_done);
      end
    end
  join
  t_end = cycle;
  rd_before = model.n_r_beats;
  $display("MEASURED port handshakes over %0d cycles: AR %0d (stalled %0d), AW %0d (stalled %0d), W %0d (stalled %0d), atomics %0d",
           t_end - t_start, n_ar_hs, n_ar_stall, n_aw_hs, n_aw_stall, n_w_hs, n_w_stall,
           model.amo_out.size() + model.n_amo_rsp);
  wait_idle();
  rate = wb_rate(0, t_start + (t_end - t_start) / 4, t_start + 3 * (t_end - t_start) / 4);
  measured($sformatf("RMW lines per cycle on pipeline 0 (%s%s)", atomics ? "atomics" : "partial writes",
                     with_reads ? ", with reads" : ""), rate, "lines/cycle", ">= 0.5", rate >= 0.5);
  if (with_reads) begin
    rd_rate = real'(sched[0].n_rd) / real'(t_end - t_start);
    $display("MEASURED DRAM reads per cycle on pipeline 0 with reads mixed in: %0.2f", rd_rate);
  end
  finish_test();
endtask

// Transfers per cycle on the AXI channels with streams to distinct lines
task automatic t_meas_axi_ports();
  string names[4] = '{"AR, single-beat reads", "AW, single-beat writes", "R, 16-beat reads",
                      "W, 16-beat writes"};
  set_fixed_latency(120, 120);
  foreach (sched[s]) begin
    sched[s].rd_credits = 200;
    sched[s].wr_credits = 200;
  end
  apply_reset(3);
  max_writes = 256;
  max_reads  = 256;
  for (int phase = 0; phase < 4; phase++) begin
    int     start_count;
    longint t0;
    real    rate;
    bit [39:0] base = 40'h30_0000_0000 + 40'(phase) * 40'h1_0000_0000;
    case (phase)
      0: start_count = n_ar_hs;
      1: start_count = n_aw_hs;
      2: start_count = n_r_hs;
      default: start_count = n_w_hs;
    endcase
    t0 = cycle;
    hs_first = '{-1, -1, -1, -1};
    for (int i = 0; i < 400; i++) begin
      case (phase)
        0: axi_read(rd_line(base + 40'(64 * i)));
        1: axi_write(wr_bytes(base + 40'(64 * i) + 40'd8, 3, gen.rand_line()));
        2: if (i % 16 == 0) axi_read(gen.read_burst(8'(i / 16), base + 40'(64 * i), 15, 6, BURST_INCR));
        default: if (i % 16 == 0) axi_write(gen.write_burst(8'(i / 16), base + 40'(64 * i), 15, 6, BURST_INCR));
      endcase
      while (aw_q.size() > 4 || ar_q.size() > 4) @(cycle_done);
    end
    wait_idle();
    case (phase)
      0: rate = real'(n_ar_hs - start_count);
      1: rate = real'(n_aw_hs - start_count);
      2: rate = real'(n_r_hs - start_count);
      default: rate = real'(n_w_hs - start_count);
    endcase
    rate = (rate - 1.0) / real'(hs_last[phase] - hs_first[phase]);
    measured($sformatf("%s, transfers per cycle", names[phase]), rate, "per cycle",
             "1 per cycle (specification, throughput table)", rate >= 0.9);
  end
  finish_test();
endtask

task automatic t_meas_modes();
  line_pool p = new();
  longint   t0;
  longint   fold;
  longint   strict;
  p.block(fresh_line(0), 4);
  set_fixed_latency(120, 60);
  t0 = cycle;
  for (int i = 0; i < 256; i++) amo_send(amo_op(OP_ADD, 3, p.pick() + 40'(8 * $urandom_range(0, 7)), 128'd1));
  wait_idle();
  fold = cycle - t0;
  set_mode(1, 0);
  t0 = cycle;
  for (int i = 0; i < 256; i++) amo_send(amo_op(OP_ADD, 3, p.pick() + 40'(8 * $urandom_range(0, 7)), 128'd1));
  wait_idle();
  strict = cycle - t0;
  $display("MEASURED 256 adds on 4 hot lines at a 120-cycle read: folding %0d cycles, strict %0d cycles",
           fold, strict);
  set_mode(0, 0);
  finish_test();
endtask

// ============================================================================
// Model checks against generated vectors
// ============================================================================

task automatic t_model_ecc();
  int    fd;
  string s;
  int    n_enc = 0;
  int    n_dec = 0;
  fd = $fopen("dv/tests/cases/ecc_encode_vectors.hex", "r");
  if (fd == 0) fail("ecc_encode_vectors.hex not found");
  else begin
    while ($fgets(s, fd)) begin
      bit    poison;
      line_t d;
      cw_t   c;
      if (s.len() < 10 || s.substr(0, 1) == "//") continue;
      if ($sscanf(s, "%h %h %h", poison, d, c) != 3) begin
        fail($sformatf("unparsed encode vector: %s", s));
        continue;
      end
      n_enc++;
      if (ecc_calls::encode_line(d, poison) != c)
        fail($sformatf("encode differs on vector %0d", n_enc));
    end
    $fclose(fd);
  end
  fd = $fopen("dv/tests/cases/ecc_decode_vectors.hex", "r");
  if (fd == 0) fail("ecc_decode_vectors.hex not found");
  else begin
    while ($fgets(s, fd)) begin
      bit [7:0] cls;
      bit       x8;
      bit [7:0] mark;
      cw_t      c;
      int       st;
      int       dev;
      int       mk;
      line_t    d;
      int       my_st;
      int       my_dev;
      bit       my_mk;
      line_t    my_d;
      if (s.len() < 10 || s.substr(0, 1) == "//") continue;
      if ($sscanf(s, "%h %h %h %h %h %h %h %h", cls, x8, mark, c, st, dev, mk, d) != 8) begin
        fail($sformatf("unparsed decode vector: %s", s));
        continue;
      end
      n_dec++;
      ecc_calls::decode_line_mode(c, x8, mark[4], int'(mark[3:0]), my_st, my_d, my_dev, my_mk);
      if (my_st != st || (st == DEC_CORRECTED && (my_dev != dev || my_mk != mk)) || my_d != d)
        fail($sformatf("decode vector %0d class %h mode %0d mark %h: model %0d dev %0d marked %0d%s, vector %0d dev %0d marked %0d",
                       n_dec, cls, x8, mark, my_st, my_dev, my_mk, my_d != d ? " data differs" : "",
                       st, dev, mk));
    end
    $fclose(fd);
  end
  $display("checked %0d encode and %0d decode vectors", n_enc, n_dec);
  if (n_enc == 0 || n_dec == 0) fail("no ECC vectors were checked");
  finish_test();
endtask

task automatic t_model_fp();
  int    fd;
  string s;
  int    n = 0;
  fd = $fopen("dv/tests/cases/fp_add_vectors.hex", "r");
  if (fd == 0) fail("fp_add_vectors.hex not found");
  else begin
    while ($fgets(s, fd)) begin
      int        chain;
      int        dbl;
      bit [63:0] a;
      bit [63:0] b;
      bit [63:0] r;
      bit [63:0] mine;
      if (s.len() < 10 || s.substr(0, 1) == "//") continue;
      if ($sscanf(s, "%h %h %h %h %h", chain, dbl, a, b, r) != 5) begin
        fail($sformatf("unparsed FP vector: %s", s));
        continue;
      end
      n++;
      mine = dbl ? snd_fp_add64(a, b) : 64'(snd_fp_add32(a[31:0], b[31:0]));
      if (mine != r) fail($sformatf("FP%0d %h + %h: reference %h, vector %h", dbl ? 64 : 32, a, b, mine, r));
    end
    $fclose(fd);
  end
  $display("checked %0d FP add vectors", n);
  if (n == 0) fail("no FP vectors were checked");
  finish_test();
endtask
