// ============================================================================
// tb_tests_ecc.svh : tests of poison, demand scrub and device marks
// ============================================================================

// ============================================================================
// Helpers
// ============================================================================

function automatic cw_t uniform_pattern(int dev, sym_t value);
  cw_t e = '0;
  for (int j = 0; j < 8; j++) e = put_sym(e, dev, j, value);
  return e;
endfunction

// DQs of one device held at a level in every beat, as an error on a codeword
function automatic cw_t stuck_pattern(cw_t stored, int dev, bit [3:0] dqs, bit level);
  cw_t e = '0;
  for (int b = 0; b < 16; b++) begin
    for (int q = 0; q < 4; q++) begin
      if (dqs[q]) e[40*b+4*dev+q] = stored[40*b+4*dev+q] ^ level;
    end
  end
  return e;
endfunction

// One symbol error in one codeword
function automatic cw_t symbol_pattern(int dev, int j, sym_t value);
  return put_sym('0, dev, j, value);
endfunction

// A single bit of one device
function automatic cw_t bit_pattern(int dev);
  cw_t e = '0;
  e[40*$urandom_range(0, 15)+4*dev+$urandom_range(0, 3)] = 1'b1;
  return e;
endfunction

function automatic sym_t nonzero_sym();
  return sym_t'($urandom_range(1, 255));
endfunction

function automatic line_t data_pattern(int kind);
  case (kind)
    0: return '0;
    1: return '1;
    2: return {64{8'h55}};
    3: return {64{8'ha5}};
    default: return gen.rand_line();
  endcase
endfunction

// A line that the DRAM holds with the poison pattern before its first use
function automatic void seed_poisoned(bit [39:0] line_addr, line_t data);
  if (model.lines.exists(line_addr[39:6]) || model.dram.mem.exists(line_addr[39:6]))
    fail($sformatf("line %h is not fresh", line_addr));
  model.dram.mem[line_addr[39:6]] = ecc_calls::encode_line(data, 1);
endfunction

// Decode of the code itself, under the mark of the line's subchannel
function automatic int decode_status(bit [39:0] line_addr, cw_t cw);
  int    status;
  int    device;
  bit    marked;
  line_t data;
  ecc_calls::decode_line(cw, mark_on(line_addr[6]), mark_dev[line_addr[6]], status, data, device,
                         marked);
  return status;
endfunction

// A fresh line whose next read gets the given error pattern
function automatic void inject(bit [39:0] line_addr, cw_t pattern);
  sched[line_addr[6]].force_pattern[line_addr[39:6]] = pattern;
endfunction

// Uncorrected or poisoned, never corrected data without poison
int n_dec_seen[4];

function automatic void expect_poisoned(bit [39:0] line_addr, cw_t pattern, string what);
  int st = decode_status(line_addr, model.dram.read(line_addr[39:6]) ^ pattern);
  n_dec_seen[st]++;
  if (st == DEC_CLEAN || st == DEC_CORRECTED)
    fail($sformatf("poisoned line %h with %s decodes as %s", line_addr, what,
                   st == DEC_CLEAN ? "CLEAN" : "CORRECTED"));
endfunction

// One access to a line: mostly lone reads, some atomics and partial writes
function automatic void touch(bit [39:0] line_addr, int n);
  case (n % 8)
    3: amo_send(amo_op(OP_ADD, 3, line_addr + 40'd8, 128'd1));
    5: begin
      axi_write(wr_bytes(line_addr + 40'd4, 2, gen.rand_line()));
      axi_read(rd_line(line_addr));
    end
    default: axi_read(rd_line(line_addr));
  endcase
endfunction

// Lines left with an error in the DRAM decode differently once the mark
// changes. Their responses are checked, so they leave the final comparison
// after their write-backs.
task automatic forget_corrupt();
  bit [33:0] gone[$];
  wait_idle();
  drain(wb_delay_now);
  foreach (model.dram.corrupt[l]) gone.push_back(l);
  foreach (gone[i]) begin
    model.lines.delete(gone[i]);
    model.dram.mem.delete(gone[i]);
    model.dram.corrupt.delete(gone[i]);
  end
endtask

task automatic throttle();
  while (ar_q.size() > 6 || aw_q.size() > 6 || amo_q.size() > 6) @(cycle_done);
endtask

task automatic set_marks(bit valid0, int dev0, bit valid1, int dev1);
  set_mark(0, dev0, valid0);
  set_mark(1, dev1, valid1);
endtask

// ============================================================================
// DR-13: poisoned lines with uniform errors and stuck DQs
// ============================================================================

// Every nonzero value repeated in all eight codewords of every device
task automatic t_poison_uniform();
  int n = 0;
  for (int dev = 0; dev < 10; dev++) begin
    for (int value = 1; value < 256; value++) begin
      bit [39:0] l = fresh_line(n % 2);
      cw_t       pattern = uniform_pattern(dev, sym_t'(value));
      seed_poisoned(l, data_pattern(n % 6));
      expect_poisoned(l, pattern, $sformatf("uniform %h on device %0d", value, dev));
      inject(l, pattern);
      touch(l, n);
      throttle();
      n++;
    end
  end
  $display("poisoned lines with a uniform device error: %0d, decoded UE %0d, POISON %0d", n,
           n_dec_seen[DEC_UE], n_dec_seen[DEC_POISON]);
  finish_test();
endtask

// Stuck DQs against fixed data, then uniform errors under a mark, in both
// UE modes
task automatic t_poison_stuck_marked();
  int n = 0;
  for (int ue_mode = 0; ue_mode < 2; ue_mode++) begin
    wait_idle();
    set_mode(0, ue_mode);

    // Stuck DQs, no mark
    for (int kind = 0; kind < 6; kind++) begin
      for (int dev = 0; dev < 10; dev++) begin
        for (int s = 0; s < 10; s++) begin
          bit [39:0] l = fresh_line(n % 2);
          bit [3:0]  dqs = (s < 8) ? 4'(1 << (s / 2)) : 4'hf;
          cw_t       pattern;
          seed_poisoned(l, data_pattern(kind));
          pattern = stuck_pattern(model.dram.read(l[39:6]), dev, dqs, s % 2);
          expect_poisoned(l, pattern, $sformatf("DQs %b of device %0d stuck at %0d", dqs, dev, s % 2));
          inject(l, pattern);
          touch(l, n);
          throttle();
          n++;
        end
      end
    end

    // A mark on each device, with errors on it and on the others
    for (int m = 0; m < 10; m++) begin
      forget_corrupt();
      set_marks(1, m, 1, 9 - m);
      for (int dev = 0; dev < 10; dev++) begin
        for (int i = 0; i < 8; i++) begin
          bit [39:0] l = fresh_line(n % 2);
          int        md = l[6] ? 9 - m : m;
          int        d = (i < 4) ? md : dev;
          cw_t       pattern;
          seed_poisoned(l, data_pattern(n % 6));
          if (i % 4 == 3) pattern = stuck_pattern(model.dram.read(l[39:6]), d, 4'(1 << (i / 2 % 4)), i % 2);
          else pattern = uniform_pattern(d, nonzero_sym());
          expect_poisoned(l, pattern, $sformatf("error on device %0d with device %0d marked", d, md));
          inject(l, pattern);
          touch(l, n);
          throttle();
          n++;
        end
      end
    end
    forget_corrupt();
    set_marks(0, 0, 0, 0);
  end
  set_mode(0, 0);
  $display("poisoned lines with stuck DQs or errors under a mark: %0d, decoded UE %0d, POISON %0d", n,
           n_dec_seen[DEC_UE], n_dec_seen[DEC_POISON]);
  finish_test();
endtask

// ============================================================================
// DR-14: a lone read of a corrected line and demand scrub
// ============================================================================

task automatic t_demand_scrub_lone();
  bit [39:0] scrubbed[$];
  bit [39:0] kept[$];
  longint    clean_lat;
  longint    lat;
  axi_burst  r;

  // Latency of a clean lone read for comparison
  set_fixed_latency(100, 60);
  r = rd_line(fresh_line(0));
  axi_read(r);
  wait_burst(r);
  clean_lat = r.t_done - rd_data_cycle[r.beat_line(0)];

  for (int phase = 0; phase < 3; phase++) begin
    // 0: demand scrub on, 1: off, 2: on with the error on a marked device
    wait_idle();
    set_mode(0, 0, phase != 1);
    if (phase == 2) set_marks(1, 4, 1, 7);
    for (int i = 0; i < 24; i++) begin
      bit [39:0] l = fresh_line(i % 2);
      int        dev = (phase == 2) ? (l[6] ? 7 : 4) : $urandom_range(0, 9);
      cw_t       pattern = (i % 4 == 3) ? bit_pattern(dev) : sched[0].device_error(dev, i % 8 == 1);
      if (decode_status(l, model.dram.read(l[39:6]) ^ pattern) != DEC_CORRECTED)
        fail($sformatf("pattern on device %0d does not decode as corrected", dev));
      inject(l, pattern);
      r = rd_line(l);
      axi_read(r);
      wait_burst(r);
      lat = r.t_done - rd_data_cycle[l[39:6]];
      if (lat != clean_lat)
        fail($sformatf("lone read of corrected line %h took %0d cycles from its data, a clean one %0d",
                       l, lat, clean_lat));
      if (wr_cmd_cycle.exists(l[39:6]) && wr_cmd_cycle[l[39:6]] < r.t_done)
        fail($sformatf("line %h written back before its read was answered", l));

      // A second read of some lines while they may still be held
      if (i % 3 == 0) axi_read(rd_line(l));
      if (phase == 0) scrubbed.push_back(l);
      else kept.push_back(l);
    end
    wait_idle();
    if (phase == 2) set_marks(0, 0, 0, 0);
  end
  set_mode(0, 0, 1);
  finish_test();

  foreach (scrubbed[i]) begin
    bit [33:0] l = scrubbed[i][39:6];
    if (!wr_cmd_count.exists(l)) fail($sformatf("corrected line %h never written back", scrubbed[i]));
    else if (wr_cmd_count[l] != 1) fail($sformatf("corrected line %h written back %0d times", scrubbed[i], wr_cmd_count[l]));
    else if (wr_cmd_data_last[l] != ecc_calls::encode_line(model.dram.pattern(l), 0))
      fail($sformatf("corrected line %h written back with a codeword other than its clean encoding", scrubbed[i]));
  end
  foreach (kept[i]) begin
    if (wr_cmd_count.exists(kept[i][39:6]))
      fail($sformatf("line %h written back %0d times with demand scrub off or a marked device",
                     kept[i], wr_cmd_count[kept[i][39:6]]));
  end
  $display("demand scrub: %0d corrected lines written back, %0d lines left alone", scrubbed.size(),
           kept.size());
endtask

// ============================================================================
// Marks
// ============================================================================

// MARK0 and MARK1 set and cleared during traffic. Errors are injected only on
// the device being marked, so that the data never depends on which fills see
// the mark; error events and write-backs near a change may go either way.
task automatic t_mark_mid_traffic();
  line_pool p = mixed_pool(6, 40);
  bit       done = 0;
  int       toggles = 0;
  int       dev[2] = '{3, 8};
  sched[0].err_device_only = dev[0];
  sched[1].err_device_only = dev[1];
  set_errors(100, 300, 0);
  set_backpressure(85);
  fork
    begin
      run_random(n_ops, p, 35, 30);
      done = 1;
    end
    begin
      while (!done) begin
        int s = $urandom_range(0, 1);
        wait_cycles($urandom_range(30, 200));
        if (done) break;
        case ($urandom_range(0, 3))
          // A device above 9 with VALID set is no mark
          0: set_mark(s, 10 + $urandom_range(0, 5), 1);
          1: set_mark(s, dev[s], 0);
          default: set_mark(s, dev[s], !mark_valid[s]);
        endcase
        toggles++;
      end
    end
  join
  sched[0].err_device_only = -1;
  sched[1].err_device_only = -1;
  finish_test();
  $display("mark changes during traffic: %0d", toggles);
  if (toggles < 4) fail($sformatf("only %0d mark changes", toggles));
endtask

// A marked device and one more symbol error: the line is poisoned
task automatic t_mark_plus_one();
  bit [39:0] quiet[$];
  int        n = 0;
  for (int m = 0; m < 10; m++) begin
    forget_corrupt();
    set_marks(1, m, 1, 9 - m);
    for (int i = 0; i < 12; i++) begin
      bit [39:0] l = fresh_line(n % 2);
      int        md = l[6] ? 9 - m : m;
      int        other = (md + 1 + $urandom_range(0, 8)) % 10;
      cw_t       pattern;
      int        st;
      case (i % 4)
        // Marked device alone: corrected as an erasure
        0: pattern = sched[0].device_error(md, 0);
        // Marked device and one symbol of another
        1: pattern = sched[0].device_error(md, 0) ^ symbol_pattern(other, $urandom_range(0, 7), nonzero_sym());
        // One symbol of another device alone
        2: pattern = symbol_pattern(other, $urandom_range(0, 7), nonzero_sym());
        // Marked device and a single bit of another
        default: pattern = uniform_pattern(md, nonzero_sym()) ^ bit_pattern(other);
      endcase
      st = decode_status(l, model.dram.read(l[39:6]) ^ pattern);
      if ((i % 4 == 0) != (st == DEC_CORRECTED) || (i % 4 != 0 && st != DEC_UE))
        fail($sformatf("mark %0d, pattern case %0d decodes %0d", md, i % 4, st));
      inject(l, pattern);
      case (i / 4)
        0: axi_read(rd_line(l));
        1: amo_send(amo_op(OP_ADD, 2, l + 40'd12, 128'd9));
        default: begin
          axi_write(wr_bytes(l + 40'd32, 3, gen.rand_line()));
          axi_read(rd_line(l));
        end
      endcase
      if (i / 4 == 0) quiet.push_back(l);
      n++;
    end
  end
  forget_corrupt();
  set_marks(0, 0, 0, 0);
  finish_test();

  // Lone reads: a marked correction is not scrubbed, a poisoned line not dirty
  foreach (quiet[i]) begin
    if (wr_cmd_count.exists(quiet[i][39:6]))
      fail($sformatf("line %h written back after a lone read under a mark", quiet[i]));
  end
endtask

// Bit, single-device and two-device errors on every device, with no mark,
// with each device marked and with a mark above 9
task automatic t_err_every_device();
  int        expect_wb[bit [33:0]];
  int        n = 0;
  int        count[4];
  for (int mark = -1; mark <= 10; mark++) begin
    forget_corrupt();
    if (mark < 0) set_marks(0, 0, 0, 0);
    else if (mark == 10) set_marks(1, 12, 1, 15);
    else set_marks(1, mark, 1, (mark + 3) % 10);
    for (int dev = 0; dev < 10; dev++) begin
      for (int kind = 0; kind < 7; kind++) begin
        bit [39:0] l = fresh_line(n % 2);
        int        sub = l[6];
        int        status;
        int        device;
        bit        marked;
        line_t     data;
        int        dev2 = (kind == 6 && mark_on(sub)) ? mark_dev[sub] : (dev + kind - 2) % 10;
        cw_t       pattern;
        case (kind)
          0: pattern = bit_pattern(dev);
          1: pattern = sched[0].device_error(dev, 0);
          2: pattern = uniform_pattern(dev, nonzero_sym());
          default: begin
            if (dev2 == dev) dev2 = (dev + 1) % 10;
            pattern = sched[0].device_error(dev, 0) ^ sched[0].device_error(dev2, 0);
          end
        endcase
        ecc_calls::decode_line(model.dram.read(l[39:6]) ^ pattern, mark_on(sub), mark_dev[sub], status,
                               data, device, marked);
        count[status]++;
        inject(l, pattern);

        // Lone reads, and atomics, which dirty the line unless it is poisoned
        if (n % 5 == 4) begin
          amo_send(amo_op(OP_XOR, 3, l + 40'd40, 128'h1));
          expect_wb[l[39:6]] = (status == DEC_CLEAN || status == DEC_CORRECTED);
        end else begin
          axi_read(rd_line(l));
          expect_wb[l[39:6]] = (status == DEC_CORRECTED && !marked);
        end
        throttle();
        n++;
      end
    end
  end
  forget_corrupt();
  set_marks(0, 0, 0, 0);
  finish_test();
  foreach (expect_wb[l]) begin
    int got = wr_cmd_count.exists(l) ? wr_cmd_count[l] : 0;
    if (got != expect_wb[l])
      fail($sformatf("line %h written back %0d times, expected %0d", {l, 6'd0}, got, expect_wb[l]));
  end
  $display("error patterns: %0d, decoded CLEAN %0d CORRECTED %0d UE %0d", n, count[DEC_CLEAN],
           count[DEC_CORRECTED], count[DEC_UE]);
endtask
