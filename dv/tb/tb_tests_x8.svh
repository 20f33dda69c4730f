// ============================================================================
// tb_tests_x8.svh : directed tests of the x8 ECC mode
// ============================================================================

localparam int RECORD_X8_BIT = 18;
localparam int RECORD_UE_BIT = 16;
localparam int RECORD_VALID_BIT = 31;

// ============================================================================
// Helpers
// ============================================================================

function automatic void decode_in_mode(cw_t cw, bit x8, bit mark_v, int mark_d, output int status,
                                       output line_t data, output int device, output bit marked);
  ecc_calls::decode_line_mode(cw, x8, mark_v && mark_d <= 9, mark_d, status, data, device, marked);
endfunction

// Status and device of a codeword under the marks of the line's subchannel
function automatic int status_in_mode(bit [39:0] line_addr, cw_t cw, bit x8, output int device,
                                      output line_t data);
  int status;
  bit marked;
  decode_in_mode(cw, x8, mark_on(line_addr[6]), mark_dev[line_addr[6]], status, data, device,
                 marked);
  return status;
endfunction

// One DQ of x4 device dev in codeword j: low beat, high beat or both
function automatic cw_t one_dq_error(int dev, int j, int q, int which);
  sym_t value;
  case (which % 3)
    0:       value = sym_t'(1 << q);
    1:       value = sym_t'(1 << (q + 4));
    default: value = sym_t'((1 << q) | (1 << (q + 4)));
  endcase
  return symbol_pattern(dev, j, value);
endfunction

function automatic cw_t random_dq_error(int dev);
  return one_dq_error(dev, $urandom_range(0, 7), $urandom_range(0, 3), $urandom_range(0, 2));
endfunction

// Both nibbles of x8 device dev8 in one beat, {high, low}
function automatic cw_t beat_error(int dev8, int beat, bit [7:0] value);
  cw_t e = '0;
  e[40*beat+8*dev8+:8] = value;
  return e;
endfunction

// Every DQ stuck at 0, every DQ stuck at 1, a DQ subset of both nibbles
// stuck at one level, and every DQ flipping at random in every beat
function automatic x8_fault_t failed_x8_device(int dev8, int variant);
  x8_fault_t f;
  f.device = dev8;
  f.beats  = '1;
  f.dqs    = 8'hff;
  case (variant % 4)
    0: f.kind = X8_STUCK0;
    1: f.kind = X8_STUCK1;
    2: begin
      f.dqs  = {4'($urandom_range(1, 15)), 4'($urandom_range(1, 15))};
      f.kind = $urandom_range(0, 1) ? X8_STUCK1 : X8_STUCK0;
    end
    default: f.kind = X8_FLIP;
  endcase
  return f;
endfunction

function automatic bit [11:0] ce_count_addr(int sub, int dev);
  return REG_CE_COUNT + 12'(4 * (10 * sub + dev));
endfunction

task automatic expect_reg(bit [11:0] addr, bit [31:0] want, string what);
  bit [31:0] d;
  reg_rd(addr, d);
  if (d !== want) fail($sformatf("%s: register %h reads %h, expected %h", what, addr, d, want));
endtask

function automatic bit [31:0] log_data1_of(bit [33:0] line, bit ue, bit x8, int device);
  bit [31:0] v = 32'(line[33:32]);
  v[RECORD_VALID_BIT] = 1;
  v[RECORD_X8_BIT]    = x8;
  v[RECORD_UE_BIT]    = ue;
  v[11:8]            = ue ? 4'd0 : 4'(device);
  return v;
endfunction

// Head record checked field by field, then popped
task automatic expect_record(bit [33:0] line, bit ue, bit x8, int device, string what);
  expect_reg(REG_LOG_DATA1, log_data1_of(line, ue, x8, device), what);
  expect_reg(REG_LOG_DATA0, line[31:0], what);
  apb_write(REG_LOG_POP, 32'd1);
endtask

// A write of MODE.ECC_X8 and the cycle of its access phase
task automatic x8_mode_write(bit value, output longint access);
  longint seen = -1;
  bit     done = 0;
  fork
    begin
      set_ecc_x8(value);
      done = 1;
    end
    begin
      while (!done && seen < 0) begin
        @(cycle_done);
        if (apb_psel_seen && apb_penable_seen && apb_pready_seen && apb_pwrite &&
            apb_paddr == REG_MODE)
          seen = cycle;
      end
    end
  join
  access = seen;
  if (seen < 0) fail($sformatf("no access phase of a MODE write seen for ECC_X8 = %0d", value));
endtask

// Cycles from the call of x8_mode_write to its access phase
task automatic x8_write_delay(output int delay);
  longint start;
  longint access;
  bit     first = ecc_x8;
  start = cycle;
  x8_mode_write(!first, access);
  delay = int'(access - start);
  x8_mode_write(first, access);
endtask

// ============================================================================
// X8-1: an x8 device fault poisons lines, then a mark on each of its nibbles
// ============================================================================

// Lines whose DRAM copy has a failed x8 device take a partial write, so their
// UE fills are merged and written back poisoned. Each is then read with the
// fault still on the device, with no mark and with a mark on either nibble.
// The DRAM copy is put back to the written codeword before every read, so
// that each read sees the fault over the poisoned codeword only.
task automatic t_x8_poison_fault();
  int n = 0;
  int seen[4];
  set_wb_delay(16);
  for (int ue_mode = 0; ue_mode < 2; ue_mode++) begin
    wait_idle();
    set_mode(0, ue_mode);
    set_ecc_x8(1);
    for (int dev8 = 0; dev8 < X8_DEVICES; dev8++) begin
      bit [39:0] lines[$];
      x8_fault_t faults[$];
      cw_t       written[$];

      // Fault, partial write and read back
      for (int i = 0; i < 8; i++) begin
        bit [39:0] l;
        x8_fault_t f;
        cw_t       bad;
        int        device;
        line_t     data;
        int        tries = 0;
        do begin
          cw_t stored;
          l      = fresh_line(i % 2);
          f      = failed_x8_device(dev8, i / 2);
          stored = model.dram.read(l[39:6]);
          bad    = stored ^ sched[0].x8_error(stored, f);
          tries++;
        end while ((status_in_mode(l, bad, 1, device, data) != DEC_UE ||
                    status_in_mode(l, bad, 0, device, data) != DEC_UE) && tries < 64);
        if (tries >= 64) begin
          fail($sformatf("no line found on which fault variant %0d of x8 device %0d is UE", i / 2, dev8));
          continue;
        end
        model.dram.mem[l[39:6]]     = bad;
        model.dram.corrupt[l[39:6]] = 1;
        axi_write(wr_bytes(l + 40'(8 * (i % 8)), 3, gen.rand_line()));
        axi_read(rd_line(l));
        lines.push_back(l);
        faults.push_back(f);
      end
      wait_idle();

      // One write-back each, poisoned in both modes with the same data
      foreach (lines[i]) begin
        int    st4;
        int    st8;
        int    device;
        line_t d4;
        line_t d8;
        cw_t   cw;
        wait_writes(lines[i], 1);
        cw  = wr_cmd_data_last[lines[i][39:6]];
        st4 = status_in_mode(lines[i], cw, 0, device, d4);
        st8 = status_in_mode(lines[i], cw, 1, device, d8);
        if (st4 != DEC_POISON || st8 != DEC_POISON || d4 != d8)
          fail($sformatf("line %h written back decoding %0d in x4 mode and %0d in x8 mode, data %s",
                         lines[i], st4, st8, (d4 == d8) ? "equal" : "different"));
        written.push_back(cw);
      end

      // Reads with no mark, then a mark on the low and on the high nibble
      for (int round = 0; round < 3; round++) begin
        drain(wb_delay_now);
        if (round == 0) set_marks(0, 0, 0, 0);
        else set_marks(1, 2 * dev8 + round - 1, 1, 2 * dev8 + round - 1);
        foreach (lines[i]) begin
          bit [33:0] idx = lines[i][39:6];
          cw_t       pattern = sched[0].x8_error(written[i], faults[i]);
          int        device;
          line_t     data;
          int        st;
          model.dram.mem[idx] = written[i];
          model.dram.corrupt.delete(idx);
          model.lines.delete(idx);
          st = status_in_mode(lines[i], written[i] ^ pattern, 1, device, data);
          seen[st]++;
          if (st != DEC_POISON && st != DEC_UE)
            fail($sformatf("poisoned line %h with x8 device %0d failed decodes %0d, mark %s", lines[i],
                           dev8, st, (round == 0) ? "none" : $sformatf("%0d", 2 * dev8 + round - 1)));
          inject(lines[i], pattern);
          axi_read(rd_line(lines[i]));
          amo_send(amo_op(OP_ADD, 3, lines[i] + 40'd16, 128'd3));
          n++;
        end
        wait_idle();
      end

      // Poisoned lines read with a fault are never made dirty
      drain(wb_delay_now);
      foreach (lines[i]) begin
        if (wr_count_of(lines[i]) != 1)
          fail($sformatf("line %h written %0d times, expected only its first poisoned write-back",
                         lines[i], wr_count_of(lines[i])));
        model.lines.delete(lines[i][39:6]);
        model.dram.mem.delete(lines[i][39:6]);
        model.dram.corrupt.delete(lines[i][39:6]);
      end
      set_marks(0, 0, 0, 0);
    end
  end
  set_mode(0, 0);
  set_wb_delay(64);
  $display("poisoned lines read with a failed x8 device: %0d reads, decoded POISON %0d, UE %0d, CLEAN %0d, CORRECTED %0d",
           n, seen[DEC_POISON], seen[DEC_UE], seen[DEC_CLEAN], seen[DEC_CORRECTED]);
  finish_test();
endtask

// ============================================================================
// X8-2: mode changes with a mark valid and fills in the decoder
// ============================================================================

// Errors on the marked nibble are corrected as an erasure in both modes, and
// errors on any other nibble are UE in both, those of the nibbles that an x8
// reading of the mark would name included. Every fill therefore has one
// outcome whatever mode it is decoded under, and a mark moved by the mode
// change shows as a wrong outcome.
function automatic cw_t marked_case_error(bit [39:0] line_addr, int mark, int variant,
                                          output bit on_mark);
  cw_t stored = model.dram.read(line_addr[39:6]);
  int  other = (mark + 1 + $urandom_range(0, 8)) % 10;
  on_mark = (variant >= 1 && variant <= 4);
  case (variant)
    0: return '0;
    1: return sched[0].device_error(mark, 0);
    2: return uniform_pattern(mark, nonzero_sym());
    3: return stuck_pattern(stored, mark, 4'hf, $urandom_range(0, 1));
    4: return bit_pattern(mark);
    5: return sched[0].device_error(mark ^ 1, 0);
    6: begin
      int named = 2 * mark + $urandom_range(0, 1);
      if (mark > 4) return random_dq_error(other);
      if (named == mark) named++;
      return sched[0].device_error(named, 0);
    end
    default: return sched[0].device_error(mark, 0) ^ bit_pattern(other);
  endcase
endfunction

task automatic t_x8_mode_marked();
  int        marks[3][2] = '{'{2, 7}, '{4, 1}, '{0, 3}};
  int        delay;
  int        n = 0;
  int        in_decoder = 0;
  int        changes = 0;
  int        count[4];
  bit [39:0] quiet[$];
  set_fixed_latency(60, 40);
  x8_write_delay(delay);
  for (int round = 0; round < 3; round++) begin
    forget_corrupt();
    set_marks(1, marks[round][0], 1, marks[round][1]);
    for (int burst = 0; burst < 18; burst++) begin
      longint    base = cycle + 120;
      int        offset = burst % 9 - 4;
      longint    access;
      bit [39:0] lines[$];
      for (int i = 0; i < 8; i++) begin
        int        sub = i % 2;
        bit [39:0] l = fresh_line(sub);
        int        mark = marks[round][sub];
        int        variant = (burst + i) % 8;
        bit        on_mark;
        cw_t       pattern = marked_case_error(l, mark, variant, on_mark);
        cw_t       bad = model.dram.read(l[39:6]) ^ pattern;
        int        st4;
        int        st8;
        int        dev4;
        int        dev8;
        line_t     d4;
        line_t     d8;
        st4 = status_in_mode(l, bad, 0, dev4, d4);
        st8 = status_in_mode(l, bad, 1, dev8, d8);
        count[st8]++;
        if (st4 != st8 || d4 != d8)
          fail($sformatf("case %0d under mark %0d decodes %0d in x4 mode and %0d in x8 mode", variant,
                         mark, st4, st8));
        if (on_mark ? (st8 != DEC_CLEAN && st8 != DEC_CORRECTED) : (variant != 0 && st8 != DEC_UE))
          fail($sformatf("case %0d under mark %0d decodes %0d", variant, mark, st8));
        if (pattern != 0) inject(l, pattern);
        sched[sub].due_at[l[39:6]] = base + i / 2;
        case (i / 2)
          0, 1: begin
            axi_read(rd_line(l));
            if (st8 != DEC_UE) quiet.push_back(l);
          end
          2: amo_send(amo_op(OP_ADD, 3, l + 40'd8, 128'(n + 1)));
          default: begin
            axi_write(wr_bytes(l + 40'd20, 2, gen.rand_line()));
            axi_read(rd_line(l));
          end
        endcase
        lines.push_back(l);
      end

      // The change lands from four cycles before the first fill to four
      // after it, so fills are in every decoder stage at one of the writes
      while (cycle < base + 1 + offset - delay) @(cycle_done);
      x8_mode_write(!ecc_x8, access);
      changes++;
      wait_idle();
      foreach (lines[i]) begin
        longint d = rd_data_cycle.exists(lines[i][39:6]) ? rd_data_cycle[lines[i][39:6]] : -1;
        if (d <= access && d + 3 > access) in_decoder++;
      end
      n += 8;
    end
  end

  // Random traffic with errors on the marked nibbles only, and a mode write
  // every 10 to 40 cycles
  begin
    line_pool p = mixed_pool(6, 40);
    bit       done = 0;
    forget_corrupt();
    set_marks(1, 2, 1, 7);
    sched[0].err_device_only = 2;
    sched[1].err_device_only = 7;
    foreach (sched[s]) sched[s].x8_agree = 1;
    set_errors(100, 300, 0);
    fork
      begin
        run_random(n_ops, p, 35, 30);
        done = 1;
      end
      begin
        while (!done) begin
          wait_cycles($urandom_range(10, 40));
          if (done) break;
          set_ecc_x8(!ecc_x8);
          changes++;
        end
      end
    join
    wait_idle();
    set_errors(0, 0, 0);
    foreach (sched[s]) begin
      sched[s].err_device_only = -1;
      sched[s].x8_agree = 0;
    end
  end
  forget_corrupt();
  set_marks(0, 0, 0, 0);
  finish_test();

  // Corrections of a marked nibble never make a lone read's line dirty
  foreach (quiet[i]) begin
    if (wr_count_of(quiet[i]) != 0)
      fail($sformatf("line %h written back after a lone read under a mark", quiet[i]));
  end
  $display("mode changes under a mark: %0d changes, %0d directed fills, %0d of them in the decoder at a change, decoded CLEAN %0d CORRECTED %0d UE %0d",
           changes, n, in_decoder, count[DEC_CLEAN], count[DEC_CORRECTED], count[DEC_UE]);
  $display("random traffic under the marks: %0d errors injected on the marked nibbles",
           sched[0].n_injected[ERR_BIT] + sched[0].n_injected[ERR_DEVICE] + sched[0].n_injected[ERR_UNIFORM] +
           sched[1].n_injected[ERR_BIT] + sched[1].n_injected[ERR_DEVICE] + sched[1].n_injected[ERR_UNIFORM]);
  if (in_decoder < 54)
    fail($sformatf("only %0d directed fills were in the decoder at a mode change", in_decoder));
endtask

// ============================================================================
// X8-3: retained line cache, x8 mode, transient errors under a nibble mark
// ============================================================================

// A transient error on another nibble makes the fill UE, so the hot line is
// poisoned, stays clean and is not retained, and its next read goes to DRAM.
// A transient error on the marked nibble is corrected, and the line is
// retained, clean or written back. Every later read is served by the cache
// and the model checks its data.
task automatic t_x8_retain_marked();
  int marks[2][2] = '{'{3, 6}, '{8, 1}};
  int n_retained = 0;
  int n_refused = 0;
  set_wb_delay(8);
  set_ecc_x8(1);
  retain_setup(1, 2);
  for (int round = 0; round < 2; round++) begin
    wait_idle();
    set_marks(1, marks[round][0], 1, marks[round][1]);
    for (int i = 0; i < 16; i++) begin
      int        sub = i % 2;
      int        variant = (i / 2) % 4;
      int        mark = marks[round][sub];
      int        other = (i >= 8) ? (mark ^ 1) : (mark + 1 + $urandom_range(0, 8)) % 10;
      bit [39:0] l = fresh_line(sub);
      bit [32:0] sl = sub_line(l);
      bit        on_mark = (variant >= 2);
      lval_t     v = model.get(l[39:6]).current();
      amo_exp    ops[$];
      axi_burst  r;
      axi_burst  w;

      // First residency: two atomics, adds or failing compares
      if (on_mark) begin
        inject(l, (i >= 8) ? bit_pattern(mark) : sched[0].device_error(mark, 0));
      end else begin
        sched[sub].err_device_only = other;
        sched[sub].transient_err[l[39:6]] = (i >= 8) ? ERR_BIT : ERR_DEVICE;
      end
      for (int k = 0; k < 2; k++) begin
        bit [39:0] a = l + 40'(8 * (k + 1));
        if (variant % 2) ops.push_back(amo_op(OP_CAS, 3, a, ~128'(v.data >> (8 * int'(a[5:0]))), 128'(k)));
        else ops.push_back(amo_op(OP_ADD, 3, a, 128'(k + 5)));
      end
      foreach (ops[k]) amo_send(ops[k]);
      foreach (ops[k]) wait_amo(ops[k]);
      sched[sub].err_device_only = -1;
      foreach (ops[k]) begin
        if (ops[k].exp_poison != !on_mark)
          fail($sformatf("line %h: atomic predicted poisoned %0d with the error %s the marked nibble",
                         l, ops[k].exp_poison, on_mark ? "on" : "beside"));
      end
      wait_cycles(300);
      if (!on_mark) begin
        if (wr_count_of(l) != 0) fail($sformatf("line %h: a clean poisoned line was written to DRAM", l));
        model.transient_over(l[39:6]);

        // Second residency from DRAM, hot and dirty
        r = rd_line(l);
        axi_read(r);
        ops.delete();
        ops.push_back(amo_op(OP_ADD, 3, l + 40'd24, 128'd11));
        ops.push_back(amo_op(OP_XOR, 3, l + 40'd32, 128'h5a5a));
        foreach (ops[k]) amo_send(ops[k]);
        w = wr_bytes(l + 40'd48, 3, gen.rand_line());
        axi_write(w);
        wait_burst(r);
        foreach (ops[k]) wait_amo(ops[k]);
        wait_burst(w);
        if (ret_served_of(sub, sl) != 0) begin
          fail($sformatf("line %h: served by the cache after a poisoned residency", l));
          n_retained++;
        end else begin
          n_refused++;
        end
        if (sched_reads_of(sub, sl) != 2)
          fail($sformatf("line %h: %0d read commands, expected a second one from DRAM", l,
                         sched_reads_of(sub, sl)));
        wait_writes(l, 1);
        wait_cycles(300);
      end else if (variant == 2) begin
        wait_writes(l, 1);
      end else if (wr_count_of(l) != 0) begin
        fail($sformatf("line %h: written to DRAM after a marked correction and failed compares", l));
      end
      expect_clean_writes(l, "x8 mode under a nibble mark");

      // Reads after the write-back or the retain write, served by the cache
      r = rd_line(l);
      axi_read(r);
      wait_burst(r);
      if (ret_served_of(sub, sl) != 1)
        fail($sformatf("line %h: the read after the hot residency was not served by the cache", l));
      else n_retained++;
      r = rd_line(l);
      axi_read(r);
      amo_send(amo_op(OP_ADD, 3, l + 40'd56, 128'd1));
      wait_burst(r);
    end
  end
  set_marks(0, 0, 0, 0);
  finish_test();
  $display("retained lines in x8 mode under a nibble mark: %0d served after a hot residency, %0d poisoned residencies not retained",
           n_retained, n_refused);
endtask

// ============================================================================
// X8-4: single-beat errors on both nibbles of one x8 device
// ============================================================================

// Every pair of nonzero nibble values on each x8 device, in one beat of each
// half of a symbol, read by a lone read with demand scrub on. Such an error
// is never on one DQ, and a correction always names another device. The
// rules make the fill CORRECTED only where the codeword's S0 is a one-DQ
// value that points at a position, and those fills are counted apart. The
// counts per device are the stated miscorrection fractions of the 450
// faults of each device.
task automatic t_x8_two_nibble();
  int        stated[X8_DEVICES] = '{12, 22, 24, 22, 12};
  int        n = 0;
  int        n_ue = 0;
  int        n_ce = 0;
  int        n_x4_ce = 0;
  int        ce_of_device[X8_DEVICES];
  bit [39:0] ue_lines[$];
  bit [39:0] ce_lines[$];
  line_t     ce_data[$];
  set_ecc_x8(1);
  for (int dev8 = 0; dev8 < X8_DEVICES; dev8++) begin
    for (int low = 1; low < 16; low++) begin
      for (int high = 1; high < 16; high++) begin
        for (int half = 0; half < 2; half++) begin
          bit [39:0] l = fresh_line(n % 2);
          int        beat = 2 * $urandom_range(0, 7) + half;
          cw_t       pattern = beat_error(dev8, beat, {4'(high), 4'(low)});
          cw_t       bad = model.dram.read(l[39:6]) ^ pattern;
          int        st;
          int        device;
          line_t     data;
          sym_t      s0[8];
          sym_t      s1[8];
          syndromes(pattern, s0, s1);
          if (status_in_mode(l, bad, 0, device, data) == DEC_CORRECTED) n_x4_ce++;
          st = status_in_mode(l, bad, 1, device, data);
          if (st == DEC_CORRECTED) begin
            if (!single_dq(s0[beat/2]))
              fail($sformatf("x8 device %0d beat %0d value %h corrected with S0 %h, not a one-DQ value",
                             dev8, beat, {4'(high), 4'(low)}, s0[beat/2]));
            if (device == dev8)
              fail($sformatf("x8 device %0d beat %0d value %h corrected on its own device", dev8, beat,
                             {4'(high), 4'(low)}));
            n_ce++;
            ce_of_device[dev8]++;
            ce_lines.push_back(l);
            ce_data.push_back(data);
          end else if (st == DEC_UE) begin
            n_ue++;
            ue_lines.push_back(l);
          end else begin
            fail($sformatf("x8 device %0d beat %0d value %h decodes %0d", dev8, beat,
                           {4'(high), 4'(low)}, st));
          end
          inject(l, pattern);
          axi_read(rd_line(l));
          throttle();
          n++;
        end
      end
    end
  end
  finish_test();

  // UE lines are poisoned and not dirty, corrected ones are written back once
  // with the data of their correction
  foreach (ue_lines[i]) begin
    if (wr_count_of(ue_lines[i]) != 0)
      fail($sformatf("UE line %h written back %0d times", ue_lines[i], wr_count_of(ue_lines[i])));
  end
  foreach (ce_lines[i]) begin
    int    st;
    int    device;
    line_t data;
    if (wr_count_of(ce_lines[i]) != 1) begin
      fail($sformatf("corrected line %h written back %0d times", ce_lines[i], wr_count_of(ce_lines[i])));
      continue;
    end
    st = status_in_mode(ce_lines[i], wr_cmd_data_last[ce_lines[i][39:6]], 1, device, data);
    if (st != DEC_CLEAN || data != ce_data[i])
      fail($sformatf("corrected line %h written back decoding %0d with %s data", ce_lines[i], st,
                     (data == ce_data[i]) ? "its corrected" : "other"));
  end
  $display("single-beat errors on both nibbles of an x8 device: %0d fills, UE %0d, corrected on another device %0d (devices 0 to 4: %0d %0d %0d %0d %0d), corrected in x4 mode %0d",
           n, n_ue, n_ce, ce_of_device[0], ce_of_device[1], ce_of_device[2], ce_of_device[3],
           ce_of_device[4], n_x4_ce);
  foreach (stated[j]) begin
    if (ce_of_device[j] != stated[j])
      fail($sformatf("x8 device %0d: %0d of 450 single-beat errors corrected, %0d stated", j,
                     ce_of_device[j], stated[j]));
  end
endtask

// ============================================================================
// X8-5: mode writes at each cycle offset around corrected, UE and poisoned fills
// ============================================================================

// Each fill's read data return is placed with the scheduler model and the
// MODE write's access phase from 6 cycles before it to 6 after. The fill is
// decoded in the new mode when it returns after the access cycle, and its
// event counts when that mode is the one held in the event's cycle. The
// record, the counters and IRQ_STATUS are read after every fill.
task automatic t_x8_mode_offsets();
  string kinds[3] = '{"corrected", "UE", "poisoned"};
  int    delay;
  int    n = 0;
  int    n_counted = 0;
  int    n_uncounted = 0;
  int    lag_seen[int];
  int    missed = 0;
  set_fixed_latency(60, 40);
  apb_write(REG_IRQ_ENABLE, 32'h3);
  apb_write(REG_CE_THRESHOLD, 32'd1);
  x8_write_delay(delay);
  for (int kind = 0; kind < 3; kind++) begin
    for (int direction = 0; direction < 2; direction++) begin
      for (int offset = -6; offset <= 6; offset++) begin
        bit        old_mode = direction[0];
        bit        new_mode = !direction[0];
        int        sub = n % 2;
        int        k = n % 10;
        bit [39:0] l = fresh_line(sub);
        bit [33:0] idx = l[39:6];
        cw_t       pattern;
        int        st4;
        int        st8;
        int        dev4;
        int        dev8;
        line_t     d4;
        line_t     d8;
        longint    due;
        longint    access;
        longint    d;
        longint    e = -1;
        bit        watching = 1;
        bit        dec_x8;
        bit        counted;
        int        device;
        axi_burst  r;
        string     what;

        // Old mode, empty log, clear counters and status
        wait_idle();
        if (ecc_x8 != old_mode) x8_mode_write(old_mode, access);
        log_pop_all();
        apb_write(ce_count_addr(sub, k), 32'd0);
        apb_write(ce_count_addr(sub, k / 2), 32'd0);
        apb_write(sub ? REG_UE_COUNT1 : REG_UE_COUNT0, 32'd0);
        apb_write(REG_IRQ_STATUS, 32'h3);

        // One fill, the same outcome in both modes
        case (kind)
          0: pattern = one_dq_error(k, n % 8, n % 4, n);
          1: pattern = ue_pattern(k);
          default: begin
            seed_poisoned(l, data_pattern(n % 6));
            pattern = '0;
          end
        endcase
        st4 = status_in_mode(l, model.dram.read(idx) ^ pattern, 0, dev4, d4);
        st8 = status_in_mode(l, model.dram.read(idx) ^ pattern, 1, dev8, d8);
        if (st4 != st8 || d4 != d8 || st8 != ((kind == 0) ? DEC_CORRECTED : (kind == 1) ? DEC_UE : DEC_POISON))
          fail($sformatf("%s fill of line %h decodes %0d in x4 mode and %0d in x8 mode", kinds[kind], l,
                         st4, st8));
        if (kind == 0 && (dev4 != k || dev8 != k / 2))
          fail($sformatf("error on x4 device %0d decodes as device %0d and x8 device %0d", k, dev4, dev8));
        if (pattern != 0) inject(l, pattern);
        due = cycle + 100;
        sched[sub].due_at[idx] = due;
        r = rd_line(l);
        axi_read(r);

        // The write, and the cycle of the line's event
        fork
          begin
            while (cycle < due + 1 + offset - delay) @(cycle_done);
            x8_mode_write(new_mode, access);
            wait_burst(r);
            wait_cycles(12);
            watching = 0;
          end
          begin
            while (watching && e < 0) begin
              @(cycle_done);
              if (err_valid_seen[sub] && err_line_seen[sub] == idx[33:1]) e = cycle;
            end
          end
        join
        wait_idle();
        d = rd_data_cycle[idx];
        dec_x8 = (d > access) ? new_mode : old_mode;
        what = $sformatf("%s fill at offset %0d from %s to %s mode", kinds[kind], int'(access - d),
                         old_mode ? "x8" : "x4", new_mode ? "x8" : "x4");
        if (access - d != offset) begin
          $display("%s, aimed at offset %0d", what, offset);
          missed++;
        end

        // Record, counters and status
        case (kind)
          0: begin
            if (e < 0) begin
              fail($sformatf("%s: no error event", what));
            end else begin
              counted = (dec_x8 == ((e > access) ? new_mode : old_mode));
              device  = dec_x8 ? k / 2 : k;
              if (!lag_seen.exists(int'(e - d))) lag_seen[int'(e - d)] = 0;
              lag_seen[int'(e - d)]++;
              if (counted) n_counted++;
              else n_uncounted++;
              expect_reg(REG_LOG_STATUS, 32'd1, what);
              expect_record(idx, 0, dec_x8, device, what);
              expect_reg(ce_count_addr(sub, device), 32'(counted), what);
              if (k != k / 2) expect_reg(ce_count_addr(sub, dec_x8 ? k : k / 2), 32'd0, what);
              expect_reg(REG_IRQ_STATUS, 32'(counted), what);
            end
          end
          1: begin
            if (e < 0) fail($sformatf("%s: no error event", what));
            expect_reg(REG_LOG_STATUS, 32'd1, what);
            expect_record(idx, 1, dec_x8, 0, what);
            expect_reg(sub ? REG_UE_COUNT1 : REG_UE_COUNT0, 32'd1, what);
            expect_reg(ce_count_addr(sub, k), 32'd0, what);
            expect_reg(ce_count_addr(sub, k / 2), 32'd0, what);
            expect_reg(REG_IRQ_STATUS, 32'h2, what);
          end
          default: begin
            if (e >= 0) fail($sformatf("%s: an error event for a POISON fill", what));
            expect_reg(REG_LOG_STATUS, 32'd0, what);
            expect_reg(sub ? REG_UE_COUNT1 : REG_UE_COUNT0, 32'd0, what);
            expect_reg(REG_IRQ_STATUS, 32'd0, what);
          end
        endcase
        expect_reg(REG_MODE, {28'd0, new_mode, mode_demand_scrub, mode_ue_error, mode_strict}, what);
        if (kind == 2 && !r.exp_poison[0]) fail($sformatf("%s: read predicted not poisoned", what));
        n++;
      end
    end
  end
  set_ecc_x8(0);
  apb_write(REG_IRQ_ENABLE, 32'h0);
  foreach (lag_seen[lag])
    $display("corrected fills whose event came %0d cycles after the read data return: %0d", lag,
             lag_seen[lag]);
  $display("mode writes around fills: %0d fills, corrected events counted %0d, logged and not counted %0d",
           n, n_counted, n_uncounted);
  if (n_uncounted == 0) fail("no corrected event fell between its decode and a mode change");
  if (missed > 0) fail($sformatf("%0d mode writes missed the offset they were aimed at", missed));
  finish_test();
endtask

// ============================================================================
// A poisoned line written in one mode and read in the other
// ============================================================================

task automatic t_x8_poison_cross();
  int n = 0;
  for (int direction = 0; direction < 2; direction++) begin
    bit        write_mode = direction[0];
    bit [39:0] lines[$];
    cw_t       written[$];
    wait_idle();
    set_ecc_x8(write_mode);

    // UE lines merged with a partial write and written back poisoned
    for (int i = 0; i < 8; i++) begin
      bit [39:0] l = fresh_line(i % 2);
      int        device;
      line_t     data;
      seed_error(l[39:6], ue_pattern(i + 2 * direction));
      if (status_in_mode(l, model.dram.read(l[39:6]), write_mode, device, data) != DEC_UE)
        fail($sformatf("seeded line %h does not decode as UE", l));
      axi_write(wr_bytes(l + 40'(4 * i), 2, gen.rand_line()));
      if (i % 2) amo_send(amo_op(OP_ADD, 2, l + 40'd48, 128'd1));
      lines.push_back(l);
    end
    wait_idle();
    foreach (lines[i]) begin
      int    st4;
      int    st8;
      int    device;
      line_t d4;
      line_t d8;
      wait_writes(lines[i], 1);
      written.push_back(wr_cmd_data_last[lines[i][39:6]]);
      st4 = status_in_mode(lines[i], written[i], 0, device, d4);
      st8 = status_in_mode(lines[i], written[i], 1, device, d8);
      if (st4 != DEC_POISON || st8 != DEC_POISON || d4 != d8)
        fail($sformatf("line %h written in %s mode decodes %0d in x4 and %0d in x8 mode", lines[i],
                       write_mode ? "x8" : "x4", st4, st8));
    end

    // Read in the other mode, clean and with a one-DQ error on top
    drain(wb_delay_now);
    set_ecc_x8(!write_mode);
    foreach (lines[i]) begin
      axi_burst r = rd_line(lines[i]);
      if (i % 4 == 3) begin
        int    device;
        line_t data;
        cw_t   pattern = random_dq_error($urandom_range(0, 9));
        int    st = status_in_mode(lines[i], written[i] ^ pattern, !write_mode, device, data);
        if (st != DEC_POISON && st != DEC_UE)
          fail($sformatf("poisoned line %h with a one-DQ error decodes %0d", lines[i], st));
        inject(lines[i], pattern);
      end
      axi_read(r);
      if (i % 2 == 0) amo_send(amo_op(OP_SWAP, 3, lines[i] + 40'd8, 128'd7));
      wait_burst(r);
      if (!r.exp_poison[0]) fail($sformatf("line %h read in the other mode predicted not poisoned", lines[i]));
      n++;
    end
    wait_idle();
    forget_corrupt();
  end
  set_ecc_x8(0);
  $display("poisoned lines read in the other mode: %0d", n);
  finish_test();
endtask

// ============================================================================
// Marks, counters, records and the interrupt in x8 mode
// ============================================================================

task automatic t_x8_log_devices();
  int count[2][10];
  int n_ue[2] = '{0, 0};
  set_fixed_latency(40, 40);
  set_ecc_x8(1);
  apb_write(REG_IRQ_ENABLE, 32'h1);
  apb_write(REG_CE_THRESHOLD, 32'd2);
  foreach (count[s, d]) count[s][d] = 0;

  // A corrected error on every nibble: one DQ in one codeword, one DQ in
  // every codeword, or random symbols in several
  for (int sub = 0; sub < 2; sub++) begin
    for (int k = 0; k < 10; k++) begin
      bit [39:0] l;
      cw_t       pattern;
      int        device;
      line_t     data;
      axi_burst  r;
      int        tries = 0;
      do begin
        l = fresh_line(sub);
        case (k % 3)
          0: pattern = random_dq_error(k);
          1: pattern = stuck_pattern(model.dram.read(l[39:6]), k, 4'(1 << $urandom_range(0, 3)), $urandom_range(0, 1));
          default: pattern = sched[0].device_error(k, 0);
        endcase
        tries++;
      end while (status_in_mode(l, model.dram.read(l[39:6]) ^ pattern, 1, device, data) != DEC_CORRECTED &&
                 tries < 32);
      if (device != k / 2) fail($sformatf("error on x4 device %0d decodes as x8 device %0d", k, device));
      inject(l, pattern);
      r = rd_line(l);
      axi_read(r);
      wait_burst(r);
      wait_cycles(8);
      count[sub][k/2]++;
      expect_record(l[39:6], 0, 1, k / 2, $sformatf("corrected error on x4 device %0d", k));
      expect_reg(REG_IRQ_STATUS, 32'(count[sub][k/2] >= 2), $sformatf("x8 device %0d at count %0d",
                                                                         k / 2, count[sub][k/2]));
      if (irq_seen != (count[sub][k/2] >= 2))
        fail($sformatf("irq %b with x8 device %0d at count %0d", irq_seen, k / 2, count[sub][k/2]));
      apb_write(REG_IRQ_STATUS, 32'h1);
    end
  end
  for (int sub = 0; sub < 2; sub++)
    for (int d = 0; d < 10; d++)
      expect_reg(ce_count_addr(sub, d), 32'(count[sub][d]), $sformatf("subchannel %0d device %0d", sub, d));

  // Under a nibble mark: its own errors corrected without an event, every
  // other nibble UE, the other nibble of its device included
  set_marks(1, 5, 1, 2);
  for (int sub = 0; sub < 2; sub++) begin
    int mark = sub ? 2 : 5;
    for (int i = 0; i < 4; i++) begin
      bit [39:0] l = fresh_line(sub);
      cw_t       pattern;
      int        device;
      line_t     data;
      int        st;
      axi_burst  r;
      case (i)
        0: pattern = sched[0].device_error(mark, 0);
        1: pattern = random_dq_error(mark ^ 1);
        2: pattern = beat_error(mark / 2, $urandom_range(0, 15), {4'($urandom_range(1, 15)), 4'($urandom_range(1, 15))});
        default: pattern = random_dq_error((mark + 4) % 10);
      endcase
      st = status_in_mode(l, model.dram.read(l[39:6]) ^ pattern, 1, device, data);
      if ((i == 0) != (st == DEC_CORRECTED) || (i != 0 && st != DEC_UE))
        fail($sformatf("case %0d under mark %0d decodes %0d", i, mark, st));
      inject(l, pattern);
      r = rd_line(l);
      axi_read(r);
      wait_burst(r);
      wait_cycles(8);
      if (st == DEC_UE) begin
        n_ue[sub]++;
        expect_record(l[39:6], 1, 1, 0, $sformatf("case %0d under mark %0d", i, mark));
      end else if (st == DEC_CORRECTED) begin
        expect_reg(REG_LOG_STATUS, 32'd0, "correction of the marked nibble");
      end
    end
    expect_reg(sub ? REG_UE_COUNT1 : REG_UE_COUNT0, 32'(n_ue[sub]), "UE under a mark");
  end
  forget_corrupt();
  set_marks(0, 0, 0, 0);

  // Two DQs of one nibble in one codeword: corrected in x4 mode, UE in x8
  for (int sub = 0; sub < 2; sub++) begin
    bit [39:0] l = fresh_line(sub);
    cw_t       pattern = symbol_pattern(7, 3, 8'h03);
    int        device;
    line_t     data;
    axi_burst  r;
    if (status_in_mode(l, model.dram.read(l[39:6]) ^ pattern, 0, device, data) != DEC_CORRECTED ||
        status_in_mode(l, model.dram.read(l[39:6]) ^ pattern, 1, device, data) != DEC_UE)
      fail("two DQs of one nibble in one codeword do not decode corrected in x4 mode and UE in x8");
    inject(l, pattern);
    r = rd_line(l);
    axi_read(r);
    wait_burst(r);
    wait_cycles(8);
    n_ue[sub]++;
    expect_record(l[39:6], 1, 1, 0, "two DQs of one nibble in x8 mode");
    expect_reg(sub ? REG_UE_COUNT1 : REG_UE_COUNT0, 32'(n_ue[sub]), "UE of two DQs");
  end

  // Nothing counted on devices 5 to 9
  for (int sub = 0; sub < 2; sub++)
    for (int d = 0; d < 10; d++)
      expect_reg(ce_count_addr(sub, d), 32'(count[sub][d]), $sformatf("subchannel %0d device %0d", sub, d));
  forget_corrupt();
  set_ecc_x8(0);
  apb_write(REG_IRQ_ENABLE, 32'h0);
  $display("x8 log: %0d events, %0d reads checked", n_log_events, mon_reads_checked);
  finish_test();
endtask

// ============================================================================
// Reset with x8 mode set, then a fill right after it
// ============================================================================

// The fill's error is two DQs of one nibble in one codeword, CORRECTED on its
// x4 device in x4 mode and UE in x8 mode, so its record shows which mode the
// fill was decoded under after MODE returned to its reset value.
task automatic t_x8_reset_first();
  int devices[4] = '{3, 6, 7, 9};
  for (int round = 0; round < 4; round++) begin
    int        sub = round % 2;
    int        k = devices[round];
    bit [39:0] l = fresh_line(sub);
    cw_t       pattern = symbol_pattern(k, 2 * round + 1, 8'h30);
    int        device;
    line_t     data;
    axi_burst  r;
    longint    released = -1;
    if (status_in_mode(l, model.dram.read(l[39:6]) ^ pattern, 0, device, data) != DEC_CORRECTED ||
        device != k || status_in_mode(l, model.dram.read(l[39:6]) ^ pattern, 1, device, data) != DEC_UE)
      fail($sformatf("error on x4 device %0d is not corrected in x4 mode and UE in x8 mode", k));
    set_ecc_x8(1);
    wait_cycles($urandom_range(2, 40));

    // The read is presented in the first cycle after reset
    inject(l, pattern);
    r = rd_line(l);
    axi_read(r);
    apb_first_write = 0;
    apb_first_addr  = REG_MODE;
    apb_first_done  = 0;
    apb_first_armed = 1;
    fork
      apply_reset(round + 1);
      begin
        while (rst_n) @(cycle_done);
        while (!rst_n) @(cycle_done);
        released = cycle;
      end
    join
    while (!apb_first_done) @(cycle_done);
    if (apb_first_rdata != 32'h4)
      fail($sformatf("MODE reads %h in the first access after reset", apb_first_rdata));
    if (ecc_x8) fail("the testbench still holds ECC_X8 set after reset");
    wait_burst(r);
    wait_cycles(8);
    if (r.t_addr != released + 1)
      fail($sformatf("read of line %h taken in cycle %0d after reset, expected cycle 1", l,
                     r.t_addr - released));
    if (r.exp_poison[0]) fail($sformatf("line %h after reset predicted poisoned", l));
    expect_reg(REG_LOG_STATUS, 32'd1, "fill after reset");
    expect_record(l[39:6], 0, 0, k, "fill after reset");
    expect_reg(ce_count_addr(sub, k), 32'd1, "fill after reset");
    expect_reg(ce_count_addr(sub, k / 2), 32'd0, "fill after reset");
    expect_reg(sub ? REG_UE_COUNT1 : REG_UE_COUNT0, 32'd0, "fill after reset");
    wait_idle();
  end
  $display("fills in x4 mode after a reset with x8 mode set: 4, resets %0d", resets_done);
  finish_test();
  if (resets_done < 5) fail($sformatf("only %0d resets were applied", resets_done));
endtask

// ============================================================================
// Decoder latency in x8 mode
// ============================================================================

// The lone read of meas_decoder in each mode, from the read data return to
// RVALID, for each fill outcome
task automatic t_x8_meas_decoder();
  string names[4] = '{"CLEAN", "CORRECTED", "UE", "POISON"};
  int    lat[2][4];
  int    most = 0;
  int    least = 1 << 30;
  set_fixed_latency(120, 60);
  set_backpressure(100);
  for (int x8 = 0; x8 < 2; x8++) begin
    set_ecc_x8(x8[0]);
    for (int k = 0; k < 4; k++) begin
      bit [39:0] l = fresh_line(k % 2);
      cw_t       pattern = '0;
      int        device;
      line_t     data;
      axi_burst  r;
      case (k)
        1: pattern = random_dq_error($urandom_range(0, 9));
        2: pattern = ue_pattern($urandom_range(0, 9));
        3: seed_poisoned(l, gen.rand_line());
        default: ;
      endcase
      if (status_in_mode(l, model.dram.read(l[39:6]) ^ pattern, x8[0], device, data) != k)
        fail($sformatf("%s fill does not decode as such in %s mode", names[k], x8 ? "x8" : "x4"));
      if (pattern != 0) inject(l, pattern);
      r = rd_line(l);
      axi_read(r);
      wait_burst(r);
      lat[x8][k] = int'(r.t_done - rd_data_cycle[l[39:6]]);
      if (lat[x8][k] > most) most = lat[x8][k];
      if (lat[x8][k] < least) least = lat[x8][k];
      $display("MEASURED lone read in %s mode, read data return to RVALID, %s fill: %0d cycles",
               x8 ? "x8" : "x4", names[k], lat[x8][k]);
      wait_cycles(50);
    end
  end
  set_ecc_x8(0);
  measured("lone-read latency in both modes, largest minus smallest of the eight", real'(most - least),
           "cycles", "= 0", most == least);
  finish_test();
endtask
