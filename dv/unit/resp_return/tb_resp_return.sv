// ============================================================================
// tb_resp_return.sv : order, fairness, stall and release test of the merge
// ============================================================================

module tb_resp_return;

  localparam WATCHDOG_CYCLES = 100000;
  localparam SOURCES = 3;
  localparam SRC_DECERR = 2;
  localparam QUEUE_DEPTH = 4;
  localparam logic [1:0] ST_DECERR = 2'd3;

  // Phases
  localparam PHASE_RANDOM = 0;
  localparam PHASE_SATURATE = 1;
  localparam PHASE_LATENCY = 2;
  localparam PHASE_STALL = 3;
  localparam PHASES = 4;

  // ==========================================================================
  // Clock, reset and watchdog
  // ==========================================================================

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  always #5 clk = ~clk;

  int cycles = 0;
  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles >= WATCHDOG_CYCLES) begin
      $display("TEST FAILED: watchdog after %0d cycles", cycles);
      $finish;
    end
  end

  // ==========================================================================
  // Device under test
  // ==========================================================================

  logic         src_valid     [SOURCES];
  wire          src_ready     [SOURCES];
  logic [  9:0] src_tag       [SOURCES];
  logic [127:0] src_data      [SOURCES];
  logic [  1:0] src_status    [SOURCES];
  logic [  7:0] src_requester [SOURCES];
  logic [  1:0] src_class     [SOURCES];
  logic         src_counted   [SOURCES];
  wire          amo_rsp_valid;
  logic         amo_rsp_ready;
  wire  [  9:0] amo_rsp_tag;
  wire  [127:0] amo_rsp_data;
  wire  [  1:0] amo_rsp_status;
  wire          done_valid;
  wire  [  7:0] done_src;
  wire  [  1:0] done_class;

  snd_resp_return u_dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .rsp0_valid     (src_valid[0]),
      .rsp0_ready     (src_ready[0]),
      .rsp0_tag       (src_tag[0]),
      .rsp0_data      (src_data[0]),
      .rsp0_status    (src_status[0]),
      .pipe0_rsp_src  (src_requester[0]),
      .pipe0_rsp_class(src_class[0]),
      .rsp1_valid     (src_valid[1]),
      .rsp1_ready     (src_ready[1]),
      .rsp1_tag       (src_tag[1]),
      .rsp1_data      (src_data[1]),
      .rsp1_status    (src_status[1]),
      .pipe1_rsp_src  (src_requester[1]),
      .pipe1_rsp_class(src_class[1]),
      .decerr_valid   (src_valid[SRC_DECERR]),
      .decerr_ready   (src_ready[SRC_DECERR]),
      .decerr_tag     (src_tag[SRC_DECERR]),
      .decerr_src     (src_requester[SRC_DECERR]),
      .decerr_class   (src_class[SRC_DECERR]),
      .decerr_counted (src_counted[SRC_DECERR]),
      .amo_rsp_valid  (amo_rsp_valid),
      .amo_rsp_ready  (amo_rsp_ready),
      .amo_rsp_tag    (amo_rsp_tag),
      .amo_rsp_data   (amo_rsp_data),
      .amo_rsp_status (amo_rsp_status),
      .done_valid     (done_valid),
      .done_src       (done_src),
      .done_class     (done_class)
  );

  // ==========================================================================
  // Scoreboard
  // ==========================================================================

  typedef struct {
    logic [9:0]   tag;
    logic [127:0] data;
    logic [1:0]   status;
    logic [7:0]   requester;
    logic [1:0]   class_of;
    bit           counted;
    int           sent;
  } response_t;

  int        errors = 0;
  int        phase;
  int        delivered           [SOURCES];
  int        held                [SOURCES];
  int        latency_checked = 0;
  int        rotation_checked = 0;
  int        released = 0;
  int        uncounted = 0;
  response_t expected            [SOURCES] [$];
  int        last_sources        [$];

  task automatic fail(input string message);
    errors++;
    if (errors <= 10) $display("error at cycle %0d: %s", cycles, message);
  endtask

  always @(negedge rst_n) begin
    for (int s = 0; s < SOURCES; s++) begin
      expected[s].delete();
      held[s] = 0;
    end
    last_sources.delete();
  end

  logic         stall_seen;
  logic [139:0] stall_payload;

  // The readies rise at the first clock edge after the reset release
  logic live = 1'b0;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) live <= 1'b0;
    else live <= 1'b1;
  end

  always @(posedge clk) begin
    if (rst_n) begin
      // Pipeline queues are full exactly when their ready is low
      for (int s = 0; s < SRC_DECERR; s++) begin
        if (src_ready[s] !== (live && held[s] < QUEUE_DEPTH)) begin
          fail($sformatf("rsp%0d_ready %b with %0d responses held", s, src_ready[s], held[s]));
        end
      end

      // A stalled response stays as it was
      if (stall_seen && (amo_rsp_valid !== 1'b1 || {amo_rsp_tag, amo_rsp_data, amo_rsp_status} !== stall_payload)) begin
        fail("response changed or dropped while the channel stalled");
      end
      stall_seen    <= amo_rsp_valid && !amo_rsp_ready;
      stall_payload <= {amo_rsp_tag, amo_rsp_data, amo_rsp_status};

      // A decode error is taken in the cycle it is on the channel
      if (src_valid[SRC_DECERR] && src_ready[SRC_DECERR]) begin
        response_t r;
        r.tag       = src_tag[SRC_DECERR];
        r.data      = '0;
        r.status    = ST_DECERR;
        r.requester = src_requester[SRC_DECERR];
        r.class_of  = src_class[SRC_DECERR];
        r.counted   = src_counted[SRC_DECERR];
        r.sent      = cycles;
        expected[SRC_DECERR].push_back(r);
      end

      if (amo_rsp_valid && amo_rsp_ready) begin
        int s;
        response_t r;
        logic all_waiting;
        all_waiting = expected[0].size() > 0 && expected[1].size() > 0 && src_valid[SRC_DECERR];
        // The tag names its source in its top two bits
        s = int'(amo_rsp_tag[9:8]);
        if (s >= SOURCES || expected[s].size() == 0) begin
          fail($sformatf("response tag %h not expected", amo_rsp_tag));
        end else begin
          r = expected[s].pop_front();
          if (amo_rsp_tag !== r.tag || amo_rsp_data !== r.data || amo_rsp_status !== r.status) begin
            fail($sformatf("source %0d: expected tag %h status %0d data %h, seen tag %h status %0d data %h", s, r.tag,
                           r.status, r.data, amo_rsp_tag, amo_rsp_status, amo_rsp_data));
          end
          // A counted response releases its requester and class as it is taken
          if (done_valid !== r.counted) begin
            fail($sformatf("tag %h: done_valid %b, counted %b", r.tag, done_valid, r.counted));
          end else if (r.counted && (done_src !== r.requester || done_class !== r.class_of)) begin
            fail($sformatf("tag %h: released requester %0d class %0d, expected %0d class %0d", r.tag, done_src,
                           done_class, r.requester, r.class_of));
          end
          if (r.counted) released++;
          else uncounted++;
          if (s != SRC_DECERR) begin
            if (cycles < r.sent + 1) fail("response on the channel in the cycle it was sent");
            if (phase == PHASE_LATENCY) begin
              if (cycles != r.sent + 1) fail($sformatf("response out %0d cycles after it was sent", cycles - r.sent));
              latency_checked++;
            end
            held[s]--;
          end
          delivered[s]++;

          // Round-robin: three responses in a row taken while every source
          // waits come from three sources
          if (phase == PHASE_SATURATE && all_waiting) begin
            last_sources.push_back(s);
            if (last_sources.size() > 3) void'(last_sources.pop_front());
            if (last_sources.size() == 3) begin
              if (last_sources[0] == last_sources[1] || last_sources[1] == last_sources[2] ||
                  last_sources[0] == last_sources[2]) begin
                fail($sformatf("sources %0d %0d %0d in a row while all wait", last_sources[0], last_sources[1],
                               last_sources[2]));
              end
              rotation_checked++;
            end
          end else begin
            last_sources.delete();
          end
        end
      end

      if (!(amo_rsp_valid && amo_rsp_ready) && done_valid !== 1'b0) fail("done_valid high without a response handshake");

      for (int s = 0; s < SRC_DECERR; s++) begin
        if (src_valid[s] && src_ready[s]) begin
          response_t r;
          r.tag       = src_tag[s];
          r.data      = src_data[s];
          r.status    = src_status[s];
          r.requester = src_requester[s];
          r.class_of  = src_class[s];
          r.counted   = 1'b1;
          r.sent      = cycles;
          expected[s].push_back(r);
          held[s]++;
        end
      end
    end else begin
      stall_seen <= 1'b0;
    end
  end

  // ==========================================================================
  // Sources hold each response until it is taken
  // ==========================================================================

  logic [7:0] sequence_number[SOURCES];
  logic       src_ready_seen [SOURCES];

  always @(posedge clk) begin
    for (int s = 0; s < SOURCES; s++) src_ready_seen[s] <= src_ready[s];
  end

  task automatic new_response(input int s);
    src_valid[s]     = 1'b1;
    src_tag[s]       = {2'(s), sequence_number[s]};
    src_data[s]      = {$urandom, $urandom, $urandom, $urandom};
    src_status[s]    = 2'($urandom_range(0, 2));
    src_requester[s] = 8'($urandom);
    src_class[s]     = 2'($urandom);
    src_counted[s]   = (s != SRC_DECERR) || ($urandom_range(0, 3) != 0);
    sequence_number[s]++;
  endtask

  task automatic idle_source(input int s);
    src_valid[s]     = 1'b0;
    src_tag[s]       = 10'($urandom);
    src_data[s]      = {$urandom, $urandom, $urandom, $urandom};
    src_status[s]    = 2'($urandom);
    src_requester[s] = 8'($urandom);
    src_class[s]     = 2'($urandom);
    src_counted[s]   = 1'($urandom);
  endtask

  function automatic int offer_pct(input int s);
    case (phase)
      PHASE_SATURATE: return 100;
      PHASE_LATENCY:  return (s == cycles / 16 % SOURCES && cycles % 4 == 0) ? 100 : 0;
      PHASE_STALL:    return (s == 1) ? 0 : 80;
      default:        return 40;
    endcase
  endfunction

  function automatic logic channel_ready();
    case (phase)
      PHASE_SATURATE: return 1'b1;
      PHASE_LATENCY:  return 1'b1;
      PHASE_STALL:    return (cycles % 100) >= 80;
      default:        return $urandom_range(0, 99) < 60;
    endcase
  endfunction

  task automatic step();
    @(negedge clk);
    for (int s = 0; s < SOURCES; s++) begin
      if (src_valid[s] && src_ready_seen[s]) idle_source(s);
      if (!src_valid[s]) begin
        if ($urandom_range(0, 99) < offer_pct(s)) new_response(s);
        else idle_source(s);
      end
    end
    amo_rsp_ready = channel_ready();
  endtask

  task automatic reset_in_traffic();
    @(negedge clk);
    rst_n = 1'b0;
    for (int s = 0; s < SOURCES; s++) idle_source(s);
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    // A response offered in the first cycle after reset is taken in the next
    new_response(0);
    #1;
    if (src_ready[0] !== 1'b0) fail("rsp0_ready high in the first cycle after reset");
    @(posedge clk);
    #1;
    if (src_ready[0] !== 1'b1) fail("rsp0_ready low in the second cycle after reset");
  endtask

  // ==========================================================================
  // Test sequence
  // ==========================================================================

  initial begin
    int rounds;
    int cycles_per_phase;
    int reset_round;

    if (!$value$plusargs("rounds=%d", rounds)) rounds = 6;
    if (!$value$plusargs("cycles_per_phase=%d", cycles_per_phase)) cycles_per_phase = 400;
    if (!$value$plusargs("reset_round=%d", reset_round)) reset_round = rounds / 2;

    phase = PHASE_RANDOM;
    for (int s = 0; s < SOURCES; s++) begin
      sequence_number[s] = 8'd0;
      idle_source(s);
    end
    amo_rsp_ready = 1'b0;
    #1 rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    for (int round = 0; round < rounds; round++) begin
      if (round == reset_round) reset_in_traffic();
      for (int p = 0; p < PHASES; p++) begin
        // Let the queues empty before the exact latency phase
        if (p == PHASE_LATENCY) begin
          phase = PHASE_RANDOM;
          @(negedge clk);
          for (int s = 0; s < SOURCES; s++) if (!src_valid[s] || src_ready_seen[s]) idle_source(s);
          amo_rsp_ready = 1'b1;
          while (src_valid[0] || src_valid[1] || src_valid[2] || expected[0].size() != 0 ||
                 expected[1].size() != 0 || expected[SRC_DECERR].size() != 0) begin
            @(negedge clk);
            for (int s = 0; s < SOURCES; s++) if (src_valid[s] && src_ready_seen[s]) idle_source(s);
          end
        end
        phase = p;
        repeat (cycles_per_phase) step();
      end
    end

    // Drain
    phase = PHASE_RANDOM;
    @(negedge clk);
    for (int s = 0; s < SOURCES; s++) if (src_ready_seen[s]) idle_source(s);
    amo_rsp_ready = 1'b1;
    repeat (40) begin
      @(negedge clk);
      for (int s = 0; s < SOURCES; s++) if (src_valid[s] && src_ready_seen[s]) idle_source(s);
    end

    for (int s = 0; s < SOURCES; s++) begin
      if (expected[s].size() != 0) fail($sformatf("%0d responses of source %0d never came out", expected[s].size(), s));
      if (delivered[s] == 0) fail($sformatf("nothing delivered from source %0d", s));
    end
    if (latency_checked == 0) fail("no latency check ran");
    if (rotation_checked == 0) fail("no round-robin check ran");
    if (released == 0 || uncounted == 0) fail("no counted or no uncounted response");
    $display("%0d, %0d and %0d responses from pipeline 0, pipeline 1 and decode errors, %0d latency and %0d rotation checks",
             delivered[0], delivered[1], delivered[SRC_DECERR], latency_checked, rotation_checked);
    $display("%0d responses released their counts, %0d fenced decode errors released nothing", released, uncounted);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
