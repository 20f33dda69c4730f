// ============================================================================
// snd_sched_if_tb.sv : credited command channels against a scheduler model
// ============================================================================

module snd_sched_if_tb;

  localparam int WATCHDOG_CYCLES = 40000;
  localparam int LINE_W = 33;
  localparam int ID_W = 7;
  localparam int CW_W = 640;
  localparam int CREDIT_MAX = 255;
  localparam int WRQ_DEPTH = 4;

  logic              clk = 1'b0;
  logic              rst_n = 1'b0;
  int                cycle = 0;
  int                errors = 0;

  logic              rd_valid;
  logic              rd_ready;
  logic [LINE_W-1:0] rd_line;
  logic [  ID_W-1:0] rd_id;
  logic              rd_patrol;
  logic              rd_held;
  logic              lk_valid;
  logic [LINE_W-1:0] lk_line;
  logic [  ID_W-1:0] lk_id;
  logic              lk_hit;
  logic              lk_hold;
  logic              lk_take;
  logic              lk_lookup;
  logic [  CW_W-1:0] srv_codeword;
  logic              wr_valid;
  logic              wr_ready;
  logic [LINE_W-1:0] wr_line;
  logic [  ID_W-1:0] wr_id;
  logic [  CW_W-1:0] wr_codeword;
  logic              fill_valid;
  logic [  ID_W-1:0] fill_id;
  logic [  CW_W-1:0] fill_codeword;
  logic              srv_fill_valid;
  logic [  ID_W-1:0] srv_fill_id;
  logic              srv_fill_held;
  logic              done_valid;
  logic [  ID_W-1:0] done_id;
  logic              sch_rd_cmd_valid;
  logic [LINE_W-1:0] sch_rd_cmd_addr;
  logic [  ID_W-1:0] sch_rd_cmd_id;
  logic              sch_rd_credit;
  logic              sch_wr_cmd_valid;
  logic [LINE_W-1:0] sch_wr_cmd_addr;
  logic [  ID_W-1:0] sch_wr_cmd_id;
  logic [  CW_W-1:0] sch_wr_cmd_data;
  logic              sch_wr_credit;
  logic              sch_rd_data_valid;
  logic [  ID_W-1:0] sch_rd_data_id;
  logic [  CW_W-1:0] sch_rd_data;
  logic              sch_wr_done_valid;
  logic [  ID_W-1:0] sch_wr_done_id;

  snd_sched_if u_dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .rd_valid         (rd_valid),
      .rd_ready         (rd_ready),
      .rd_line          (rd_line),
      .rd_id            (rd_id),
      .rd_patrol        (rd_patrol),
      .rd_held          (rd_held),
      .lk_valid         (lk_valid),
      .lk_line          (lk_line),
      .lk_id            (lk_id),
      .lk_hit           (lk_hit),
      .lk_hold          (lk_hold),
      .lk_take          (lk_take),
      .lk_lookup        (lk_lookup),
      .srv_codeword     (srv_codeword),
      .wr_valid         (wr_valid),
      .wr_ready         (wr_ready),
      .wr_line          (wr_line),
      .wr_id            (wr_id),
      .wr_codeword      (wr_codeword),
      .fill_valid       (fill_valid),
      .fill_id          (fill_id),
      .fill_codeword    (fill_codeword),
      .srv_fill_valid   (srv_fill_valid),
      .srv_fill_id      (srv_fill_id),
      .srv_fill_held    (srv_fill_held),
      .done_valid       (done_valid),
      .done_id          (done_id),
      .sch_rd_cmd_valid (sch_rd_cmd_valid),
      .sch_rd_cmd_addr  (sch_rd_cmd_addr),
      .sch_rd_cmd_id    (sch_rd_cmd_id),
      .sch_rd_credit    (sch_rd_credit),
      .sch_wr_cmd_valid (sch_wr_cmd_valid),
      .sch_wr_cmd_addr  (sch_wr_cmd_addr),
      .sch_wr_cmd_id    (sch_wr_cmd_id),
      .sch_wr_cmd_data  (sch_wr_cmd_data),
      .sch_wr_credit    (sch_wr_credit),
      .sch_rd_data_valid(sch_rd_data_valid),
      .sch_rd_data_id   (sch_rd_data_id),
      .sch_rd_data      (sch_rd_data),
      .sch_wr_done_valid(sch_wr_done_valid),
      .sch_wr_done_id   (sch_wr_done_id)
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

  function automatic logic [CW_W-1:0] random_codeword();
    logic [CW_W-1:0] word;
    for (int i = 0; i < CW_W; i += 32) word = (word << 32) | CW_W'($urandom);
    return word;
  endfunction

  // ==========================================================================
  // Retained line cache model
  // ==========================================================================

  // With hits on, the cache holds every line whose two low bits are zero.
  // A served read's codeword is a function of its line, given in the cycle
  // after the take, as the store gives it.
  bit hit_on = 1'b0;
  int served = 0;
  int lookups = 0;

  function automatic logic [CW_W-1:0] line_codeword(logic [LINE_W-1:0] line);
    logic [CW_W-1:0] word;
    for (int i = 0; i < CW_W; i += LINE_W) word = (word << LINE_W) | CW_W'(line ^ LINE_W'(i));
    return word;
  endfunction

  assign lk_hit = hit_on && lk_valid && (lk_line[1:0] == 2'b00);

  // Patrol checks hold the store now and then, from a register as in the
  // pipeline
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) lk_hold <= 1'b0;
    else lk_hold <= hit_on && ($urandom_range(0, 7) == 0);
  end

  always @(posedge clk) begin
    srv_codeword <= lk_take ? line_codeword(lk_line) : 'x;
    if (rst_n && lk_hold && lk_take) fail("read served in the cycle of a patrol check");
    if (rst_n && lk_lookup) lookups++;
    if (rst_n && lk_take && !lk_lookup) fail("read served outside its lookup cycle");
    if (rst_n && lk_valid === 1'b0 && lk_take === 1'b1) fail("read served with no lookup");
  end

  // ==========================================================================
  // Requesters: the tracker's reads and the encoder's writes
  // ==========================================================================

  int rd_odds = 0;
  int wr_odds = 0;
  int rd_accepted = 0;
  int wr_accepted = 0;
  int rd_accept_cycle;
  logic [LINE_W+ID_W-1:0] rd_taken[$];
  bit rd_taken_held[$];
  logic [LINE_W+ID_W+CW_W-1:0] wr_taken[$];

  int rd_forced = 0;
  bit rd_to_hit = 1'b0;
  int hit_pct = 0;
  int rd_forced_sent = 0;
  bit rd_to_held = 1'b0;
  int held_pct = 0;
  bit rd_took;
  bit rd_replace = 1'b0;
  bit wr_took;

  // A request holds until taken, then a new one may follow at once. The
  // tracker may put another pending read in place of one not taken.
  always @(negedge clk) begin
    if (!rst_n) begin
      rd_valid <= 1'b0;
      wr_valid <= 1'b0;
    end else begin
      if (!rd_valid || rd_took || (rd_replace && ($urandom % 4) == 0)) begin
        if (rd_forced != rd_forced_sent || ($urandom % 100) < rd_odds) begin
          // A held read is a demand read, never a patrol read
          bit held;
          held = rd_to_held || (($urandom % 100) < held_pct);
          rd_forced_sent = rd_forced;
          rd_valid  <= 1'b1;
          rd_line   <= (rd_to_hit || ($urandom % 100) < hit_pct) ? ({$urandom, $urandom} & ~LINE_W'(3)) :
              {$urandom, $urandom};
          rd_id     <= ID_W'($urandom);
          rd_patrol <= !rd_to_hit && !held && (($urandom % 4) == 0);
          rd_held   <= held;
        end else begin
          rd_valid <= 1'b0;
        end
      end
      if (!wr_valid || wr_took) begin
        if (($urandom % 100) < wr_odds) begin
          wr_valid    <= 1'b1;
          wr_line     <= {$urandom, $urandom};
          wr_id       <= ID_W'($urandom);
          wr_codeword <= random_codeword();
        end else begin
          wr_valid <= 1'b0;
        end
      end
    end
  end

  always @(posedge clk) begin
    rd_took <= rst_n && rd_valid && rd_ready;
    wr_took <= rst_n && wr_valid && wr_ready;
    if (rst_n && wr_valid && wr_ready) begin
      wr_taken.push_back({wr_line, wr_id, wr_codeword});
      wr_accepted++;
    end
  end

  // ==========================================================================
  // Scheduler model
  // ==========================================================================

  // Credits go out as single-cycle pulses from a count of pending grants. A
  // command must find a credit granted and not yet spent, and it frees its
  // queue slot, which is granted again after a random delay.
  int rd_grant_pending = 0;
  int wr_grant_pending = 0;
  int rd_in_hand = 0;
  int wr_in_hand = 0;
  int slot_delay_max = 8;
  bit regrant = 1'b1;
  int rd_cmds = 0;
  int wr_cmds = 0;
  int rd_last_cmd_cycle = -1;

  typedef struct {
    int              due;
    logic [ID_W-1:0] id;
    logic [CW_W-1:0] data;
  } return_t;

  return_t rd_returns     [$];
  return_t wr_returns     [$];
  int      rd_regrants    [$];
  int      wr_regrants    [$];
  int      fills_seen = 0;
  int      dones_seen = 0;

  // Outputs of the model change on the falling edge
  always @(negedge clk) begin
    sch_rd_credit     <= 1'b0;
    sch_wr_credit     <= 1'b0;
    sch_rd_data_valid <= 1'b0;
    sch_wr_done_valid <= 1'b0;
    if (rst_n) begin
      foreach (rd_regrants[i]) begin
        if (rd_regrants[i] <= cycle) begin
          rd_grant_pending++;
          rd_regrants.delete(i);
          break;
        end
      end
      foreach (wr_regrants[i]) begin
        if (wr_regrants[i] <= cycle) begin
          wr_grant_pending++;
          wr_regrants.delete(i);
          break;
        end
      end
      if (rd_grant_pending > 0 && ($urandom % 4) != 0) begin
        sch_rd_credit <= 1'b1;
        rd_grant_pending--;
        rd_in_hand++;
      end
      if (wr_grant_pending > 0 && ($urandom % 4) != 0) begin
        sch_wr_credit <= 1'b1;
        wr_grant_pending--;
        wr_in_hand++;
      end
      // Returns come out of order across ids, one of each kind a cycle
      foreach (rd_returns[i]) begin
        if (rd_returns[i].due <= cycle) begin
          sch_rd_data_valid <= 1'b1;
          sch_rd_data_id    <= rd_returns[i].id;
          sch_rd_data       <= rd_returns[i].data;
          rd_returns.delete(i);
          break;
        end
      end
      foreach (wr_returns[i]) begin
        if (wr_returns[i].due <= cycle) begin
          sch_wr_done_valid <= 1'b1;
          sch_wr_done_id    <= wr_returns[i].id;
          wr_returns.delete(i);
          break;
        end
      end
    end
  end

  // Served reads in the order taken, with their held flags and codewords
  logic [ID_W+CW_W:0] srv_expect[$];
  int held_served = 0;

  // Reads taken, then commands seen at the scheduler, then reads served. A
  // read taken in this cycle can be served in it, so it is queued first in
  // the same process, whatever order the simulator runs processes in. A
  // command shows one cycle after it leaves the queue, so it is matched
  // before the reads served.
  always @(posedge clk) begin
    if (rst_n && rd_valid && rd_ready) begin
      rd_taken.push_back({rd_line, rd_id});
      rd_taken_held.push_back(rd_held);
      rd_accepted++;
      rd_accept_cycle = cycle;
    end
    if (rst_n && sch_rd_cmd_valid) begin
      rd_cmds++;
      rd_last_cmd_cycle = cycle;
      if (rd_in_hand == 0) fail("read command without a read credit");
      rd_in_hand--;
      if (rd_taken.size() == 0) begin
        fail("read command that the tracker never sent");
      end else begin
        if ({sch_rd_cmd_addr, sch_rd_cmd_id} !== rd_taken[0]) begin
          fail($sformatf("read command %h/%h, expected %h", sch_rd_cmd_addr, sch_rd_cmd_id, rd_taken[0]));
        end
        if (rd_taken_held[0]) fail($sformatf("read command %h/%h for a held read", sch_rd_cmd_addr, sch_rd_cmd_id));
        void'(rd_taken.pop_front());
        void'(rd_taken_held.pop_front());
      end
      if (regrant) rd_regrants.push_back(cycle + 1 + $urandom % slot_delay_max);
      rd_returns.push_back('{cycle + 2 + $urandom % 30, sch_rd_cmd_id, random_codeword()});
    end
    if (rst_n && sch_wr_cmd_valid) begin
      wr_cmds++;
      if (wr_in_hand == 0) fail("write command without a write credit");
      wr_in_hand--;
      if (wr_taken.size() == 0) begin
        fail("write command that the encoder never sent");
      end else begin
        if ({sch_wr_cmd_addr, sch_wr_cmd_id, sch_wr_cmd_data} !== wr_taken[0]) begin
          fail($sformatf("write command %h/%h differs from the one taken", sch_wr_cmd_addr, sch_wr_cmd_id));
        end
        void'(wr_taken.pop_front());
      end
      if (regrant) wr_regrants.push_back(cycle + 1 + $urandom % slot_delay_max);
      wr_returns.push_back('{cycle + 2 + $urandom % 30, sch_wr_cmd_id, '0});
    end
    if (rst_n && lk_take) begin
      served++;
      if (lk_line[1:0] != 2'b00 || !hit_on) fail($sformatf("read of line %h served on a miss", lk_line));
      if (rd_taken.size() == 0) begin
        fail("read served that the tracker never sent");
      end else begin
        if ({lk_line, lk_id} !== rd_taken[0]) begin
          fail($sformatf("read served %h/%h, expected %h", lk_line, lk_id, rd_taken[0]));
        end
        if (rd_taken_held[0]) fail($sformatf("held read %h/%h served by the cache", lk_line, lk_id));
        void'(rd_taken.pop_front());
        void'(rd_taken_held.pop_front());
      end
      srv_expect.push_back({lk_id, 1'b0, line_codeword(lk_line)});
    end

    // A held read leaves from the head without a command, a credit or a
    // lookup, and enters the decoder as zeros
    if (rst_n && u_dut.sif_rd_serve_held) begin
      held_served++;
      if (lk_take || lk_lookup) fail("held read looked up in the cache");
      if (rd_taken.size() == 0) begin
        fail("held read served that the tracker never sent");
      end else begin
        if ({lk_line, lk_id} !== rd_taken[0] || !rd_taken_held[0]) begin
          fail($sformatf("held read served %h/%h, expected %h held %b", lk_line, lk_id, rd_taken[0],
                         rd_taken_held[0]));
        end
        void'(rd_taken.pop_front());
        void'(rd_taken_held.pop_front());
      end
      srv_expect.push_back({lk_id, 1'b1, CW_W'(0)});
    end
  end

  // Returns pass straight through in the same cycle. Served codewords fill
  // the cycles without one, in the order served.
  int srv_seen = 0;
  always @(posedge clk) begin
    if (rst_n && (done_valid !== sch_wr_done_valid)) fail("completion valid differs from the scheduler's");
    if (rst_n && fill_valid !== sch_rd_data_valid) fail("fill valid differs from the scheduler's");
    if (rst_n && sch_rd_data_valid) begin
      fills_seen++;
      if (fill_id !== sch_rd_data_id || fill_codeword !== sch_rd_data) fail("fill id or codeword differs");
      if (srv_fill_valid !== 1'b0) fail("served codeword offered beside a read data return");
    end else if (rst_n && srv_fill_valid) begin
      srv_seen++;
      if (srv_expect.size() == 0) begin
        fail("served codeword with no read served");
      end else begin
        if ({srv_fill_id, srv_fill_held, fill_codeword} !== srv_expect[0]) begin
          fail($sformatf("served codeword for %h out of order", srv_fill_id));
        end
        void'(srv_expect.pop_front());
      end
    end
    if (rst_n && sch_wr_done_valid) begin
      dones_seen++;
      if (done_id !== sch_wr_done_id) fail("write completion id differs");
    end
  end

  // ==========================================================================
  // Sequence
  // ==========================================================================

  task automatic apply_reset();
    @(negedge clk);
    rst_n   = 1'b0;
    rd_odds = 0;
    wr_odds = 0;
    @(negedge clk);
    if (sch_rd_cmd_valid || sch_wr_cmd_valid) fail("command valid in reset");
    rd_taken.delete();
    rd_taken_held.delete();
    wr_taken.delete();
    srv_expect.delete();
    rd_returns.delete();
    wr_returns.delete();
    rd_regrants.delete();
    wr_regrants.delete();
    rd_grant_pending = 0;
    wr_grant_pending = 0;
    rd_in_hand       = 0;
    wr_in_hand       = 0;
    @(posedge clk);
    #2 rst_n = 1'b1;
  endtask

  task automatic wait_quiet(int limit);
    int start = cycle;
    while ((rd_taken.size() != 0 || wr_taken.size() != 0 || srv_expect.size() != 0 || rd_valid || wr_valid) &&
           cycle - start < limit) begin
      @(posedge clk);
    end
    if (rd_taken.size() != 0 || wr_taken.size() != 0) fail("commands still queued after the credits came back");
  endtask

  initial begin
    int cmds_before;

    // No credits after reset: requests from the first cycle queue up and wait
    repeat (2) @(posedge clk);
    rd_odds = 100;
    wr_odds = 100;
    #2 rst_n = 1'b1;
    @(posedge clk);
    if (!(rd_valid && rd_ready && wr_valid && wr_ready)) fail("no transfer in the first cycle after reset");
    repeat (40) @(negedge clk);
    if (rd_cmds != 0 || wr_cmds != 0) fail("command sent before any credit");
    if (rd_accepted != 4 || rd_ready) fail($sformatf("%0d reads taken with no credit, expected 4", rd_accepted));
    if (wr_accepted != WRQ_DEPTH || wr_ready) fail($sformatf("%0d writes taken with no credit", wr_accepted));
    rd_odds          = 0;
    wr_odds          = 0;

    // One credit of each kind releases exactly one command of each kind
    regrant          = 1'b0;
    rd_grant_pending = 1;
    wr_grant_pending = 1;
    repeat (20) @(negedge clk);
    if (rd_cmds != 1 || wr_cmds != 1) fail($sformatf("%0d/%0d commands after one credit each", rd_cmds, wr_cmds));

    // Credits back in full drain both queues
    regrant          = 1'b1;
    slot_delay_max   = 4;
    rd_grant_pending = 16;
    wr_grant_pending = 8;
    wait_quiet(200);
    repeat (40) @(negedge clk);

    // Idle queue and a credit in hand: the command leaves the next cycle
    cmds_before = rd_cmds;
    rd_forced++;
    repeat (4) @(negedge clk);
    if (rd_cmds != cmds_before + 1 || rd_last_cmd_cycle != rd_accept_cycle + 1) begin
      fail($sformatf("read taken at %0d, command at %0d", rd_accept_cycle, rd_last_cmd_cycle));
    end
    wait_quiet(200);

    // Back-to-back reads at one command per cycle
    cmds_before    = rd_cmds;
    slot_delay_max = 1;
    rd_odds        = 100;
    repeat (60) @(negedge clk);
    rd_odds = 0;
    wait_quiet(200);
    if (rd_cmds - cmds_before < 25) fail($sformatf("%0d reads in 60 cycles", rd_cmds - cmds_before));

    // The largest credit count the counter holds
    apply_reset();
    rd_grant_pending = CREDIT_MAX;
    wr_grant_pending = CREDIT_MAX;
    repeat (400) @(negedge clk);
    if (u_dut.sif_rd_credit_q != CREDIT_MAX || u_dut.sif_wr_credit_q != CREDIT_MAX) begin
      fail($sformatf(
           "credit counters %0d/%0d after %0d grants", u_dut.sif_rd_credit_q, u_dut.sif_wr_credit_q, CREDIT_MAX));
    end
    rd_odds = 60;
    wr_odds = 60;
    repeat (600) @(negedge clk);

    // Random traffic with scarce credits, with resets in mid-traffic
    for (int round = 0; round < 6; round++) begin
      apply_reset();
      slot_delay_max   = 2 + $urandom % 40;
      rd_grant_pending = 1 + $urandom % 8;
      wr_grant_pending = 1 + $urandom % 4;
      rd_odds          = 20 + $urandom % 80;
      rd_replace       = round % 2;
      wr_odds          = 20 + $urandom % 80;
      repeat (1500) @(negedge clk);
    end
    rd_odds = 0;
    wr_odds = 0;
    wait_quiet(2000);
    repeat (50) @(negedge clk);

    // Hits with no read credit at all are served, in order with the misses
    // that wait for credits, and spend nothing
    apply_reset();
    cmds_before = rd_cmds;
    hit_on      = 1'b1;
    rd_to_hit   = 1'b1;
    regrant     = 1'b1;
    rd_odds     = 100;
    repeat (100) @(negedge clk);
    if (rd_cmds != cmds_before) fail("read command sent for a hit");
    if (served < 50) fail($sformatf("%0d reads served in 100 cycles of hits with no credit", served));
    rd_to_hit = 1'b0;

    // Held reads with no read credit and the cache off are served as zeros,
    // and spend nothing
    apply_reset();
    cmds_before = rd_cmds;
    hit_on      = 1'b0;
    rd_to_held  = 1'b1;
    rd_odds     = 100;
    repeat (100) @(negedge clk);
    if (rd_cmds != cmds_before) fail("read command sent for a held read");
    if (held_served < 50) fail($sformatf("%0d held reads served in 100 cycles with no credit", held_served));
    rd_to_held = 1'b0;
    hit_on     = 1'b1;

    // Hits and held reads among misses, with credits scarce and returns in
    // the way
    hit_pct  = 50;
    held_pct = 20;
    for (int round = 0; round < 4; round++) begin
      apply_reset();
      slot_delay_max   = 2 + $urandom % 20;
      rd_grant_pending = 1 + $urandom % 8;
      wr_grant_pending = 1 + $urandom % 4;
      rd_odds          = 40 + $urandom % 60;
      rd_replace       = round % 2;
      wr_odds          = 20 + $urandom % 60;
      repeat (1500) @(negedge clk);
    end
    rd_odds = 0;
    wr_odds = 0;
    wait_quiet(2000);
    repeat (50) @(negedge clk);
    hit_on   = 1'b0;
    hit_pct  = 0;
    held_pct = 0;
    $display("%0d reads served by the cache, %0d held reads, %0d served codewords returned, %0d lookups", served,
             held_served, srv_seen, lookups);
    if (srv_seen < 500) fail($sformatf("only %0d served codewords", srv_seen));

    if (errors == 0 && fills_seen > 1000 && dones_seen > 1000) begin
      $display("TEST PASSED: %0d reads and %0d writes sent, %0d fills and %0d completions returned", rd_cmds, wr_cmds,
               fills_seen, dones_seen);
    end else begin
      $display("TEST FAILED: %0d errors, %0d fills, %0d completions", errors, fills_seen, dones_seen);
    end
    $finish;
  end

endmodule
