// ============================================================================
// snd_retain_cache_tb.sv : retained line cache against a reference model
// ============================================================================

module snd_retain_cache_tb;

  `include "snd_params.vh"

  localparam int WATCHDOG_CYCLES = 200000;
  localparam int LINES = RETAIN_LINES;

  typedef logic [SUB_LINE_W-1:0] line_t;
  typedef logic [CW_W-1:0] codeword_t;

  logic      clk = 1'b0;
  logic      rst_n = 1'b0;
  int        cycle = 0;
  int        errors = 0;

  logic      cfg_enable;
  logic      lk_valid;
  line_t     lk_line;
  logic      lk_hit;
  logic      lk_take;
  logic      rd_valid;
  codeword_t rd_codeword;
  logic      patrol_valid;
  line_t     patrol_line;
  logic      held_valid;
  logic      held_poison;
  logic      wr_valid;
  line_t     wr_line;
  logic      wr_alloc;
  logic      wr_poison;
  codeword_t wr_codeword;

  snd_retain_cache u_dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .cfg_enable (cfg_enable),
      .lk_valid   (lk_valid),
      .lk_line    (lk_line),
      .lk_hit     (lk_hit),
      .lk_take    (lk_take),
      .rd_valid   (rd_valid),
      .rd_codeword(rd_codeword),
      .patrol_valid(patrol_valid),
      .patrol_line(patrol_line),
      .held_valid (held_valid),
      .held_poison(held_poison),
      .wr_valid   (wr_valid),
      .wr_line    (wr_line),
      .wr_alloc   (wr_alloc),
      .wr_poison  (wr_poison),
      .wr_codeword(wr_codeword)
  );

  always #5 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle == WATCHDOG_CYCLES) begin
      $display("TEST FAILED: watchdog at cycle %0d", cycle);
      $finish;
    end
  end

  task automatic fail(string what);
    errors++;
    if (errors <= 10) $display("ERROR cycle %0d: %s", cycle, what);
  endtask

  function automatic codeword_t random_codeword();
    codeword_t word;
    for (int i = 0; i < CW_W; i += 32) word = (word << 32) | CW_W'($urandom);
    return word;
  endfunction

  // ==========================================================================
  // Reference model
  // ==========================================================================

  // Rank 0 is the most recently used entry. A take and a write in one cycle
  // are applied take first.
  bit        model_valid     [LINES];
  line_t     model_line      [LINES];
  int        model_rank      [LINES];
  codeword_t model_store     [LINES];
  bit        model_poison    [LINES];
  bit        model_take_q;
  codeword_t model_expect_q;
  bit        model_held_q;
  bit        model_held_poison_q;

  // Counts of the events that the run must reach
  int        hits = 0;
  int        takes = 0;
  int        allocs = 0;
  int        evictions = 0;
  int        write_throughs = 0;
  int        dropped_writes = 0;
  int        written_lookups = 0;
  int        victim_lookups = 0;
  int        take_and_write = 0;
  int        disables = 0;
  int        resets = 0;
  int        checks = 0;
  int        helds = 0;
  int        held_written = 0;

  function automatic void model_reset();
    for (int i = 0; i < LINES; i++) begin
      model_valid[i] = 1'b0;
      model_rank[i]  = i;
    end
    model_take_q = 1'b0;
    model_held_q = 1'b0;
  endfunction

  function automatic int model_find(line_t line);
    for (int i = 0; i < LINES; i++) if (model_valid[i] && model_line[i] == line) return i;
    return -1;
  endfunction

  function automatic int model_victim();
    for (int i = 0; i < LINES; i++) if (!model_valid[i]) return i;
    for (int i = 0; i < LINES; i++) if (model_rank[i] == LINES - 1) return i;
    return -1;
  endfunction

  function automatic void model_touch(int entry);
    int rank = model_rank[entry];
    for (int i = 0; i < LINES; i++) if (model_rank[i] < rank) model_rank[i]++;
    model_rank[entry] = 0;
  endfunction

  // The entry that this cycle's write goes to, or -1
  function automatic int model_written(output bit alloc);
    int entry;
    alloc = 1'b0;
    if (!(wr_valid && cfg_enable)) return -1;
    entry = model_find(wr_line);
    if (entry >= 0) return entry;
    if (!wr_alloc) return -1;
    alloc = 1'b1;
    return model_victim();
  endfunction

  // Outputs are checked before the edge, then the model takes the cycle
  always @(posedge clk or negedge rst_n) begin
    int  found;
    int  written;
    int  checked;
    bit  alloc;
    bit  expect_hit;
    bit  expect_held;
    if (!rst_n) begin
      model_reset();
    end else begin
      written    = model_written(alloc);
      found      = lk_valid ? model_find(lk_line) : -1;
      expect_hit = lk_valid && cfg_enable && (found >= 0) && (found != written);
      checked    = patrol_valid ? model_find(patrol_line) : -1;
      expect_held = patrol_valid && cfg_enable && (checked >= 0) && (checked != written);

      if (lk_hit !== expect_hit) begin
        fail($sformatf("lookup of %h: hit %b, expected %b (entry %0d, written %0d)", lk_line, lk_hit, expect_hit,
                       found, written));
      end
      if (rd_valid !== model_take_q) fail($sformatf("read valid %b, take before %b", rd_valid, model_take_q));
      if (rd_valid && rd_codeword !== model_expect_q) fail("read codeword differs from the last written");
      if (lk_take && !expect_hit) fail("testbench took a lookup that does not hit");
      if (lk_take && patrol_valid) fail("testbench took a lookup in a patrol check");
      if (held_valid !== model_held_q) fail($sformatf("held %b, expected %b", held_valid, model_held_q));
      if (held_valid && rd_codeword !== model_expect_q) fail("codeword of a patrol check differs from the last written");
      if (held_valid && held_poison !== model_held_poison_q) fail("poison flag of a patrol check differs");

      // Counts
      if (expect_hit) hits++;
      if (lk_valid && cfg_enable && found >= 0 && found == written) begin
        written_lookups++;
        if (alloc) victim_lookups++;
      end
      if (lk_take && written >= 0) take_and_write++;
      if (patrol_valid && cfg_enable) checks++;
      if (patrol_valid && cfg_enable && checked >= 0 && checked == written) held_written++;
      if (wr_valid && cfg_enable && !alloc && written >= 0) write_throughs++;
      if (wr_valid && cfg_enable && written < 0) dropped_writes++;

      // Take first, then the write
      model_take_q = lk_take;
      if (lk_take && expect_hit) begin
        takes++;
        model_expect_q = model_store[found];
        model_touch(found);
      end

      // A patrol check reads its entry and is no use of it
      model_held_q = expect_held;
      if (expect_held) begin
        helds++;
        model_expect_q      = model_store[checked];
        model_held_poison_q = model_poison[checked];
      end
      if (written >= 0) begin
        if (alloc) begin
          allocs++;
          if (model_valid[written]) evictions++;
          model_valid[written] = 1'b1;
          model_line[written]  = wr_line;
        end
        model_store[written]  = wr_codeword;
        model_poison[written] = wr_poison;
        model_touch(written);
      end
      if (!cfg_enable) begin
        for (int i = 0; i < LINES; i++) model_valid[i] = 1'b0;
      end
    end
  end

  // Tag state against the model, after the edge
  always @(negedge clk) begin
    if (rst_n) begin
      for (int i = 0; i < LINES; i++) begin
        if (u_dut.ret_valid_q[i] !== model_valid[i]) begin
          fail($sformatf("entry %0d valid %b, expected %b", i, u_dut.ret_valid_q[i], model_valid[i]));
        end else if (model_valid[i] && u_dut.ret_line_q[i] !== model_line[i]) begin
          fail($sformatf("entry %0d holds %h, expected %h", i, u_dut.ret_line_q[i], model_line[i]));
        end
        if (int'(u_dut.ret_rank_q[i*RETAIN_W+:RETAIN_W]) != model_rank[i]) begin
          fail($sformatf("entry %0d rank %0d, expected %0d", i, u_dut.ret_rank_q[i*RETAIN_W+:RETAIN_W],
                         model_rank[i]));
        end
      end
    end
  end

  // ==========================================================================
  // Drivers
  // ==========================================================================

  // One cycle of inputs, set after the falling edge. lk_take follows lk_hit
  // in the same cycle, as the scheduler interface takes it.
  bit enable_want = 1'b0;

  // A patrol check and the poison flag of a write, set by the random phases.
  // No lookup is taken in a check cycle, as in the scheduler interface.
  bit    patrol_want = 1'b0;
  line_t patrol_want_line;
  bit    poison_want = 1'b0;

  // The checks draw from a stream of their own, so that the other traffic
  // of a seed is the same as without them
  int    check_odds = 10;
  int    check_seed = 1;

  function automatic int check_draw(int range);
    return int'({$random(check_seed)} % range);
  endfunction

  task automatic drive(input bit look, input line_t look_line, input bit take, input bit write, input line_t line,
                       input bit alloc, input codeword_t codeword, output bit hit);
    @(negedge clk);
    cfg_enable  = enable_want;
    lk_valid    = look;
    lk_line     = look_line;
    lk_take     = 1'b0;
    wr_valid    = write;
    wr_line     = line;
    wr_alloc    = alloc;
    wr_poison   = write && poison_want;
    wr_codeword = codeword;
    patrol_valid = patrol_want;
    patrol_line  = patrol_want_line;
    #1;
    hit     = lk_hit;
    lk_take = take && lk_hit && !patrol_want;
  endtask

  task automatic idle();
    bit hit;
    drive(1'b0, '0, 1'b0, 1'b0, '0, 1'b0, '0, hit);
  endtask

  task automatic put(line_t line, bit alloc, codeword_t codeword);
    bit hit;
    drive(1'b0, '0, 1'b0, 1'b1, line, alloc, codeword, hit);
  endtask

  task automatic probe(line_t line, output bit hit);
    drive(1'b1, line, 1'b0, 1'b0, '0, 1'b0, '0, hit);
  endtask

  // A lookup that must hit and return the codeword given
  task automatic fetch(line_t line, codeword_t codeword, string what);
    bit hit;
    drive(1'b1, line, 1'b1, 1'b0, '0, 1'b0, '0, hit);
    if (!hit) fail($sformatf("%s: %h missed", what, line));
    idle();
    if (hit && (!rd_valid || rd_codeword !== codeword)) fail($sformatf("%s: wrong codeword for %h", what, line));
  endtask

  task automatic expect_absent(line_t line, string what);
    bit hit;
    probe(line, hit);
    if (hit) fail($sformatf("%s: %h hit", what, line));
  endtask

  task automatic expect_present(line_t line, string what);
    bit hit;
    probe(line, hit);
    if (!hit) fail($sformatf("%s: %h missed", what, line));
  endtask

  // Reset from a falling edge, released just ahead of the falling edge at
  // which the next drive sets the first cycle after reset
  task automatic apply_reset(int hold);
    @(negedge clk);
    rst_n    = 1'b0;
    lk_valid = 1'b0;
    lk_take  = 1'b0;
    wr_valid = 1'b0;
    patrol_valid = 1'b0;
    resets++;
    repeat (hold) @(negedge clk);
    @(posedge clk);
    #4 rst_n = 1'b1;
  endtask

  // ==========================================================================
  // Directed cases
  // ==========================================================================

  line_t     base;
  codeword_t data[64];

  function automatic line_t dline(int k);
    return base ^ SUB_LINE_W'(k);
  endfunction

  // Lines 0 to LINES-1 in order, each in the lowest invalid entry
  task automatic fill(int first);
    for (int k = 0; k < LINES; k++) put(dline(first + k), 1'b1, data[first+k]);
  endtask

  task automatic case_write_through();
    bit hit;
    apply_reset(2);
    enable_want = 1'b1;
    put(dline(0), 1'b1, data[0]);
    fetch(dline(0), data[0], "write-through, first write");

    // A present line is written whatever wr_alloc says, and the lookup of
    // the entry being written misses
    drive(1'b1, dline(0), 1'b1, 1'b1, dline(0), 1'b0, data[1], hit);
    if (hit) fail("write-through: lookup of the entry being written hit");
    fetch(dline(0), data[1], "write-through, second write");
    put(dline(0), 1'b1, data[2]);
    fetch(dline(0), data[2], "write-through, third write");
    if (u_dut.ret_valid_q !== LINES'(1)) fail("write-through: a second entry was taken");
  endtask

  task automatic case_allocation();
    apply_reset(2);
    enable_want = 1'b1;

    // Invalid entries are taken lowest first
    for (int k = 0; k < LINES; k++) begin
      put(dline(k), 1'b1, data[k]);
      @(negedge clk);
      if (u_dut.ret_valid_q !== LINES'((1 << (k + 1)) - 1)) begin
        fail($sformatf("allocation: valid %h after %0d lines", u_dut.ret_valid_q, k + 1));
      end
    end

    // Full: the least recently used line goes, and a lookup without a take
    // is no use. Order from oldest: 0, 1, ..., LINES-1.
    put(dline(LINES), 1'b1, data[LINES]);
    expect_absent(dline(0), "allocation, first victim");
    fetch(dline(1), data[1], "allocation, use");
    put(dline(LINES + 1), 1'b1, data[LINES+1]);
    expect_absent(dline(2), "allocation, victim after a take");
    expect_present(dline(1), "allocation, line taken");
    expect_present(dline(3), "allocation, line looked up");
    put(dline(LINES + 2), 1'b1, data[LINES+2]);
    expect_absent(dline(3), "allocation, victim after a lookup");

    // A write-through counts as a use
    put(dline(4), 1'b0, data[40]);
    put(dline(LINES + 3), 1'b1, data[LINES+3]);
    expect_absent(dline(5), "allocation, victim after a write-through");
    fetch(dline(4), data[40], "allocation, line written through");
  endtask

  task automatic case_victim_lookup();
    bit hit;
    apply_reset(2);
    enable_want = 1'b1;
    fill(0);

    // Line 0 is the victim of the allocation in the same cycle
    drive(1'b1, dline(0), 1'b1, 1'b1, dline(LINES), 1'b1, data[LINES], hit);
    if (hit) fail("victim lookup: the victim of the same cycle hit");
    expect_absent(dline(0), "victim lookup, after");
    fetch(dline(LINES), data[LINES], "victim lookup, new line");

    // Without wr_alloc the absent line takes nothing, so the oldest line
    // hits in the same cycle
    drive(1'b1, dline(1), 1'b1, 1'b1, dline(LINES + 1), 1'b0, data[LINES+1], hit);
    if (!hit) fail("victim lookup: lookup beside a write without allocation missed");
    idle();
    if (!rd_valid || rd_codeword !== data[1]) fail("victim lookup: wrong codeword beside a dropped write");
    expect_absent(dline(LINES + 1), "victim lookup, dropped line");

    // A take and a write-through in one cycle: the written line ends newest
    // and the taken one next
    drive(1'b1, dline(2), 1'b1, 1'b1, dline(3), 1'b0, data[41], hit);
    if (!hit) fail("take and write: lookup missed");
    for (int k = 0; k < LINES - 2; k++) put(dline(32 + k), 1'b1, data[32+k]);
    expect_present(dline(2), "take and write, taken line");
    expect_present(dline(3), "take and write, written line");
    put(dline(48), 1'b1, data[48]);
    expect_absent(dline(2), "take and write, taken line goes first");
    fetch(dline(3), data[41], "take and write, written line stays");
  endtask

  task automatic case_enable();
    bit hit;
    apply_reset(2);
    enable_want = 1'b1;
    fill(0);

    // The lookup in the cycle that clears the enable misses, and so does
    // every lookup after it
    enable_want = 1'b0;
    drive(1'b1, dline(5), 1'b1, 1'b1, dline(6), 1'b0, data[50], hit);
    if (hit) fail("enable: lookup hit in the cycle the enable cleared");
    for (int k = 0; k < LINES; k++) expect_absent(dline(k), "enable clear");
    put(dline(20), 1'b1, data[20]);
    expect_absent(dline(20), "enable clear, allocation");
    if (u_dut.ret_valid_q !== '0) fail("enable: valid bits while clear");

    // Set again: every line must be written again before it hits
    enable_want = 1'b1;
    expect_absent(dline(5), "enable set");
    put(dline(21), 1'b1, data[21]);
    fetch(dline(21), data[21], "enable set, allocation");
    if (u_dut.ret_valid_q !== LINES'(1)) fail("enable: allocation after the enable did not take entry 0");
  endtask

  task automatic case_reset();
    bit hit;
    apply_reset(2);
    enable_want = 1'b1;
    fill(0);

    // Reset in the cycle after a take drops the read data
    drive(1'b1, dline(7), 1'b1, 1'b1, dline(8), 1'b0, data[51], hit);
    @(posedge clk);
    #1 rst_n = 1'b0;
    lk_valid = 1'b0;
    lk_take  = 1'b0;
    wr_valid = 1'b0;
    resets++;
    #1;
    if (rd_valid) fail("reset: read data valid in reset");
    @(posedge clk);
    #4 rst_n = 1'b1;

    // First cycle after reset: every lookup misses, and a write allocates
    drive(1'b1, dline(9), 1'b1, 1'b1, dline(10), 1'b1, data[52], hit);
    if (hit) fail("reset: lookup hit in the first cycle after reset");
    fetch(dline(10), data[52], "reset, first allocation");
    expect_absent(dline(9), "reset, old line");
  endtask

  task automatic case_no_alloc();
    apply_reset(2);
    enable_want = 1'b1;
    for (int k = 0; k < LINES / 2; k++) put(dline(k), 1'b1, data[k]);

    // Absent lines without wr_alloc take nothing and change no rank
    for (int k = 0; k < 4; k++) put(dline(40 + k), 1'b0, data[40+k]);
    for (int k = 0; k < 4; k++) expect_absent(dline(40 + k), "no allocation");
    if (u_dut.ret_valid_q !== LINES'((1 << (LINES / 2)) - 1)) fail("no allocation: an entry was taken");
    for (int k = LINES / 2; k < LINES + 1; k++) put(dline(k), 1'b1, data[k]);
    expect_absent(dline(0), "no allocation, oldest line goes first");
    expect_present(dline(1), "no allocation, second oldest stays");
  endtask

  // ==========================================================================
  // Random traffic
  // ==========================================================================

  // A small pool of lines, some one bit apart, so that lines meet in the
  // tags often and the cache turns over
  int    pool_size = 24;
  line_t pool    [];

  task automatic random_phase(int cycles, int look_odds, int take_odds, int write_odds, int alloc_odds,
                              int toggle_odds, int reset_odds);
    bit    hit;
    bit    look;
    line_t look_line;
    line_t line;
    int    victim;
    for (int c = 0; c < cycles; c++) begin
      if (($urandom % 1000) < toggle_odds) begin
        enable_want = !enable_want;
        if (!enable_want) disables++;
      end
      if (($urandom % 10000) < reset_odds) begin
        // The first cycle after reset looks up a line that was present
        victim = model_victim();
        apply_reset(1 + $urandom % 3);
        drive(1'b1, model_line[victim], 1'b1, 1'b1, pool[$urandom%pool_size], 1'b1, random_codeword(), hit);
        if (hit) fail("random: lookup hit in the first cycle after reset");
        continue;
      end
      line        = pool[$urandom%pool_size];
      look        = ($urandom % 100) < look_odds;
      look_line   = pool[$urandom%pool_size];
      poison_want = check_draw(4) == 0;
      patrol_want = check_draw(100) < check_odds;
      patrol_want_line = check_draw(2) ? line : pool[check_draw(pool_size)];
      case ($urandom % 10)
        0: look_line = line;
        1: begin
          victim = model_victim();
          if (model_valid[victim]) look_line = model_line[victim];
        end
        default: ;
      endcase
      drive(look, look_line, ($urandom % 100) < take_odds, ($urandom % 100) < write_odds, line,
            ($urandom % 100) < alloc_odds, random_codeword(), hit);
    end
    patrol_want = 1'b0;
    poison_want = 1'b0;
  endtask

  // ==========================================================================
  // Sequence
  // ==========================================================================

  int cycles = 3000;

  initial begin
    void'($value$plusargs("pool=%d", pool_size));
    void'($value$plusargs("cycles=%d", cycles));
    base = {$urandom, $urandom};
    foreach (data[i]) data[i] = random_codeword();
    pool = new[pool_size];
    foreach (pool[i]) pool[i] = (i % 3 == 2) ? pool[i-1] ^ (line_t'(1) << ($urandom % SUB_LINE_W)) : {$urandom, $urandom};

    cfg_enable = 1'b0;
    lk_valid   = 1'b0;
    lk_take    = 1'b0;
    wr_valid   = 1'b0;
    wr_alloc   = 1'b0;
    wr_poison  = 1'b0;
    patrol_valid = 1'b0;
    model_reset();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    case_write_through();
    case_allocation();
    case_victim_lookup();
    case_enable();
    case_reset();
    case_no_alloc();

    // Random phases: busy reads, busy writes, turnover without allocation,
    // and the enable and reset under traffic
    apply_reset(2);
    enable_want = 1'b1;
    random_phase(cycles, 60, 70, 60, 70, 0, 0);
    random_phase(cycles, 90, 90, 90, 30, 0, 0);
    random_phase(cycles, 50, 50, 70, 5, 0, 0);
    random_phase(cycles, 70, 70, 70, 60, 4, 0);
    random_phase(cycles, 70, 70, 70, 60, 2, 10);
    enable_want = 1'b1;
    random_phase(cycles, 80, 80, 80, 80, 0, 0);
    idle();
    idle();

    if (errors == 0 && takes > 1000 && evictions > 100 && victim_lookups > 10 && take_and_write > 100 &&
        write_throughs > 100 && dropped_writes > 100 && disables > 5 && resets > 5 && helds > 100 &&
        held_written > 5) begin
      $display("TEST PASSED: %0d hits, %0d takes, %0d allocations, %0d evictions, %0d write-throughs", hits, takes,
               allocs, evictions, write_throughs);
      $display("  %0d lookups of the entry written, %0d of them its victim, %0d takes beside a write", written_lookups,
               victim_lookups, take_and_write);
      $display("  %0d writes dropped, %0d disables, %0d resets", dropped_writes, disables, resets);
      $display("  %0d patrol checks, %0d held, %0d on the entry written", checks, helds, held_written);
    end else begin
      $display("TEST FAILED: %0d errors, %0d takes, %0d evictions, %0d victim lookups, %0d takes beside a write",
               errors, takes, evictions, victim_lookups, take_and_write);
      $display("  %0d write-throughs, %0d writes dropped, %0d disables, %0d resets", write_throughs, dropped_writes,
               disables, resets);
      $display("  %0d patrol checks, %0d held, %0d on the entry written", checks, helds, held_written);
    end
    $finish;
  end

endmodule
