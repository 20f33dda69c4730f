// ============================================================================
// tb_amo_port.sv : decode, routing and handshake test of the atomic port
// ============================================================================

module tb_amo_port;

  localparam WATCHDOG_CYCLES = 100000;
  localparam SOURCES = 3;
  localparam DEST_DECERR = 2;

  // Sink behaviour of a phase
  localparam MODE_ALWAYS = 0;
  localparam MODE_HALF = 1;
  localparam MODE_RARE = 2;
  localparam MODE_STALLS = 3;
  localparam MODES = 4;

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

  logic         amo_req_valid;
  wire          amo_req_ready;
  logic [  9:0] amo_req_tag;
  logic [  3:0] amo_req_op;
  logic [  2:0] amo_req_size;
  logic [ 39:0] amo_req_addr;
  logic [127:0] amo_req_operand0;
  logic [127:0] amo_req_operand1;
  logic [127:0] amo_req_operand2;
  logic [127:0] amo_req_operand3;
  wire          amo0_valid;
  logic         amo0_ready;
  wire  [ 32:0] amo0_line;
  wire  [  5:0] amo0_offset;
  wire  [  3:0] amo0_op;
  wire  [  2:0] amo0_size;
  wire  [  9:0] amo0_tag;
  wire  [127:0] amo0_operand0;
  wire  [127:0] amo0_operand1;
  wire  [127:0] amo0_operand2;
  wire  [127:0] amo0_operand3;
  wire          amo1_valid;
  logic         amo1_ready;
  wire  [ 32:0] amo1_line;
  wire  [  5:0] amo1_offset;
  wire  [  3:0] amo1_op;
  wire  [  2:0] amo1_size;
  wire  [  9:0] amo1_tag;
  wire  [127:0] amo1_operand0;
  wire  [127:0] amo1_operand1;
  wire  [127:0] amo1_operand2;
  wire  [127:0] amo1_operand3;
  wire          decerr_valid;
  logic         decerr_ready;
  wire  [  9:0] decerr_tag;

  snd_amo_port u_dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .amo_req_valid   (amo_req_valid),
      .amo_req_ready   (amo_req_ready),
      .amo_req_tag     (amo_req_tag),
      .amo_req_op      (amo_req_op),
      .amo_req_size    (amo_req_size),
      .amo_req_addr    (amo_req_addr),
      .amo_req_operand0(amo_req_operand0),
      .amo_req_operand1(amo_req_operand1),
      .amo_req_operand2(amo_req_operand2),
      .amo_req_operand3(amo_req_operand3),
      .amo0_valid      (amo0_valid),
      .amo0_ready      (amo0_ready),
      .amo0_line       (amo0_line),
      .amo0_offset     (amo0_offset),
      .amo0_op         (amo0_op),
      .amo0_size       (amo0_size),
      .amo0_tag        (amo0_tag),
      .amo0_operand0   (amo0_operand0),
      .amo0_operand1   (amo0_operand1),
      .amo0_operand2   (amo0_operand2),
      .amo0_operand3   (amo0_operand3),
      .amo1_valid      (amo1_valid),
      .amo1_ready      (amo1_ready),
      .amo1_line       (amo1_line),
      .amo1_offset     (amo1_offset),
      .amo1_op         (amo1_op),
      .amo1_size       (amo1_size),
      .amo1_tag        (amo1_tag),
      .amo1_operand0   (amo1_operand0),
      .amo1_operand1   (amo1_operand1),
      .amo1_operand2   (amo1_operand2),
      .amo1_operand3   (amo1_operand3),
      .decerr_valid    (decerr_valid),
      .decerr_ready    (decerr_ready),
      .decerr_tag      (decerr_tag)
  );

  // ==========================================================================
  // Reference decode
  // ==========================================================================

  typedef struct {
    logic [9:0]   tag;
    logic [3:0]   op;
    logic [2:0]   size;
    logic [39:0]  addr;
    logic [127:0] operand0;
    logic [127:0] operand1;
    logic [127:0] operand2;
    logic [127:0] operand3;
    int           accepted;
    bit           strict;
  } request_t;

  // 0 and 1 are the pipelines, 2 the decode error path
  function automatic int destination(input request_t r);
    bit legal;
    bit vector;
    vector = r.op == 4'd11 || r.op == 4'd12;
    legal = r.op <= 4'd12 && ((r.size >= 3'd2 && r.size <= 3'd4) || r.size == 3'd6) &&
        !(r.op == 4'd10 && r.size == 3'd4) && (vector == (r.size == 3'd6)) && (r.addr % (40'd1 << r.size)) == 0;
    return legal ? int'(r.addr[6]) : DEST_DECERR;
  endfunction

  // ==========================================================================
  // Scoreboard
  // ==========================================================================

  int       errors = 0;
  int       accepted = 0;
  int       delivered           [SOURCES];
  int       strict_checked = 0;
  int       mode;
  request_t expected            [SOURCES] [$];

  task automatic fail(input string message);
    errors++;
    if (errors <= 10) $display("error at cycle %0d: %s", cycles, message);
  endtask

  task automatic compare_pipe(input int dest, input logic [32:0] line, input logic [5:0] offset, input logic [3:0] op,
                              input logic [2:0] size, input logic [9:0] tag, input logic [127:0] operand0,
                              input logic [127:0] operand1, input logic [127:0] operand2,
                              input logic [127:0] operand3);
    request_t r;
    if (expected[dest].size() == 0) begin
      fail($sformatf("pipeline %0d request with none expected", dest));
      return;
    end
    r = expected[dest].pop_front();
    if (line !== r.addr[39:7] || offset !== r.addr[5:0] || op !== r.op || size !== r.size || tag !== r.tag ||
        operand0 !== r.operand0 || operand1 !== r.operand1 || operand2 !== r.operand2 || operand3 !== r.operand3) begin
      fail($sformatf("pipeline %0d: expected tag %h op %0d size %0d addr %h, seen tag %h op %0d size %0d line %h offset %h",
                     dest, r.tag, r.op, r.size, r.addr, tag, op, size, line, offset));
    end
    if (cycles < r.accepted + 1) fail($sformatf("pipeline %0d request out in its acceptance cycle", dest));
    if (r.strict) begin
      if (cycles != r.accepted + 1) fail($sformatf("pipeline %0d request out %0d cycles after acceptance", dest,
                                                   cycles - r.accepted));
      strict_checked++;
    end
    delivered[dest]++;
  endtask

  always @(negedge rst_n) begin
    for (int d = 0; d < SOURCES; d++) expected[d].delete();
  end

  always @(posedge clk) begin
    if (rst_n) begin
      if (amo0_valid && amo0_ready) begin
        compare_pipe(0, amo0_line, amo0_offset, amo0_op, amo0_size, amo0_tag, amo0_operand0, amo0_operand1,
                     amo0_operand2, amo0_operand3);
      end
      if (amo1_valid && amo1_ready) begin
        compare_pipe(1, amo1_line, amo1_offset, amo1_op, amo1_size, amo1_tag, amo1_operand0, amo1_operand1,
                     amo1_operand2, amo1_operand3);
      end
      if (decerr_valid && decerr_ready) begin
        request_t r;
        if (expected[DEST_DECERR].size() == 0) begin
          fail("decode error with none expected");
        end else begin
          r = expected[DEST_DECERR].pop_front();
          if (decerr_tag !== r.tag) fail($sformatf("decode error tag %h, expected %h", decerr_tag, r.tag));
          if (r.strict && cycles != r.accepted + 1) fail("decode error not out in the cycle after acceptance");
          if (r.strict) strict_checked++;
          delivered[DEST_DECERR]++;
        end
      end

      // Pops come first, so an empty queue here means the new request is next
      if (amo_req_valid && amo_req_ready) begin
        request_t r;
        int dest;
        r.tag      = amo_req_tag;
        r.op       = amo_req_op;
        r.size     = amo_req_size;
        r.addr     = amo_req_addr;
        r.operand0 = amo_req_operand0;
        r.operand1 = amo_req_operand1;
        r.operand2 = amo_req_operand2;
        r.operand3 = amo_req_operand3;
        r.accepted = cycles;
        dest       = destination(r);
        r.strict   = (mode == MODE_ALWAYS) && (expected[dest].size() == 0);
        expected[dest].push_back(r);
        accepted++;
      end
    end else if (cycles > 0) begin
      if (amo_req_ready !== 1'b0) fail("amo_req_ready high in reset");
    end
  end

  // ==========================================================================
  // Request source: holds each request until it is taken
  // ==========================================================================

  logic [9:0] next_tag = 10'd0;

  // The source learns of a handshake at the edge that makes it
  logic amo_req_ready_seen = 1'b0;
  always @(posedge clk) amo_req_ready_seen <= amo_req_ready;

  task automatic random_request();
    int kind;
    logic [2:0] size;
    kind = $urandom_range(0, 99);
    amo_req_tag      = next_tag++;
    amo_req_op       = 4'($urandom_range(0, 10));
    size             = 3'($urandom_range(2, 4));
    amo_req_operand0 = {$urandom, $urandom, $urandom, $urandom};
    amo_req_operand1 = {$urandom, $urandom, $urandom, $urandom};
    amo_req_operand2 = {$urandom, $urandom, $urandom, $urandom};
    amo_req_operand3 = {$urandom, $urandom, $urandom, $urandom};
    amo_req_addr     = {$urandom, $urandom};
    if (kind < 10) begin
      // Vector ops, legal or with a misaligned address, a wrong size or a
      // scalar op at the line size
      amo_req_op   = 4'($urandom_range(11, 12));
      size         = 3'd6;
      amo_req_addr = amo_req_addr & ~40'h3f;
      case ($urandom_range(0, 5))
        0: amo_req_addr[5:0] = 6'($urandom_range(1, 63));
        1: size = 3'($urandom_range(2, 4));
        2: amo_req_op = 4'($urandom_range(0, 10));
        3: size = 3'd5;
        default: ;
      endcase
    end else if (kind < 70) begin
      if (amo_req_op == 4'd10 && size == 3'd4) size = 3'($urandom_range(2, 3));
      amo_req_addr = amo_req_addr & ~((40'd1 << size) - 40'd1);
    end else if (kind < 78) begin
      amo_req_op   = 4'($urandom_range(11, 15));
      amo_req_addr = amo_req_addr & ~40'hf;
    end else if (kind < 86) begin
      size         = 3'($urandom_range(0, 1));
      amo_req_addr = amo_req_addr & ~40'hf;
      if ($urandom_range(0, 1)) size = 3'($urandom_range(5, 7));
    end else if (kind < 92) begin
      amo_req_op   = 4'd10;
      size         = 3'd4;
      amo_req_addr = amo_req_addr & ~40'hf;
    end else begin
      size = 3'($urandom_range(2, 4));
      if (amo_req_addr % (40'd1 << size) == 0) amo_req_addr[0] = 1'b1;
    end
    amo_req_size  = size;
    amo_req_valid = 1'b1;
  endtask

  task automatic idle_request();
    amo_req_valid    = 1'b0;
    amo_req_tag      = 10'($urandom);
    amo_req_op       = 4'($urandom);
    amo_req_size     = 3'($urandom);
    amo_req_addr     = {$urandom, $urandom};
    amo_req_operand0 = {4{$urandom}};
    amo_req_operand1 = {4{$urandom}};
    amo_req_operand2 = {4{$urandom}};
    amo_req_operand3 = {4{$urandom}};
  endtask

  function automatic logic sink_ready();
    case (mode)
      MODE_ALWAYS: return 1'b1;
      MODE_HALF:   return 1'($urandom_range(0, 1));
      MODE_RARE:   return $urandom_range(0, 9) == 0;
      default:     return $urandom_range(0, 99) < 90 || (cycles % 64) < 40;
    endcase
  endfunction

  // The request ready must not follow a pipeline ready in the same cycle
  task automatic probe_ready_path();
    logic ready_before;
    #1;
    ready_before = amo_req_ready;
    amo0_ready   = !amo0_ready;
    amo1_ready   = !amo1_ready;
    decerr_ready = !decerr_ready;
    #1;
    if (amo_req_ready !== ready_before) fail("amo_req_ready follows a downstream ready in the same cycle");
    amo0_ready   = !amo0_ready;
    amo1_ready   = !amo1_ready;
    decerr_ready = !decerr_ready;
  endtask

  // One cycle of traffic; inputs change at the falling edge
  task automatic step(input int load_pct);
    @(negedge clk);
    if (amo_req_valid && amo_req_ready_seen) begin
      idle_request();
    end
    if (!amo_req_valid && $urandom_range(0, 99) < load_pct) random_request();
    else if (!amo_req_valid) idle_request();
    amo0_ready   = sink_ready();
    amo1_ready   = sink_ready();
    decerr_ready = sink_ready();
    if ($urandom_range(0, 3) == 0) probe_ready_path();
  endtask

  task automatic reset_in_traffic();
    @(negedge clk);
    rst_n = 1'b0;
    idle_request();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    first_cycle_request();
  endtask

  // A request offered in the first cycle after reset waits one cycle, because
  // the ready rises at the first clock edge after the release
  task automatic first_cycle_request();
    random_request();
    #1;
    if (amo_req_ready !== 1'b0) fail("amo_req_ready high in the first cycle after reset");
    @(posedge clk);
    #1;
    if (amo_req_ready !== 1'b1) fail("amo_req_ready low in the second cycle after reset");
  endtask

  // ==========================================================================
  // Test sequence
  // ==========================================================================

  initial begin
    int phases;
    int cycles_per_phase;
    int reset_phase;

    if (!$value$plusargs("phases=%d", phases)) phases = 24;
    if (!$value$plusargs("cycles_per_phase=%d", cycles_per_phase)) cycles_per_phase = 400;
    if (!$value$plusargs("reset_phase=%d", reset_phase)) reset_phase = phases / 2;

    mode = MODE_ALWAYS;
    idle_request();
    amo0_ready   = 1'b0;
    amo1_ready   = 1'b0;
    decerr_ready = 1'b0;
    #1 rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    first_cycle_request();

    for (int phase = 0; phase < phases; phase++) begin
      int load;
      mode = phase % MODES;
      load = (phase % 3 == 0) ? 100 : $urandom_range(20, 90);
      if (phase == reset_phase) reset_in_traffic();
      repeat (cycles_per_phase) step(load);
    end

    // Drain
    mode = MODE_ALWAYS;
    @(negedge clk);
    idle_request();
    amo0_ready   = 1'b1;
    amo1_ready   = 1'b1;
    decerr_ready = 1'b1;
    repeat (8) @(negedge clk);

    for (int d = 0; d < SOURCES; d++) begin
      if (expected[d].size() != 0) fail($sformatf("%0d requests never left for destination %0d", expected[d].size(), d));
      if (delivered[d] == 0) fail($sformatf("nothing delivered to destination %0d", d));
    end
    if (strict_checked == 0) fail("no latency check ran");
    $display("%0d requests accepted: %0d to pipeline 0, %0d to pipeline 1, %0d decode errors, %0d latency checks",
             accepted, delivered[0], delivered[1], delivered[DEST_DECERR], strict_checked);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
