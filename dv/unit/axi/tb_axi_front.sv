// ============================================================================
// tb_axi_front.sv : AXI front end unit testbench
// ============================================================================

module tb_axi_front;

  // ==========================================================================
  // Settings
  // ==========================================================================

  localparam int ROB_SLOTS = 80;
  localparam logic [1:0] BURST_FIXED = 2'd0;
  localparam logic [1:0] BURST_INCR = 2'd1;
  localparam logic [1:0] BURST_WRAP = 2'd2;

  int   rd_bursts = 300;  // read bursts to issue
  int   wr_bursts = 300;  // write bursts to issue
  int   ids = 8;  // distinct IDs in use
  int   resets = 1;  // resets in mid-traffic
  int   ar_rate = 60;  // percent of cycles a free channel gets a new burst
  int   aw_rate = 60;
  int   w_rate = 80;
  int   rready_pct = 70;
  int   bready_pct = 70;
  int   pipe_ready_pct = 70;
  int   pipe0_ready_pct = -1;  // per pipeline, default pipe_ready_pct
  int   pipe1_ready_pct = -1;
  int   fill_min = 1;
  int   fill_max = 60;
  int   acc_min = 1;
  int   acc_max = 20;
  int   keep_pct = 0;  // percent of line returns kept for read-back
  int   back_min = 1;  // cycles from a kept line's return to its read-back
  int   back_max = 40;
  int   max_len = 31;  // INCR length limit, a few bursts still get 256 beats
  int   region_lines = 48;  // lines in the address pool
  int   perf = 0;  // throughput run
  int   ar_perf = 0;  // AR rate run, single-beat reads to consecutive lines
  int   max_cycles = 400000;
  int   stall_limit = 4000;

  // ==========================================================================
  // Clock, reset and the DUT
  // ==========================================================================

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  always #5 clk = ~clk;

  logic [  7:0] axi_awid = '0;
  logic [ 39:0] axi_awaddr = '0;
  logic [  7:0] axi_awlen = '0;
  logic [  2:0] axi_awsize = '0;
  logic [  1:0] axi_awburst = '0;
  logic         axi_awlock = 1'b0;
  logic         axi_awvalid = 1'b0;
  wire          axi_awready;
  logic [511:0] axi_wdata = '0;
  logic [ 63:0] axi_wstrb = '0;
  logic         axi_wlast = 1'b0;
  logic         axi_wvalid = 1'b0;
  wire          axi_wready;
  wire  [  7:0] axi_bid;
  wire  [  1:0] axi_bresp;
  wire          axi_bvalid;
  logic         axi_bready = 1'b0;
  logic [  7:0] axi_arid = '0;
  logic [ 39:0] axi_araddr = '0;
  logic [  7:0] axi_arlen = '0;
  logic [  2:0] axi_arsize = '0;
  logic [  1:0] axi_arburst = '0;
  logic         axi_arlock = 1'b0;
  logic         axi_arvalid = 1'b0;
  wire          axi_arready;
  wire  [  7:0] axi_rid;
  wire  [511:0] axi_rdata;
  wire  [  1:0] axi_rresp;
  wire          axi_rlast;
  wire          axi_ruser;
  wire          axi_rvalid;
  logic         axi_rready = 1'b0;

  wire          rd_valid           [2];
  logic         rd_ready           [2];
  wire  [ 32:0] rd_line            [2];
  wire  [  6:0] rd_rob             [2];
  wire          wr_valid           [2];
  logic         wr_ready           [2];
  wire  [ 32:0] wr_line            [2];
  wire  [511:0] wr_data            [2];
  wire  [ 63:0] wr_strb            [2];
  logic         wr_accept          [2];
  logic         fill_valid         [2];
  logic [  6:0] fill_slot          [2];
  logic [511:0] fill_data          [2];
  logic         fill_poison        [2];
  logic         fill_error         [2];
  logic         fill_keep          [2];
  logic         back_valid         [2];
  logic [  6:0] back_slot          [2];
  wire  [511:0] back_data          [2];

  initial begin
    for (int p = 0; p < 2; p++) begin
      rd_ready[p]    = 1'b0;
      wr_ready[p]    = 1'b0;
      wr_accept[p]   = 1'b0;
      fill_valid[p]  = 1'b0;
      fill_slot[p]   = '0;
      fill_data[p]   = '0;
      fill_poison[p] = 1'b0;
      fill_error[p]  = 1'b0;
      fill_keep[p]   = 1'b0;
      back_valid[p]  = 1'b0;
      back_slot[p]   = '0;
    end
  end

  snd_axi_front dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .axi_awid       (axi_awid),
      .axi_awaddr     (axi_awaddr),
      .axi_awlen      (axi_awlen),
      .axi_awsize     (axi_awsize),
      .axi_awburst    (axi_awburst),
      .axi_awlock     (axi_awlock),
      .axi_awvalid    (axi_awvalid),
      .axi_awready    (axi_awready),
      .axi_wdata      (axi_wdata),
      .axi_wstrb      (axi_wstrb),
      .axi_wlast      (axi_wlast),
      .axi_wvalid     (axi_wvalid),
      .axi_wready     (axi_wready),
      .axi_bid        (axi_bid),
      .axi_bresp      (axi_bresp),
      .axi_bvalid     (axi_bvalid),
      .axi_bready     (axi_bready),
      .axi_arid       (axi_arid),
      .axi_araddr     (axi_araddr),
      .axi_arlen      (axi_arlen),
      .axi_arsize     (axi_arsize),
      .axi_arburst    (axi_arburst),
      .axi_arlock     (axi_arlock),
      .axi_arvalid    (axi_arvalid),
      .axi_arready    (axi_arready),
      .axi_rid        (axi_rid),
      .axi_rdata      (axi_rdata),
      .axi_rresp      (axi_rresp),
      .axi_rlast      (axi_rlast),
      .axi_ruser      (axi_ruser),
      .axi_rvalid     (axi_rvalid),
      .axi_rready     (axi_rready),
      .rd0_valid      (rd_valid[0]),
      .rd0_ready      (rd_ready[0]),
      .rd0_line       (rd_line[0]),
      .rd0_rob        (rd_rob[0]),
      .rd1_valid      (rd_valid[1]),
      .rd1_ready      (rd_ready[1]),
      .rd1_line       (rd_line[1]),
      .rd1_rob        (rd_rob[1]),
      .wr0_valid      (wr_valid[0]),
      .wr0_ready      (wr_ready[0]),
      .wr0_line       (wr_line[0]),
      .wr0_data       (wr_data[0]),
      .wr0_strb       (wr_strb[0]),
      .wr0_accept     (wr_accept[0]),
      .wr1_valid      (wr_valid[1]),
      .wr1_ready      (wr_ready[1]),
      .wr1_line       (wr_line[1]),
      .wr1_data       (wr_data[1]),
      .wr1_strb       (wr_strb[1]),
      .wr1_accept     (wr_accept[1]),
      .rob0_wr_valid  (fill_valid[0]),
      .rob0_wr_slot   (fill_slot[0]),
      .rob0_wr_data   (fill_data[0]),
      .rob0_wr_poison (fill_poison[0]),
      .rob0_wr_error  (fill_error[0]),
      .rob0_wr_keep   (fill_keep[0]),
      .rob0_back_valid(back_valid[0]),
      .rob0_back_slot (back_slot[0]),
      .rob0_back_data (back_data[0]),
      .rob1_wr_valid  (fill_valid[1]),
      .rob1_wr_slot   (fill_slot[1]),
      .rob1_wr_data   (fill_data[1]),
      .rob1_wr_poison (fill_poison[1]),
      .rob1_wr_error  (fill_error[1]),
      .rob1_wr_keep   (fill_keep[1]),
      .rob1_back_valid(back_valid[1]),
      .rob1_back_slot (back_slot[1]),
      .rob1_back_data (back_data[1])
  );

  // ==========================================================================
  // Bookkeeping
  // ==========================================================================

  typedef struct {
    logic [7:0]  id;
    logic [39:0] addr;
    logic [7:0]  len;
    logic [2:0]  size;
    logic [1:0]  burst;
  } burst_t;

  typedef struct {
    int beat;
    int slot;
    longint due;
  } pend_t;

  int errors = 0;
  longint cycle = 0;
  longint last_progress = 0;

  // Memory model, by channel line index
  logic [511:0] mem[logic [33:0]];

  // Read beats, by serial number
  logic [39:0] rb_addr[int];
  bit rb_last[int];
  bit rb_filled[int];
  logic [511:0] rb_data[int];
  bit rb_poison[int];
  bit rb_error[int];
  int rd_expect[2][$];  // beats each pipeline must get next
  int r_expect[256][$];  // beats each ID must return next
  pend_t rd_pending[2][$];  // dispatched, line not yet returned
  int rb_next = 0;

  // Kept lines, waiting for read-back and then for their data
  typedef struct {
    int slot;
    logic [511:0] data;
    longint due;
  } kept_t;

  kept_t kept[2][$];  // returned with keep, not yet read back
  kept_t back_check[2][$];  // read back, line due on rob_back_data
  int n_kept = 0;
  int n_back = 0;

  // Write beats and bursts, by serial number
  burst_t wburst[int];
  int wb_accepted[int];
  int wb_burst[int];
  logic [39:0] wb_addr[int];
  logic [511:0] wb_data[int];
  logic [63:0] wb_strb[int];
  int wr_expect[2][$];
  pend_t wr_pending[2][$];  // dispatched, accept pulse not yet sent
  longint wr_last_due[2];
  int aw_order[$];  // bursts by AW handshake, for B
  int w_order[$];  // bursts by AW issue, for W
  int w_beat = 0;
  int wb_next = 0;
  int wbeat_next = 0;

  // Presented transfers
  burst_t ar_cur;
  int ar_cur_first;
  burst_t aw_cur;
  int aw_cur_num;
  int w_cur_num;
  int w_cur_beat;

  int rd_issued = 0;
  int wr_issued = 0;
  int resets_left;
  longint reset_at;
  int reset_len = 0;
  bit first_after_reset = 1'b0;
  bit second_after_reset = 1'b0;

  // Throughput
  longint r_first = -1, r_last = -1, r_count = 0;
  longint w_first = -1, w_last = -1, w_count = 0;
  longint ar_first = -1, ar_last = -1, ar_count = 0, ar_stall = 0;
  int ar_line = 0;

  // ==========================================================================
  // Helpers
  // ==========================================================================

  task automatic fail(input string msg);
    errors++;
    $error("cycle %0d: %s", cycle, msg);
    if (errors > 20) begin
      $display("TEST FAILED: too many errors");
      $finish;
    end
  endtask

  function automatic int urange(input int lo, input int hi);
    if (hi <= lo) return lo;
    return lo + int'($urandom_range(hi - lo));
  endfunction

  function automatic bit chance(input int pct);
    return int'($urandom_range(99)) < pct;
  endfunction

  function automatic logic [511:0] rand_line();
    logic [511:0] v;
    for (int k = 0; k < 16; k++) v[32*k+:32] = $urandom;
    return v;
  endfunction

  function automatic logic [511:0] mem_read(input logic [33:0] key);
    if (!mem.exists(key)) mem[key] = {16{key[31:0] ^ 32'h5a5a_0f0f}} ^ {key, 478'd0};
    return mem[key];
  endfunction

  // Beat address as the AXI4 pseudocode gives it
  function automatic logic [39:0] beat_addr(input burst_t b, input int n);
    longint unsigned nb = 64'd1 << b.size;
    longint unsigned start = b.addr;
    longint unsigned aligned = (start / nb) * nb;
    longint unsigned total = nb * (longint'(b.len) + 1);
    longint unsigned lower = (start / total) * total;
    longint unsigned a;
    if (b.burst == BURST_FIXED || n == 0) return b.addr;
    a = aligned + longint'(n) * nb;
    if (b.burst == BURST_WRAP && a >= lower + total) a = a - total;
    return a[39:0];
  endfunction

  function automatic burst_t rand_burst();
    burst_t b;
    int kind;
    int line;
    b.id   = 8'(($urandom_range(ids - 1) * 37 + 5) & 8'hff);
    kind   = urange(0, 9);
    b.size = perf ? 3'd6 : 3'(urange(0, 6));
    if (perf) begin
      b.burst = BURST_INCR;
      b.len   = 8'd15;
    end else if (kind < 2) begin
      b.burst = BURST_FIXED;
      b.len   = 8'(urange(0, 15));
    end else if (kind < 5) begin
      b.burst = BURST_WRAP;
      b.len   = 8'((2 << urange(0, 3)) - 1);
    end else begin
      b.burst = BURST_INCR;
      b.len   = chance(2) ? 8'd255 : 8'(urange(0, max_len));
    end
    line   = urange(0, region_lines - 1);
    b.addr = {6'h2a, 6'(urange(0, 3)), 22'd0, 6'd0} + 40'(line) * 64 + 40'(urange(0, 63));
    // WRAP starts aligned to the size, as AXI4 requires
    if (b.burst == BURST_WRAP || perf) b.addr = b.addr & ~40'((64'd1 << b.size) - 1);
    if (perf) b.addr[5:0] = 6'd0;
    return b;
  endfunction

  // One full line each, on consecutive lines so that the pipelines alternate
  function automatic burst_t line_burst();
    burst_t b;
    b.id    = 8'(($urandom_range(ids - 1) * 37 + 5) & 8'hff);
    b.size  = 3'd6;
    b.burst = BURST_INCR;
    b.len   = 8'd0;
    b.addr  = {6'h2a, 28'd0, 6'd0} + 40'(ar_line) * 64;
    ar_line++;
    return b;
  endfunction

  // Strobes: full, none, the beat's own lanes, or random
  function automatic logic [63:0] rand_strb(input burst_t b, input int n);
    logic [39:0] a = beat_addr(b, n);
    int nb = 1 << b.size;
    int lo = int'(a[5:0]);
    int hi = (int'(a[5:0]) / nb) * nb + nb;
    logic [63:0] s = '0;
    case (urange(
        0, 5
    ))
      0: s = '1;
      1: s = '0;
      2, 3: for (int k = lo; k < hi; k++) s[k] = 1'b1;
      default: s = {$urandom, $urandom};
    endcase
    return s;
  endfunction

  function automatic int outstanding();
    int n = 0;
    for (int i = 0; i < 256; i++) n += r_expect[i].size();
    return n + aw_order.size() + w_order.size() + rd_pending[0].size() + rd_pending[1].size() +
        wr_pending[0].size() + wr_pending[1].size() + kept[0].size() + kept[1].size() + back_check[0].size() +
        back_check[1].size();
  endfunction

  // ==========================================================================
  // Reset of every model
  // ==========================================================================

  task automatic drop_all();
    for (int i = 0; i < 256; i++) r_expect[i].delete();
    for (int p = 0; p < 2; p++) begin
      rd_expect[p].delete();
      rd_pending[p].delete();
      wr_expect[p].delete();
      wr_pending[p].delete();
      wr_last_due[p] = 0;
      kept[p].delete();
      back_check[p].delete();
    end
    aw_order.delete();
    w_order.delete();
    w_beat = 0;
  endtask

  // ==========================================================================
  // Checks of observed transfers
  // ==========================================================================

  task automatic observe();
    // Outputs while in reset
    if (!rst_n) begin
      if ({axi_arready, axi_awready, axi_wready, axi_rvalid, axi_bvalid, rd_valid[0], rd_valid[1], wr_valid[0],
           wr_valid[1]} !== 9'd0)
        fail("ready or valid output high in reset");
      return;
    end

    // The readies rise at the first edge after the release, so the transfers
    // presented in the first cycle must be taken in the second
    if (second_after_reset) begin
      if (axi_arvalid && !axi_arready) fail("AR not accepted in the second cycle after reset");
      if (axi_awvalid && !axi_awready) fail("AW not accepted in the second cycle after reset");
      second_after_reset = 1'b0;
    end
    if (first_after_reset) begin
      if (axi_arready || axi_awready || axi_wready) fail("ready high in the first cycle after reset");
      first_after_reset  = 1'b0;
      second_after_reset = 1'b1;
    end

    // AR
    if (axi_arvalid && axi_arready) begin
      for (int n = 0; n <= ar_cur.len; n++) begin
        int k = rb_next++;
        rb_addr[k]   = beat_addr(ar_cur, n);
        rb_last[k]   = (n == ar_cur.len);
        rb_filled[k] = 1'b0;
        rd_expect[rb_addr[k][6]].push_back(k);
        r_expect[ar_cur.id].push_back(k);
      end
      if (ar_first < 0) ar_first = cycle;
      ar_last = cycle;
      ar_count++;
      last_progress = cycle;
    end
    if (axi_arvalid && !axi_arready && ar_first >= 0) ar_stall++;

    // AW
    if (axi_awvalid && axi_awready) begin
      aw_order.push_back(aw_cur_num);
      last_progress = cycle;
    end

    // W
    if (axi_wvalid && axi_wready) begin
      burst_t b = wburst[w_cur_num];
      int k = wbeat_next++;
      wb_burst[k] = w_cur_num;
      wb_addr[k]  = beat_addr(b, w_cur_beat);
      wb_data[k]  = axi_wdata;
      wb_strb[k]  = axi_wstrb;
      wr_expect[wb_addr[k][6]].push_back(k);
      if (w_first < 0) w_first = cycle;
      w_last = cycle;
      w_count++;
      last_progress = cycle;
    end

    // Read beats into the pipelines
    for (int p = 0; p < 2; p++) begin
      if (rd_valid[p] && rd_ready[p]) begin
        pend_t e;
        if (rd_expect[p].size() == 0) begin
          fail($sformatf("pipeline %0d got an unexpected read beat, line %h", p, rd_line[p]));
        end else begin
          int k = rd_expect[p].pop_front();
          if (rd_line[p] !== rb_addr[k][39:7])
            fail($sformatf("pipeline %0d read beat %0d line %h, expected %h", p, k, rd_line[p], rb_addr[k][39:7]));
          if (rd_rob[p] >= ROB_SLOTS) fail($sformatf("reorder slot %0d out of range", rd_rob[p]));
          for (int i = 0; i < rd_pending[p].size(); i++)
          if (rd_pending[p][i].slot == rd_rob[p])
            fail($sformatf("pipeline %0d reorder slot %0d given twice", p, rd_rob[p]));
          for (int i = 0; i < kept[p].size(); i++)
          if (kept[p][i].slot == rd_rob[p])
            fail($sformatf("pipeline %0d reorder slot %0d given while its line is kept", p, rd_rob[p]));
          e.beat = k;
          e.slot = rd_rob[p];
          e.due  = cycle + urange(fill_min, fill_max);
          rd_pending[p].push_back(e);
        end
        last_progress = cycle;
      end
    end

    // Kept lines read back, due in the second cycle after the read-back
    for (int p = 0; p < 2; p++) begin
      if (back_check[p].size() != 0 && back_check[p][0].due == cycle) begin
        kept_t e = back_check[p].pop_front();
        if (back_data[p] !== e.data)
          fail($sformatf("pipeline %0d read-back of reorder slot %0d data differs", p, e.slot));
        n_back++;
        last_progress = cycle;
      end
    end

    // Write beats into the pipelines
    for (int p = 0; p < 2; p++) begin
      if (wr_valid[p] && wr_ready[p]) begin
        pend_t e;
        if (wr_expect[p].size() == 0) begin
          fail($sformatf("pipeline %0d got an unexpected write beat, line %h", p, wr_line[p]));
        end else begin
          int k = wr_expect[p].pop_front();
          if (wr_line[p] !== wb_addr[k][39:7])
            fail($sformatf("pipeline %0d write beat %0d line %h, expected %h", p, k, wr_line[p], wb_addr[k][39:7]));
          if (wr_data[p] !== wb_data[k]) fail($sformatf("pipeline %0d write beat %0d data differs", p, k));
          if (wr_strb[p] !== wb_strb[k])
            fail($sformatf("pipeline %0d write beat %0d strobes %h, expected %h", p, k, wr_strb[p], wb_strb[k]));
          e.beat = k;
          e.slot = 0;
          e.due  = cycle + urange(acc_min, acc_max);
          if (e.due < wr_last_due[p]) e.due = wr_last_due[p];
          wr_last_due[p] = e.due;
          wr_pending[p].push_back(e);
        end
        last_progress = cycle;
      end
    end

    // R
    if (axi_rvalid && axi_rready) begin
      if (r_expect[axi_rid].size() == 0) begin
        fail($sformatf("R beat for ID %h with nothing outstanding", axi_rid));
      end else begin
        int k = r_expect[axi_rid].pop_front();
        if (!rb_filled[k]) fail($sformatf("R beat %0d (ID %h) before its line was returned", k, axi_rid));
        else begin
          if (axi_rdata !== rb_data[k])
            fail($sformatf("R beat %0d (ID %h, addr %h) data differs", k, axi_rid, rb_addr[k]));
          if (axi_rresp !== (rb_error[k] ? 2'b10 : 2'b00))
            fail($sformatf("R beat %0d RRESP %0d, error flag %0d", k, axi_rresp, rb_error[k]));
          if (axi_ruser !== rb_poison[k])
            fail($sformatf("R beat %0d RUSER %0d, poison flag %0d", k, axi_ruser, rb_poison[k]));
        end
        if (axi_rlast !== rb_last[k]) fail($sformatf("R beat %0d RLAST %0d, expected %0d", k, axi_rlast, rb_last[k]));
      end
      if (r_first < 0) r_first = cycle;
      r_last = cycle;
      r_count++;
      last_progress = cycle;
    end

    // B
    if (axi_bvalid && axi_bready) begin
      if (aw_order.size() == 0) begin
        fail($sformatf("B for ID %h with nothing outstanding", axi_bid));
      end else begin
        int b = aw_order.pop_front();
        if (axi_bid !== wburst[b].id) fail($sformatf("B ID %h, expected %h (burst %0d)", axi_bid, wburst[b].id, b));
        if (axi_bresp !== 2'b00) fail($sformatf("BRESP %0d", axi_bresp));
        if (wb_accepted[b] != int'(wburst[b].len) + 1)
          fail($sformatf("B for burst %0d after %0d of %0d beats accepted", b, wb_accepted[b], int'(wburst[b].len) + 1
               ));
        wb_accepted[b] = -1000;
      end
      last_progress = cycle;
    end
  endtask

  // ==========================================================================
  // Drivers
  // ==========================================================================

  task automatic drive();
    // Master AR
    if (!axi_arvalid || axi_arready) begin
      if (rd_issued < rd_bursts && (chance(ar_rate) || first_after_reset)) begin
        ar_cur = ar_perf ? line_burst() : rand_burst();
        rd_issued++;
        axi_arid    <= ar_cur.id;
        axi_araddr  <= ar_cur.addr;
        axi_arlen   <= ar_cur.len;
        axi_arsize  <= ar_cur.size;
        axi_arburst <= ar_cur.burst;
        axi_arlock  <= chance(10);
        axi_arvalid <= 1'b1;
      end else begin
        axi_arvalid <= 1'b0;
      end
    end

    // Master AW, with W free to run ahead of its AW
    if (!axi_awvalid || axi_awready) begin
      if (wr_issued < wr_bursts && (chance(aw_rate) || first_after_reset)) begin
        burst_t b = rand_burst();
        aw_cur_num              = wb_next++;
        wburst[aw_cur_num]      = b;
        wb_accepted[aw_cur_num] = 0;
        w_order.push_back(aw_cur_num);
        wr_issued++;
        axi_awid    <= b.id;
        axi_awaddr  <= b.addr;
        axi_awlen   <= b.len;
        axi_awsize  <= b.size;
        axi_awburst <= b.burst;
        axi_awlock  <= chance(10);
        axi_awvalid <= 1'b1;
      end else begin
        axi_awvalid <= 1'b0;
      end
    end

    // Master W
    if (!axi_wvalid || axi_wready) begin
      if (w_order.size() != 0 && (chance(w_rate) || first_after_reset)) begin
        burst_t b = wburst[w_order[0]];
        w_cur_num  = w_order[0];
        w_cur_beat = w_beat;
        axi_wdata  <= rand_line();
        axi_wstrb  <= perf ? '1 : rand_strb(b, w_beat);
        axi_wlast  <= (w_beat == int'(b.len));
        axi_wvalid <= 1'b1;
        if (w_beat == int'(b.len)) begin
          w_beat = 0;
          void'(w_order.pop_front());
        end else begin
          w_beat++;
        end
      end else begin
        axi_wvalid <= 1'b0;
      end
    end

    axi_rready <= chance(rready_pct);
    axi_bready <= chance(bready_pct);

    for (int p = 0; p < 2; p++) begin
      int pick[$];

      // Pipeline intake
      rd_ready[p] <= chance(p ? pipe1_ready_pct : pipe0_ready_pct);
      wr_ready[p] <= chance(p ? pipe1_ready_pct : pipe0_ready_pct);

      // Read-back, any due kept line in any order. The line is expected two
      // cycles after the DUT sees the request, which is one cycle from now.
      pick.delete();
      for (int i = 0; i < kept[p].size(); i++) if (kept[p][i].due <= cycle) pick.push_back(i);
      if (pick.size() != 0) begin
        int i = pick[urange(0, pick.size()-1)];
        kept_t e = kept[p][i];
        e.due = cycle + 3;
        back_check[p].push_back(e);
        kept[p].delete(i);
        back_valid[p] <= 1'b1;
        back_slot[p]  <= 7'(e.slot);
      end else begin
        back_valid[p] <= 1'b0;
        back_slot[p]  <= 7'($urandom);
      end

      // Line return, any due read in any order
      pick.delete();
      for (int i = 0; i < rd_pending[p].size(); i++) if (rd_pending[p][i].due <= cycle) pick.push_back(i);
      if (pick.size() != 0) begin
        int i = pick[urange(0, pick.size()-1)];
        int k = rd_pending[p][i].beat;
        bit keep = chance(keep_pct);
        rb_data[k]   = mem_read(rb_addr[k][39:6]);
        rb_poison[k] = perf ? 1'b0 : chance(10);
        rb_error[k]  = perf ? 1'b0 : chance(10);
        rb_filled[k] = 1'b1;
        fill_valid[p]  <= 1'b1;
        fill_slot[p]   <= 7'(rd_pending[p][i].slot);
        fill_data[p]   <= rb_data[k];
        fill_poison[p] <= rb_poison[k];
        fill_error[p]  <= rb_error[k];
        fill_keep[p]   <= keep;
        if (keep) begin
          kept_t e;
          e.slot = rd_pending[p][i].slot;
          e.data = rb_data[k];
          e.due  = cycle + urange(back_min, back_max);
          kept[p].push_back(e);
          n_kept++;
        end
        rd_pending[p].delete(i);
      end else begin
        fill_valid[p] <= 1'b0;
        fill_slot[p]  <= 7'($urandom);
        fill_data[p]  <= rand_line();
        fill_keep[p]  <= 1'b0;
      end

      // Tracker accepts, in dispatch order
      if (wr_pending[p].size() != 0 && wr_pending[p][0].due <= cycle) begin
        int k = wr_pending[p][0].beat;
        logic [511:0] line = mem_read(wb_addr[k][39:6]);
        for (int j = 0; j < 64; j++) if (wb_strb[k][j]) line[8*j+:8] = wb_data[k][8*j+:8];
        mem[wb_addr[k][39:6]] = line;
        if (wb_accepted[wb_burst[k]] < 0) fail($sformatf("write beat %0d accepted after its B", k));
        wb_accepted[wb_burst[k]]++;
        void'(wr_pending[p].pop_front());
        wr_accept[p] <= 1'b1;
      end else begin
        wr_accept[p] <= 1'b0;
      end
    end
  endtask

  task automatic quiet_all();
    axi_arvalid <= 1'b0;
    axi_awvalid <= 1'b0;
    axi_wvalid  <= 1'b0;
    axi_rready  <= 1'b0;
    axi_bready  <= 1'b0;
    for (int p = 0; p < 2; p++) begin
      rd_ready[p]   <= 1'b0;
      wr_ready[p]   <= 1'b0;
      wr_accept[p]  <= 1'b0;
      fill_valid[p] <= 1'b0;
      fill_keep[p]  <= 1'b0;
      back_valid[p] <= 1'b0;
    end
  endtask

  // ==========================================================================
  // Main loop
  // ==========================================================================

  // Reset asserted before the first edge, released by the main loop
  initial #1 rst_n = 1'b0;

  initial begin
    void'($value$plusargs("rd_bursts=%d", rd_bursts));
    void'($value$plusargs("wr_bursts=%d", wr_bursts));
    void'($value$plusargs("ids=%d", ids));
    void'($value$plusargs("resets=%d", resets));
    void'($value$plusargs("ar_rate=%d", ar_rate));
    void'($value$plusargs("aw_rate=%d", aw_rate));
    void'($value$plusargs("w_rate=%d", w_rate));
    void'($value$plusargs("rready=%d", rready_pct));
    void'($value$plusargs("bready=%d", bready_pct));
    void'($value$plusargs("pipe_ready=%d", pipe_ready_pct));
    void'($value$plusargs("pipe0_ready=%d", pipe0_ready_pct));
    void'($value$plusargs("pipe1_ready=%d", pipe1_ready_pct));
    void'($value$plusargs("fill_min=%d", fill_min));
    void'($value$plusargs("fill_max=%d", fill_max));
    void'($value$plusargs("acc_min=%d", acc_min));
    void'($value$plusargs("acc_max=%d", acc_max));
    void'($value$plusargs("keep=%d", keep_pct));
    void'($value$plusargs("back_min=%d", back_min));
    void'($value$plusargs("back_max=%d", back_max));
    void'($value$plusargs("max_len=%d", max_len));
    void'($value$plusargs("region_lines=%d", region_lines));
    void'($value$plusargs("perf=%d", perf));
    void'($value$plusargs("ar_perf=%d", ar_perf));
    void'($value$plusargs("max_cycles=%d", max_cycles));
    if (perf) begin
      ar_rate         = 100;
      aw_rate         = 100;
      w_rate          = 100;
      rready_pct      = 100;
      bready_pct      = 100;
      pipe_ready_pct  = 100;
      pipe0_ready_pct = 100;
      pipe1_ready_pct = 100;
      resets          = 0;
    end
    if (ar_perf) begin
      ar_rate         = 100;
      rready_pct      = 100;
      pipe_ready_pct  = 100;
      pipe0_ready_pct = 100;
      pipe1_ready_pct = 100;
      resets          = 0;
    end
    // A read-back never meets the write of its own line
    if (back_min < 1) back_min = 1;
    if (pipe0_ready_pct < 0) pipe0_ready_pct = pipe_ready_pct;
    if (pipe1_ready_pct < 0) pipe1_ready_pct = pipe_ready_pct;
    resets_left = resets;
    reset_at    = resets ? urange(300, 3000) : -1;
    reset_len   = urange(1, 5);
  end

  always @(posedge clk) begin
    observe();

    // Reset sequencing: hold for a few cycles, release with traffic waiting
    if (!rst_n) begin
      reset_len--;
      if (reset_len <= 0) begin
        rst_n <= 1'b1;
        first_after_reset = 1'b1;
        drive();
      end
    end else if (cycle == reset_at) begin
      $display("cycle %0d: reset in mid-traffic with %0d transfers outstanding", cycle, outstanding());
      rst_n <= 1'b0;
      drop_all();
      quiet_all();
      resets_left--;
      reset_len = urange(1, 5);
      reset_at  = resets_left > 0 ? cycle + urange(500, 3000) : -1;
    end else begin
      drive();
    end

    // Progress and finish
    if (rst_n && rd_issued >= rd_bursts && wr_issued >= wr_bursts && !axi_arvalid && !axi_awvalid &&
        outstanding() == 0 && resets_left == 0)
      finish_test();
    if (outstanding() != 0 && cycle - last_progress > stall_limit) begin
      $display("TEST FAILED: no progress for %0d cycles, %0d transfers outstanding", stall_limit, outstanding());
      $finish;
    end
    if (cycle >= max_cycles) begin
      $display("TEST FAILED: watchdog at cycle %0d, %0d transfers outstanding", cycle, outstanding());
      $finish;
    end
    cycle++;
  end

  task automatic finish_test();
    int spare_fills = 0;
    for (int p = 0; p < 2; p++) spare_fills += rd_expect[p].size() + wr_expect[p].size();
    if (spare_fills != 0) fail($sformatf("%0d beats never dispatched", spare_fills));

    // With every beat out and every kept line read back, no slot may stay taken
    for (int p = 0; p < 2; p++) begin
      logic [ROB_SLOTS-1:0] taken = p ? dut.u_read.u_rob1.rob_busy_q | dut.u_read.u_rob1.rob_kept_q :
          dut.u_read.u_rob0.rob_busy_q | dut.u_read.u_rob0.rob_kept_q;
      if (taken != '0) fail($sformatf("pipeline %0d reorder slots still taken at the end: %h", p, taken));
    end

    $display("cycles %0d, read bursts %0d (%0d beats), write bursts %0d (%0d beats)", cycle, rd_issued, rb_next,
             wr_issued, wbeat_next);
    if (keep_pct != 0) $display("kept lines %0d, read back and checked %0d", n_kept, n_back);
    if (perf) begin
      real r_rate = real'(r_count) / real'(r_last - r_first + 1);
      real w_rate_seen = real'(w_count) / real'(w_last - w_first + 1);
      $display("throughput: R %0.3f beats per cycle, W %0.3f beats per cycle", r_rate, w_rate_seen);
      if (r_rate < 0.95) fail("R throughput below one beat per cycle");
      if (w_rate_seen < 0.95) fail("W throughput below one beat per cycle");
    end
    if (ar_perf) begin
      // Counted from the first to the last AR handshake
      real ar_seen = real'(ar_count - 1) / real'(ar_last - ar_first);
      $display("throughput: AR %0.3f transfers per cycle, ARREADY low in %0d cycles with ARVALID high", ar_seen,
               ar_stall);
      if (ar_count - 1 != ar_last - ar_first) fail("AR throughput below one transfer per cycle");
    end
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  endtask

endmodule
