// ============================================================================
// tb_tests_vec.svh : tests of the vector reduce atomics
// ============================================================================

// ============================================================================
// Helpers
// ============================================================================

function automatic amo_exp vec_op(bit [3:0] op, bit [39:0] addr, line_t operand,
                                  bit [2:0] size = SIZE_LINE);
  return gen.vector_directed(op, addr, operand, size);
endfunction

function automatic amo_exp vec_rand(bit [3:0] op, bit [39:0] addr);
  return gen.vector_directed(op, addr, gen.vector_value(op == OP_VFADDBF16));
endfunction

// Every lane 1.0, or -0.0, in the format of the op
function automatic line_t vec_splat(bit [3:0] op, bit [31:0] lane32, bit [15:0] lane16);
  line_t d;
  if (op == OP_VFADDBF16) for (int i = 0; i < 32; i++) d[16*i+:16] = lane16;
  else for (int i = 0; i < 16; i++) d[32*i+:32] = lane32;
  return d;
endfunction

function automatic line_t vec_one(bit [3:0] op);
  return vec_splat(op, 32'h3f80_0000, 16'h3f80);
endfunction

function automatic bit [3:0] vec_pick();
  return $urandom_range(0, 1) ? OP_VFADDBF16 : OP_VFADD32;
endfunction

// Vector ops in the mix of the random tests, unless +PCT_VEC says otherwise
function automatic void vec_mix(int dflt);
  gen.pct_vec = dflt;
  void'($value$plusargs("PCT_VEC=%d", gen.pct_vec));
endfunction

// Requests of one pipeline's atomic source shown before e and not yet
// accepted when e was shown
function automatic int vec_ahead(amo_exp all[$], amo_exp e);
  int n = 0;
  foreach (all[i]) begin
    if (all[i] == e) break;
    if (all[i].legal && all[i].pipe == e.pipe && all[i].t_acc >= e.t_shown) n++;
  end
  return n;
endfunction

// ============================================================================
// Reference model
// ============================================================================

// The lane adder of the model against vectors made by SoftFloat, against the
// host's binary32 add, and against values worked out by hand. A bfloat16 sum
// is checked as the binary32 sum of the widened lanes rounded once more to
// bfloat16. Rounding twice gives the correctly rounded sum here, because
// binary32 carries more than twice the bfloat16 precision plus two bits.
function automatic bit [15:0] vec_bf16_of(bit [31:0] x);
  bit [31:0] r;
  if (x[30:23] == 8'hff && x[22:0] != 0) return QNAN_BF16;
  r = x + 32'h7fff + 32'(x[16]);
  return r[31:16];
endfunction

function automatic bit [31:0] vec_lane_random(bit bf16);
  bit [31:0] v = $urandom();
  case ($urandom_range(0, 5))
    0: v = gen.lane_value(bf16);
    1: v[30:23] = 8'($urandom_range(0, 2));
    2: v[30:23] = 8'($urandom_range(250, 254));
    3: v[30:23] = 8'($urandom_range(120, 134));
    default: ;
  endcase
  return bf16 ? {16'd0, v[31:16]} : v;
endfunction

task automatic t_model_vec();
  int        fd;
  string     s;
  int        n_file = 0;
  int        n_host = 0;
  int        n_hand = 0;
  bit [31:0] a32[$];
  bit [31:0] b32[$];
  bit [31:0] r32[$];
  bit [15:0] a16[$];
  bit [15:0] b16[$];
  bit [15:0] r16[$];

  // SoftFloat vectors of binary32
  fd = $fopen("dv/tests/cases/fp_add_vectors.hex", "r");
  if (fd == 0) fail("fp_add_vectors.hex not found");
  else begin
    while ($fgets(s, fd)) begin
      int        chain;
      int        dbl;
      bit [63:0] a;
      bit [63:0] b;
      bit [63:0] r;
      if (s.len() < 10 || s.substr(0, 1) == "//") continue;
      if ($sscanf(s, "%h %h %h %h %h", chain, dbl, a, b, r) != 5) begin
        fail($sformatf("unparsed FP vector: %s", s));
        continue;
      end
      if (dbl) continue;
      n_file++;
      if (lane_add(a[31:0], b[31:0], 0) != r[31:0])
        fail($sformatf("binary32 lane %h + %h = %h, vector %h", a[31:0], b[31:0],
                       lane_add(a[31:0], b[31:0], 0), r[31:0]));
    end
    $fclose(fd);
  end

  // Host adds of random lanes
  for (int i = 0; i < 40000; i++) begin
    bit        bf16 = i[0];
    bit [31:0] a = vec_lane_random(bf16);
    bit [31:0] b = vec_lane_random(bf16);
    bit [31:0] want;
    if ($urandom_range(0, 3) == 0) b = a ^ (bf16 ? 32'h8000 : 32'h8000_0000);
    if ($urandom_range(0, 7) == 0) b = a + 32'($urandom_range(0, 3));
    if (bf16) want = 32'(vec_bf16_of(snd_fp_add32({a[15:0], 16'd0}, {b[15:0], 16'd0})));
    else want = snd_fp_add32(a, b);
    n_host++;
    if (lane_add(a, b, bf16) != want)
      fail($sformatf("%s lane %h + %h = %h, host gives %h", bf16 ? "bfloat16" : "binary32", a, b,
                     lane_add(a, b, bf16), want));
  end

  // By hand: zeros, -0.0 over NaNs and integers, ties, overflow, subnormals
  a32 = '{32'h8000_0000, 32'h8000_0000, 32'h0000_0000, 32'h7fc1_2345, 32'h7f80_0001,
          32'hffc0_0000, 32'hffff_ffff, 32'h1234_5678, 32'h3f80_0000, 32'h3f80_0000,
          32'h7f7f_ffff, 32'h0000_0001, 32'h807f_ffff, 32'h4b00_0001};
  b32 = '{32'h8000_0000, 32'h0000_0000, 32'h8000_0000, 32'h8000_0000, 32'h8000_0000,
          32'h8000_0000, 32'h8000_0000, 32'h8000_0000, 32'h3380_0000, 32'h3380_0001,
          32'h7380_0000, 32'h807f_ffff, 32'h0000_0001, 32'h3f00_0000};
  r32 = '{32'h8000_0000, 32'h0000_0000, 32'h0000_0000, QNAN_FP32, QNAN_FP32, QNAN_FP32,
          QNAN_FP32, 32'h1234_5678, 32'h3f80_0000, 32'h3f80_0001, 32'h7f80_0000,
          32'h807f_fffe, 32'h807f_fffe, 32'h4b00_0002};
  a16 = '{16'h8000, 16'h0000, 16'h7fc1, 16'h7f81, 16'hffc0, 16'hffff, 16'h1234, 16'h3f80,
          16'h3f80, 16'h7f7f, 16'h0001, 16'h807f, 16'h0040, 16'h4300};
  b16 = '{16'h8000, 16'h8000, 16'h8000, 16'h8000, 16'h8000, 16'h8000, 16'h8000, 16'h3b80,
          16'h3bc0, 16'h7b80, 16'h0001, 16'h0001, 16'h0040, 16'h3f00};
  r16 = '{16'h8000, 16'h0000, QNAN_BF16, QNAN_BF16, QNAN_BF16, QNAN_BF16, 16'h1234, 16'h3f80,
          16'h3f81, 16'h7f80, 16'h0002, 16'h807e, 16'h0080, 16'h4300};
  foreach (a32[i]) begin
    n_hand++;
    if (lane_add(a32[i], b32[i], 0) != r32[i])
      fail($sformatf("binary32 lane %h + %h = %h, by hand %h", a32[i], b32[i],
                     lane_add(a32[i], b32[i], 0), r32[i]));
  end
  foreach (a16[i]) begin
    n_hand++;
    if (16'(lane_add(32'(a16[i]), 32'(b16[i]), 1)) != r16[i])
      fail($sformatf("bfloat16 lane %h + %h = %h, by hand %h", a16[i], b16[i],
                     16'(lane_add(32'(a16[i]), 32'(b16[i]), 1)), r16[i]));
  end

  // Legal pairs of op, size and offset
  for (int op = 0; op < 16; op++) begin
    for (int size = 0; size < 8; size++) begin
      bit want = (op == 11 || op == 12) ? (size == 6) : (size != 6 && amo_legal(4'(op), 3'(size), 0));
      if (amo_legal(4'(op), 3'(size), 40'h40) != want)
        fail($sformatf("op %0d size %0d legal %0d, expected %0d", op, size,
                       amo_legal(4'(op), 3'(size), 40'h40), want));
    end
  end
  for (int off = 1; off < 64; off++)
    if (amo_legal(OP_VFADD32, SIZE_LINE, 40'(off)) || amo_legal(OP_VFADDBF16, SIZE_LINE, 40'(off)))
      fail($sformatf("vector op legal at offset %0d", off));

  $display("checked %0d SoftFloat binary32 vectors, %0d host sums and %0d hand values", n_file,
           n_host, n_hand);
  if (n_file == 0) fail("no SoftFloat vector was checked");
  finish_test();
endtask

// ============================================================================
// Function
// ============================================================================

// Each op on fresh lines of both pipelines, on a fill and on a buffered line,
// with reads of the result
task automatic t_vec_smoke();
  for (int i = 0; i < 8; i++) begin
    bit [39:0] l = fresh_line(i % 2);
    bit [3:0]  op = (i / 2 % 2) ? OP_VFADDBF16 : OP_VFADD32;
    amo_exp    e1 = vec_rand(op, l);
    amo_exp    e2 = vec_op(op, l, vec_one(op));
    axi_burst  r;
    if (i >= 4) axi_write(wr_full(l, gen.vector_value(op == OP_VFADDBF16)));
    amo_send(e1);
    wait_amo(e1);
    amo_send(e2);
    wait_amo(e2);
    r = rd_line(l);
    axi_read(r);
    wait_burst(r);
  end
  finish_test();
endtask

// Every illegal use of the new op codes and of size 6, all answered DECERR
task automatic t_vec_decerr();
  amo_exp    bad[$];
  bit [39:0] l = fresh_line(0);
  int        offsets[8] = '{1, 2, 4, 8, 16, 32, 48, 63};
  for (int op = 11; op <= 12; op++) begin
    for (int size = 0; size <= 7; size++) begin
      if (size == 6) continue;
      bad.push_back(vec_op(4'(op), fresh_line(size % 2), vec_one(4'(op)), 3'(size)));
    end
    foreach (offsets[k]) bad.push_back(vec_op(4'(op), l + 40'(offsets[k]), vec_one(4'(op))));
  end
  for (int op = 0; op <= 15; op++) begin
    if (op == 11 || op == 12) continue;
    bad.push_back(vec_op(4'(op), fresh_line(op % 2), vec_one(OP_VFADD32)));
  end
  foreach (bad[i]) amo_send(bad[i]);
  foreach (bad[i]) wait_amo(bad[i]);
  foreach (bad[i])
    if (bad[i].legal) fail($sformatf("op %0d size %0d addr %h taken as legal", bad[i].op, bad[i].size,
                                     bad[i].addr));
  if (model.n_acc[KIND_AMO] != 0)
    fail($sformatf("%0d illegal atomics reached a tracker", model.n_acc[KIND_AMO]));

  // The line is untouched
  begin
    axi_burst r = rd_line(l);
    axi_read(r);
    wait_burst(r);
  end
  $display("%0d illegal vector requests answered", bad.size());
  finish_test();
endtask

// A vector op on a poisoned line is not performed and leaves the line clean.
// One on a corrected fill is performed like any atomic.
task automatic t_vec_poison(bit ue_error);
  bit [39:0] poisoned[$];
  bit [39:0] corrected[$];
  set_mode(0, ue_error);
  set_wb_delay(16);
  for (int i = 0; i < 8; i++) begin
    bit [39:0] l = fresh_line(i % 2);
    bit [3:0]  op = (i % 4 < 2) ? OP_VFADD32 : OP_VFADDBF16;
    amo_exp    e1 = vec_rand(op, l);
    amo_exp    e2 = vec_rand(op, l);
    axi_burst  r;
    sched[i%2].force_err[l[39:6]] = ERR_TWO_DEVICES;
    poisoned.push_back(l);

    // On the fill, then on the buffered line, then a read of the old data
    amo_send(e1);
    wait_amo(e1);
    amo_send(e2);
    r = rd_line(l);
    axi_read(r);
    wait_amo(e2);
    wait_burst(r);
    if (!e1.exp_poison || !e2.exp_poison) fail($sformatf("line %h was expected to be poisoned", l));
  end
  for (int i = 0; i < 4; i++) begin
    bit [39:0] l = fresh_line(i % 2);
    amo_exp    e = vec_rand(i < 2 ? OP_VFADD32 : OP_VFADDBF16, l);
    sched[i%2].force_err[l[39:6]] = ERR_DEVICE;
    corrected.push_back(l);
    amo_send(e);
    wait_amo(e);
  end
  finish_test();

  // No write-back comes from a vector op on a poisoned line, and each
  // corrected line is written once with the sum
  foreach (poisoned[i]) begin
    bit [33:0] idx = poisoned[i][39:6];
    if (wr_cmd_count.exists(idx))
      fail($sformatf("poisoned line %h written back %0d times after vector ops", poisoned[i],
                     wr_cmd_count[idx]));
    if (!model.dram.value(idx).poison) fail($sformatf("line %h lost its poison", poisoned[i]));
  end
  foreach (corrected[i]) begin
    bit [33:0] idx = corrected[i][39:6];
    int        got = wr_cmd_count.exists(idx) ? wr_cmd_count[idx] : 0;
    if (got != 1) fail($sformatf("corrected line %h written back %0d times, expected once", corrected[i], got));
  end
  set_mode(0, 0);
endtask

// A full write behind queued vector ops and partial writes. The partial
// writes after the last vector op are cancelled, the ones before it are not.
task automatic t_vec_fwrite_cancel();
  foreach (sched[s]) begin
    sched[s].rd_lat_min = 250;
    sched[s].rd_lat_max = 250;
  end
  for (int i = 0; i < 8; i++) begin
    bit [39:0] l = fresh_line(i % 2);
    bit [3:0]  op = (i % 2) ? OP_VFADDBF16 : OP_VFADD32;
    axi_burst  r;
    if (i == 4) set_mode(1, 0);
    axi_write(wr_bytes(l + 40'd8, 3, gen.rand_line()));
    amo_send(vec_rand(op, l));
    axi_write(wr_bytes(l + 40'd16, 3, gen.rand_line()));
    axi_write(wr_bytes(l + 40'd48, 4, gen.rand_line()));
    if (i % 4 == 3) amo_send(vec_rand(op, l));
    axi_write(wr_bytes(l + 40'd20, 2, gen.rand_line()));
    axi_write(wr_full(l, gen.rand_line()));
    amo_send(vec_op(op, l, vec_one(op)));
    r = rd_line(l);
    axi_read(r);
    wait_burst(r);
  end
  set_mode(0, 0);
  finish_test();
endtask

// Vector and scalar ops on one line and on overlapping words, queued on a
// fill and then on the buffered line. An FP add of a lane is followed at once
// by a vector op, so the vector op meets the add in flight.
task automatic t_vec_scalar_mix(bit strict);
  set_mode(strict, 0);
  for (int i = 0; i < 12; i++) begin
    bit [39:0] l = fresh_line(i % 2);
    amo_exp    last;
    axi_burst  r;
    for (int pass = 0; pass < 2; pass++) begin
      for (int k = 0; k < 10; k++) begin
        amo_exp    e;
        bit [5:0]  lane = 6'(4 * $urandom_range(0, 15));
        bit [63:0] fp32 = gen.fp_value(0);
        case ($urandom_range(0, 7))
          0: e = amo_op(OP_FADD, 2, l + 40'(lane), {96'd0, fp32[31:0]});
          1: e = amo_op(OP_FADD, 3, l + 40'(lane & 6'h38), {64'd0, gen.fp_value(1)});
          2: e = amo_op(OP_ADD, 3, l + 40'(lane & 6'h38), {$urandom(), $urandom(), $urandom(), $urandom()});
          3: e = amo_op(OP_SWAP, 4, l + 40'(lane & 6'h30), {$urandom(), $urandom(), $urandom(), $urandom()});
          4: begin
            lval_t v = model.get(l[39:6]).current();
            e = amo_op(OP_CAS, 2, l + 40'(lane), 128'(v.data >> (8 * int'(lane))), 128'($urandom()));
          end
          5: e = vec_rand(OP_VFADD32, l);
          6: e = vec_rand(OP_VFADDBF16, l);
          default: e = amo_op(OP_XOR, 2, l + 40'(lane), 128'($urandom()));
        endcase
        amo_send(e);
        last = e;
        if (k == 4) begin
          amo_send(amo_op(OP_FADD, 2, l + 40'(lane), 128'h3f80_0000));
          amo_send(vec_op(OP_VFADD32, l, vec_one(OP_VFADD32)));
        end
      end
      wait_amo(last);
    end
    r = rd_line(l);
    axi_read(r);
    wait_burst(r);
  end
  set_mode(0, 0);
  finish_test();
endtask

// A hot accumulator with the retained line cache on, written back between
// bursts so that later bursts start on reads the cache serves
task automatic t_vec_hot_retain();
  bit [39:0] hot[4];
  int        served = 0;
  retain_setup(1, 2);
  set_wb_delay(0);
  foreach (hot[i]) hot[i] = fresh_line(i % 2);
  for (int round = 0; round < 12; round++) begin
    amo_exp last[4];
    foreach (hot[i]) begin
      for (int k = 0; k < 6; k++) begin
        amo_exp e = (k == 3) ? amo_op(OP_FADD, 2, hot[i] + 40'(4 * k), 128'h3f80_0000) :
            vec_op(i % 2 ? OP_VFADDBF16 : OP_VFADD32, hot[i], vec_one(i % 2 ? OP_VFADDBF16 : OP_VFADD32));
        amo_send(e);
        last[i] = e;
      end
    end
    foreach (last[i]) wait_amo(last[i]);
    wait_cycles(300);
  end
  foreach (hot[i]) served += ret_served_of(i % 2, hot[i][39:7]);
  $display("MEASURED hot accumulators: %0d of %0d residencies started by a served read", served,
           4 * 12);
  if (served == 0) fail("no read of a hot accumulator was served by the retained line cache");
  finish_test();
endtask

// A patrol scrub meets 40 queued vector ops on one line, on a corrected, a
// clean and an uncorrectable fill
task automatic t_vec_patrol();
  set_mode(0, 0, 0);
  set_wb_delay(16);
  for (int round = 0; round < 6; round++) begin
    bit [39:0] l = fresh_line(round % 2);
    bit [33:0] idx = l[39:6];
    int        variant = round % 3;
    amo_exp    ops[$];
    set_fixed_latency(250, 60);
    if (variant == 0) inject(l, sched[0].device_error($urandom_range(0, 9), 0));
    if (variant == 2) sched[round%2].force_err[idx] = ERR_TWO_DEVICES;
    set_patrol(idx, idx, 1);
    for (int k = 0; k < 40; k++) begin
      amo_exp e = vec_rand(k % 2 ? OP_VFADDBF16 : OP_VFADD32, l);
      amo_send(e);
      ops.push_back(e);
      if (k == 18) begin
        while (amo_q.size() > 0) @(cycle_done);
        patrol_enable(1);
        patrol_enable(0);
      end
    end
    foreach (ops[k]) wait_amo(ops[k]);
    wait_idle();
    drain(wb_delay_now);
    if (!scrub_accepted.exists(idx)) fail($sformatf("round %0d: no scrub of line %h accepted", round, l));
    begin
      int want = (variant == 2) ? 0 : 1;
      int got = wr_cmd_count.exists(idx) ? wr_cmd_count[idx] : 0;
      if (got != want) fail($sformatf("round %0d: line %h written back %0d times, expected %0d", round, l, got, want));
      if (rd_cmd_count[idx] != 1) fail($sformatf("round %0d: line %h read %0d times", round, l, rd_cmd_count[idx]));
    end
  end
  set_mode(0, 0, 1);
  set_wb_delay(64);
  finish_test();
endtask

// Reset with vector ops queued on fills and in the adder on buffered lines,
// then a vector op presented in the first cycle after reset
task automatic t_vec_reset();
  for (int round = 0; round < 6; round++) begin
    bit [39:0] hot = fresh_line(round % 2);
    amo_exp    e = vec_rand(OP_VFADD32, hot);
    amo_exp    first;
    set_fixed_latency(200, 60);
    amo_send(e);
    wait_amo(e);
    for (int k = 0; k < 24; k++) amo_send(vec_rand(vec_pick(), fresh_line(k % 2)));
    for (int k = 0; k < 16; k++) amo_send(vec_rand(vec_pick(), hot));
    while (!amo_idle()) @(cycle_done);
    wait_cycles(2 * round);

    // Queued ahead of the reset, so shown in the first cycle after it
    first = vec_rand(vec_pick(), hot);
    amo_send(first);
    apply_reset(1 + round % 3);
    set_fixed_latency(200, 60);
    wait_amo(first);
    if (first.t_acc == 0) fail("the vector op shown at reset was not accepted");
    wait_idle();
  end
  finish_test();
endtask

// Vector ops in flight with the response channel held and then throttled
task automatic t_vec_backpressure();
  line_pool p = mixed_pool(4, 24);
  amo_exp   held[$];
  set_fixed_latency(120, 60);
  rsp_ready_pct = 0;
  for (int i = 0; i < 48; i++) begin
    amo_exp e = vec_rand(vec_pick(), p.pick());
    held.push_back(e);
    amo_send(e);
  end
  wait_cycles(600);
  rsp_ready_pct = 100;
  foreach (held[i]) wait_amo(held[i]);
  foreach (sched[s]) begin
    sched[s].rd_lat_min = 20;
    sched[s].rd_lat_max = 160;
    sched[s].take_max   = 3;
  end
  vec_mix(40);
  set_backpressure(30);
  valid_pct = 60;
  run_random(n_ops, p, 20, 20);
  finish_test();
endtask

// -0.0 added over NaNs of every kind, integer words and ordinary values, in
// both formats, on a fill and on the buffered line. Every lane is compared
// bit for bit with a value worked out by hand, in the model and in the line
// read back.
task automatic t_vec_nan_zero();
  bit [31:0] in32[16] = '{32'h7fc0_0000, 32'h7fc1_2345, 32'h7f80_0001, 32'h7fbf_ffff,
                          32'hffc0_0000, 32'hff80_0001, 32'hffff_ffff, 32'h7fff_ffff,
                          32'h0000_0000, 32'h8000_0000, 32'h3f80_0000, 32'h0000_0001,
                          32'h7f80_0000, 32'hff80_0000, 32'h1234_5678, 32'hdead_beef};
  bit [15:0] in16[32];
  line_t     start;
  line_t     want;
  for (int i = 0; i < 32; i++) in16[i] = (i < 16) ? in32[i][31:16] : in32[i-16][15:0];
  for (int round = 0; round < 8; round++) begin
    bit [39:0] l = fresh_line(round % 2);
    bit        bf16 = round[1];
    bit [3:0]  op = bf16 ? OP_VFADDBF16 : OP_VFADD32;
    amo_exp    e1;
    amo_exp    e2;
    axi_burst  r;
    if (bf16) begin
      for (int i = 0; i < 32; i++) begin
        bit nan = (in16[i][14:7] == 8'hff && in16[i][6:0] != 0);
        start[16*i+:16] = in16[i];
        want[16*i+:16]  = nan ? QNAN_BF16 : in16[i];
      end
    end else begin
      for (int i = 0; i < 16; i++) begin
        bit nan = (in32[i][30:23] == 8'hff && in32[i][22:0] != 0);
        start[32*i+:32] = in32[i];
        want[32*i+:32]  = nan ? QNAN_FP32 : in32[i];
      end
    end

    // Written, evicted and read again for the fill rounds
    axi_write(wr_full(l, start));
    if (round[2]) begin
      set_wb_delay(0);
      wait_idle();
      while (!wr_cmd_count.exists(l[39:6])) @(cycle_done);
      wait_cycles(200);
      set_wb_delay(64);
    end
    e1 = vec_op(op, l, vec_splat(op, 32'h8000_0000, 16'h8000));
    e2 = vec_op(op, l, vec_splat(op, 32'h8000_0000, 16'h8000));
    amo_send(e1);
    amo_send(e2);
    r = rd_line(l);
    axi_read(r);
    wait_burst(r);
    if (model.get(l[39:6]).current().data != want)
      fail($sformatf("model line %h after -0.0 in %s: %h, by hand %h", l, bf16 ? "bfloat16" : "binary32",
                     model.get(l[39:6]).current().data, want));
    if (r.exp_data[0] != want) fail($sformatf("read of line %h not predicted as the hand value", l));
  end
  finish_test();
endtask

// ============================================================================
// Store entries held by vector ops
// ============================================================================

// Vector ops to one line that is filling, then one scalar atomic to each of
// eight buffered lines in both pipelines. With more vector ops than the limit, the first
// one over it waits for a retirement and holds back the atomic port. Each
// scalar is checked against the bound of that wait and of its own hit.
task automatic t_vec_stall(bit strict, int n_vec);
  bit [39:0] line = fresh_line(0);
  bit [39:0] buffered[8];
  amo_exp    all[$];
  amo_exp    vecs[$];
  amo_exp    scalars[$];
  amo_exp    order[$];
  longint    release_at;
  int        rd_lat = 120;
  int        worst_margin = -100000;
  int        worst_latency = 0;
  set_fixed_latency(rd_lat, 120);
  foreach (sched[s]) begin
    sched[s].rd_credits = 64;
    sched[s].wr_credits = 64;
  end
  apply_reset(3);
  set_wb_delay(20000);
  if (strict) set_mode(1, 0);

  // Buffered lines in both pipelines, kept by the long write-back delay
  foreach (buffered[i]) begin
    amo_exp e;
    buffered[i] = fresh_line(i % 2);
    e = amo_op(OP_ADD, 3, buffered[i], 128'd1);
    amo_send(e);
    wait_amo(e);
  end

  // Strict mode keeps no idle line, so the lines are written back and the
  // scalars find them absent
  if (strict) begin
    set_mode(1, 0);
    foreach (buffered[i]) while (!wr_cmd_count.exists(buffered[i][39:6])) @(cycle_done);
    wait_cycles(300);
  end
  vec_peak_clear();

  for (int k = 0; k < n_vec; k++) begin
    amo_exp e = vec_op(OP_VFADD32, line, vec_one(OP_VFADD32));
    vecs.push_back(e);
    all.push_back(e);
    amo_send(e);
  end
  foreach (buffered[k]) begin
    amo_exp e = amo_op(OP_ADD, 3, buffered[k] + 40'd8, 128'(k));
    scalars.push_back(e);
    all.push_back(e);
    amo_send(e);
  end
  foreach (all[i]) wait_amo(all[i]);

  // The wait of 15.5: a vector op over the limit is released by the first
  // retirement of the pipeline, which comes within the worst-case latency
  // of the oldest op holding an entry
  order = vecs;
  order.sort(x) with (x.t_acc);
  release_at = order[n_vec-1].t_acc;
  if (n_vec > 96) begin
    longint oldest_bound = order[0].t_acc + rd_lat + 3 + 10 + 2 + 2 + 1;
    for (int j = 96; j < n_vec; j++) begin
      int retired_before = 0;
      foreach (vecs[i]) if (vecs[i].t_rsp != 0 && vecs[i].t_rsp <= order[j].t_acc + 4) retired_before++;
      if (retired_before < j - 95)
        fail($sformatf("vector op %0d accepted in cycle %0d with only %0d answered before it", j,
                       order[j].t_acc, retired_before));
    end
    $display("MEASURED first vector op over the limit accepted in cycle %0d, oldest accepted in %0d, bound %0d",
             order[96].t_acc, order[0].t_acc, oldest_bound);
    if (order[96].t_acc > oldest_bound + 4)
      fail($sformatf("vector op over the limit waited past the bound: accepted in cycle %0d, bound %0d",
                     order[96].t_acc, oldest_bound + 4));
  end

  // Each scalar: shown, accepted after the released vector ops and the
  // requests ahead of it in its source, then a hit with c = 3 and s = 3,
  // or a miss in strict mode
  foreach (scalars[i]) begin
    amo_exp e = scalars[i];
    longint start = (e.t_shown > release_at) ? e.t_shown : release_at;
    longint bound = start + 1 + (e.pipe == 1 ? 5 : 0) + 4 * vec_ahead(all, e) + 10 +
        (strict ? rd_lat + 5 : 0);
    int     margin = int'(e.t_rsp - bound);
    if (int'(e.t_rsp - e.t_shown) > worst_latency) worst_latency = int'(e.t_rsp - e.t_shown);
    if (margin > worst_margin) worst_margin = margin;
  end
  $display("MEASURED %0d vector ops to one filling line%s: peak held %0d and %0d, worst scalar latency from the port %0d cycles",
           n_vec, strict ? ", strict" : "", vec_held_peak[0], vec_held_peak[1], worst_latency);
  measured($sformatf("scalar atomics behind %0d vector ops%s, worst margin over the bound", n_vec,
                     strict ? " (strict)" : ""), real'(worst_margin), "cycles late", "<= 0",
           worst_margin <= 0);
  set_mode(0, 0);
  set_wb_delay(64);
  finish_test();
endtask

// Random vector and scalar ops on a few shared lines, with reads and writes.
// The model checks every response and write-back against arrival order.
task automatic t_vec_rand_shared(bit strict);
  line_pool p = new();
  p.block(fresh_line(0), hot_set(6));
  if (strict) set_mode(1, 0);
  vec_mix(35);
  set_backpressure(80);
  run_random(n_ops, p, 15, 15);
  set_mode(0, 0);
  finish_test();
endtask

// ============================================================================
// Measurements
// ============================================================================

task automatic t_meas_vec_hit();
  int worst = 0;
  set_wb_delay(20000);
  for (int p = 0; p < 2; p++) begin
    bit [39:0] l = fresh_line(p);
    amo_exp    e = amo_op(OP_ADD, 3, l, 128'd1);
    amo_send(e);
    wait_amo(e);
    wait_cycles(20);
    for (int k = 0; k < 16; k++) begin
      e = vec_rand(k % 2 ? OP_VFADDBF16 : OP_VFADD32, l);
      amo_send(e);
      wait_amo(e);
      if (e.t_rsp - e.t_req > worst) worst = int'(e.t_rsp - e.t_req);
      wait_cycles(10);
    end
  end
  measured("vector op hit latency, worst", real'(worst), "cycles", "<= 9", worst <= 9);
  finish_test();
endtask

// 64 vector ops to one filling line: the k-th by d+3k+8, one every 3 cycles
task automatic t_meas_vec_fold();
  bit [39:0] l = fresh_line(0);
  amo_exp    ops[$];
  amo_exp    order[$];
  longint    d;
  int        worst = -1000;
  real       rate;
  set_fixed_latency(120, 60);
  for (int k = 0; k < 64; k++) begin
    amo_exp e = vec_rand(k % 3 == 0 ? OP_VFADDBF16 : OP_VFADD32, l);
    ops.push_back(e);
    amo_send(e);
  end
  foreach (ops[k]) wait_amo(ops[k]);
  d = rd_data_cycle[l[39:6]];
  order = ops;
  order.sort(x) with (x.t_rsp);
  foreach (order[k]) begin
    int late = int'(order[k].t_rsp - (d + 3 * (k + 1) + 8));
    if (late > worst) worst = late;
  end
  rate = real'(order[63].t_rsp - order[0].t_rsp) / 63.0;
  $display("MEASURED vector folding: data at %0d, first response at %0d, last at %0d", d,
           order[0].t_rsp, order[63].t_rsp);
  measured("folding, k-th of 64 vector ops after data, worst margin over 3k+8", real'(worst),
           "cycles late", "<= 0", worst <= 0);
  measured("dependent vector ops, cycles per op", rate, "cycles", "<= 3", rate <= 3.0);
  finish_test();
endtask

// Four lines of pipeline 0 in contexts, 32 vector ops queued on each
task automatic t_meas_vec_contexts();
  bit [39:0] lines[4];
  amo_exp    ops[$];
  amo_exp    order[$];
  longint    t0;
  longint    t1;
  int        n = 0;
  real       rate;
  set_fixed_latency(150, 60);
  foreach (lines[i]) lines[i] = fresh_line(0);
  for (int k = 0; k < 32; k++) begin
    foreach (lines[i]) begin
      amo_exp e = vec_rand(k % 2 ? OP_VFADDBF16 : OP_VFADD32, lines[i]);
      ops.push_back(e);
      amo_send(e);
    end
  end
  foreach (ops[k]) wait_amo(ops[k]);

  // From the last line's data until the first line runs out of ops
  t0 = 0;
  t1 = 0;
  foreach (lines[i]) if (rd_data_cycle[lines[i][39:6]] > t0) t0 = rd_data_cycle[lines[i][39:6]];
  t0 += 8;
  foreach (lines[i]) begin
    longint last = 0;
    foreach (ops[k]) if (ops[k].addr == lines[i] && ops[k].t_rsp > last) last = ops[k].t_rsp;
    if (t1 == 0 || last < t1) t1 = last;
  end
  foreach (ops[k]) if (ops[k].t_rsp >= t0 && ops[k].t_rsp < t1) n++;
  rate = (t1 > t0) ? real'(n) / real'(t1 - t0) : 0.0;
  $display("MEASURED four contexts of vector ops: %0d retired from cycle %0d to %0d", n, t0, t1);
  measured("vector ops retired per cycle, four lines of one pipeline", rate, "per cycle", ">= 1",
           rate >= 0.99 && t1 - t0 >= 16);
  finish_test();
endtask

// One vector op per line to distinct lines at R = W = 120. The buffer hold
// runs from acceptance to encoder capture, which the ports do not show, so
// the span from read command to write command of each line is taken. With
// +SCALAR_FADD each line gets a binary32 FADD instead, for comparison.
task automatic t_meas_vec_rmw();
  longint t_start;
  longint t_end;
  real    rate;
  int     n = n_ops;
  int     span_worst = 0;
  int     span_least = 100000;
  int     acc_worst = 0;
  int     spans = 0;
  int     over = 0;
  longint window_lo;
  longint window_hi;
  bit [39:0] lines[$];
  amo_exp    ops[$];
  set_fixed_latency(120, 120);
  foreach (sched[s]) begin
    sched[s].rd_credits = 200;
    sched[s].wr_credits = 200;
  end
  apply_reset(3);
  vec_peak_clear();
  t_start = cycle;
  for (int i = 0; i < n; i++) begin
    bit [39:0] l = 40'h10_0000_0000 + 40'(128 * i);
    amo_exp    e = $test$plusargs("SCALAR_FADD") ? amo_op(OP_FADD, 2, l, 128'h3f80_0000) :
        vec_rand(i % 2 ? OP_VFADDBF16 : OP_VFADD32, l);
    lines.push_back(l);
    ops.push_back(e);
    amo_send(e);
    while (amo_q.size() > 4) @(cycle_done);
  end
  t_end = cycle;
  wait_idle();
  window_lo = t_start + (t_end - t_start) / 4;
  window_hi = t_start + 3 * (t_end - t_start) / 4;
  rate = wb_rate(0, window_lo, window_hi);

  // Lines accepted in the steady state. Lines near the end wait out
  // WB_DELAY as idle lines, which no rate test counts.
  foreach (lines[i]) begin
    bit [33:0] idx = lines[i][39:6];
    if (ops[i].t_acc < window_lo || ops[i].t_acc >= window_hi) continue;
    if (!rd_cmd_cycle.exists(idx) || !wr_cmd_cycle.exists(idx)) begin
      fail($sformatf("line %h of the steady state has no read or no write command", lines[i]));
      continue;
    end
    spans++;
    if (wr_cmd_cycle[idx] - rd_cmd_cycle[idx] > 128) over++;
    if (int'(wr_cmd_cycle[idx] - rd_cmd_cycle[idx]) < span_least)
      span_least = int'(wr_cmd_cycle[idx] - rd_cmd_cycle[idx]);
    if (int'(wr_cmd_cycle[idx] - rd_cmd_cycle[idx]) > span_worst)
      span_worst = int'(wr_cmd_cycle[idx] - rd_cmd_cycle[idx]);
    if (int'(wr_cmd_cycle[idx] - ops[i].t_acc) > acc_worst) acc_worst = int'(wr_cmd_cycle[idx] - ops[i].t_acc);
  end
  $display("MEASURED %0d vector ops over %0d cycles; of the %0d lines accepted in cycles %0d to %0d, read command to write command %0d to %0d cycles (%0d over 128), acceptance to write command at most %0d cycles",
           n, t_end - t_start, spans, window_lo, window_hi, span_least, span_worst, over, acc_worst);
  $display("MEASURED peak vector ops accepted and not answered on pipeline 0: %0d",
           vec_held_peak[0]);
  $display("MEASURED RMW lines per cycle on pipeline 0: %0.3f", rate);
  measured("RMW lines per cycle on pipeline 0, one vector op per line", rate, "lines/cycle",
           ">= 0.5", rate >= 0.5);
  measured("line held, read command to write command, worst", real'(span_worst), "cycles",
           "<= 128", span_worst <= 128 && spans > 0);
  finish_test();
endtask

// AXI partial writes beside a hot accumulator whose queued vector ops hold
// 96 store entries. The writes must be accepted before any vector op retires.
task automatic t_meas_vec_pwrite_beside();
  bit [39:0] hot = fresh_line(0);
  amo_exp    vecs[$];
  axi_burst  writes[$];
  longint    first_rsp = 0;
  longint    last_acc = 0;
  set_fixed_latency(900, 60);
  vec_peak_clear();
  for (int k = 0; k < 100; k++) begin
    amo_exp e = vec_op(OP_VFADD32, hot, vec_one(OP_VFADD32));
    vecs.push_back(e);
    amo_send(e);
  end
  while (model.n_vec_acc[0] < 96) @(cycle_done);
  wait_cycles(20);
  for (int i = 0; i < 24; i++) begin
    axi_burst w = wr_bytes(fresh_line(0) + 40'(8 * (i % 8)), 3, gen.rand_line());
    writes.push_back(w);
    axi_write(w);
  end
  foreach (writes[i]) begin
    while (writes[i].acc_count == 0) @(cycle_done);
    if (writes[i].t_first_acc > last_acc) last_acc = writes[i].t_first_acc;
  end
  foreach (vecs[i]) wait_amo(vecs[i]);
  foreach (vecs[i]) if (first_rsp == 0 || vecs[i].t_rsp < first_rsp) first_rsp = vecs[i].t_rsp;
  $display("MEASURED 24 partial writes beside %0d held vector ops: last accepted in cycle %0d, first vector op answered in cycle %0d",
           vec_held_peak[0], last_acc, first_rsp);
  if (vec_held_peak[0] < 96) fail($sformatf("vector ops held only %0d entries", vec_held_peak[0]));
  measured("partial writes accepted ahead of the first vector op retirement, cycles to spare",
           real'(first_rsp - last_acc), "cycles", "> 0", last_acc < first_rsp);
  finish_test();
endtask
