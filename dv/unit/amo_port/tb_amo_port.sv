// ============================================================================
// tb_amo_port.sv : decode, routing, admission and handshake test of the port
// ============================================================================

module tb_amo_port;

  localparam WATCHDOG_CYCLES = 100000;
  localparam SOURCES = 3;
  localparam DEST_DECERR = 2;
  localparam QUEUE_DEPTH = 2;
  localparam REQUESTERS = 256;
  localparam CLASSES = 4;

  // Sink behaviour of a phase
  localparam MODE_ALWAYS = 0;
  localparam MODE_HALF = 1;
  localparam MODE_RARE = 2;
  localparam MODE_STALLS = 3;
  localparam MODES = 4;

  // Admission behaviour of a phase
  localparam POLICY_OPEN = 0;
  localparam POLICY_MIXED = 1;
  localparam POLICY_FENCED = 2;
  localparam POLICIES = 3;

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
  logic [  7:0] amo_req_src;
  wire  [  7:0] look_src;
  wire          look_admit;
  wire  [  1:0] look_class;
  wire          look_fenced;
  wire          hold_valid;
  wire  [  7:0] hold_src;
  wire          hold_admit;
  wire  [  1:0] hold_class;
  wire          hold_fenced;
  wire          adm_valid;
  wire  [  7:0] adm_src;
  wire  [  1:0] adm_class;
  wire          adm_counted;
  wire          adm_legal;
  wire          adm_pipe;
  wire          adm_held;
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
  wire  [  7:0] amo0_src;
  wire  [  1:0] amo0_class;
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
  wire  [  7:0] amo1_src;
  wire  [  1:0] amo1_class;
  wire          decerr_valid;
  logic         decerr_ready;
  wire  [  9:0] decerr_tag;
  wire  [  7:0] decerr_src;
  wire  [  1:0] decerr_class;
  wire          decerr_counted;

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
      .amo_req_src     (amo_req_src),
      .look_src        (look_src),
      .look_admit      (look_admit),
      .look_class      (look_class),
      .look_fenced     (look_fenced),
      .hold_valid      (hold_valid),
      .hold_src        (hold_src),
      .hold_admit      (hold_admit),
      .hold_class      (hold_class),
      .hold_fenced     (hold_fenced),
      .adm_valid       (adm_valid),
      .adm_src         (adm_src),
      .adm_class       (adm_class),
      .adm_counted     (adm_counted),
      .adm_legal       (adm_legal),
      .adm_pipe        (adm_pipe),
      .adm_held        (adm_held),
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
      .amo0_src        (amo0_src),
      .amo0_class      (amo0_class),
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
      .amo1_src        (amo1_src),
      .amo1_class      (amo1_class),
      .decerr_valid    (decerr_valid),
      .decerr_ready    (decerr_ready),
      .decerr_tag      (decerr_tag),
      .decerr_src      (decerr_src),
      .decerr_class    (decerr_class),
      .decerr_counted  (decerr_counted)
  );

  // ==========================================================================
  // Admission unit stand-in
  // ==========================================================================

  // The tables change only at the falling edge. Any mix of bits is allowed,
  // including an admit bit high in a fenced class, which the port must take
  // as admitted.
  logic [REQUESTERS-1:0] admit_table;
  logic [           1:0] class_table [REQUESTERS];
  logic [   CLASSES-1:0] fence_table;

  assign look_admit  = admit_table[look_src];
  assign look_class  = class_table[look_src];
  assign look_fenced = fence_table[look_class];
  assign hold_admit  = admit_table[hold_src];
  assign hold_class  = class_table[hold_src];
  assign hold_fenced = fence_table[hold_class];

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
    logic [7:0]   src;
    logic [1:0]   class_of;
    bit           counted;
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
  int       policy;
  request_t expected            [SOURCES] [$];

  // Events that the directed part must reach
  int       admitted_at_handshake = 0;
  int       admitted_over_fence = 0;
  int       fenced_at_handshake = 0;
  int       held_requests = 0;
  int       held_admitted = 0;
  int       held_fenced = 0;
  int       held_illegal = 0;
  int       held_reclassed = 0;
  int       held_cycles_max = 0;

  // Model of the input register
  bit       model_live = 1'b0;
  bit       model_held = 1'b0;
  request_t model_request;
  int       model_held_since;

  task automatic fail(input string message);
    errors++;
    if (errors <= 10) $display("error at cycle %0d: %s", cycles, message);
  endtask

  task automatic compare_pipe(input int dest, input logic [32:0] line, input logic [5:0] offset, input logic [3:0] op,
                              input logic [2:0] size, input logic [9:0] tag, input logic [127:0] operand0,
                              input logic [127:0] operand1, input logic [127:0] operand2,
                              input logic [127:0] operand3, input logic [7:0] src, input logic [1:0] class_of);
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
    if (src !== r.src || class_of !== r.class_of) begin
      fail($sformatf("pipeline %0d tag %h: requester %0d class %0d, expected %0d class %0d", dest, r.tag, src, class_of,
                     r.src, r.class_of));
    end
    if (cycles < r.accepted + 1) fail($sformatf("pipeline %0d request out in its admission cycle", dest));
    if (r.strict) begin
      if (cycles != r.accepted + 1) fail($sformatf("pipeline %0d request out %0d cycles after admission", dest,
                                                   cycles - r.accepted));
      strict_checked++;
    end
    delivered[dest]++;
  endtask

  // Expected outputs of the admission observation point in one cycle
  task automatic expect_admission(input bit valid, input request_t r, input bit counted, input bit held);
    if (adm_valid !== valid) begin
      fail($sformatf("adm_valid %b, expected %b", adm_valid, valid));
      return;
    end
    if (!valid) begin
      if (adm_held !== 1'b0) fail("adm_held high without an admission");
      return;
    end
    if (adm_src !== r.src || adm_class !== r.class_of || adm_counted !== counted || adm_held !== held ||
        adm_legal !== (counted && destination(r) != DEST_DECERR) ||
        (counted && destination(r) != DEST_DECERR && adm_pipe !== r.addr[6])) begin
      fail($sformatf("tag %h: adm_src %0d class %0d counted %b legal %b pipe %b held %b, expected %0d %0d %b %b to %0d",
                     r.tag, adm_src, adm_class, adm_counted, adm_legal, adm_pipe, adm_held, r.src, r.class_of, counted,
                     held, destination(r)));
    end
  endtask

  // The request leaves for its queue in this cycle
  task automatic enqueue(input request_t r, input bit counted);
    int dest;
    r.counted  = counted;
    r.accepted = cycles;
    dest       = counted ? destination(r) : DEST_DECERR;
    r.strict   = (mode == MODE_ALWAYS) && (expected[dest].size() == 0);
    expected[dest].push_back(r);
  endtask

  always @(negedge rst_n) begin
    for (int d = 0; d < SOURCES; d++) expected[d].delete();
    model_held = 1'b0;
    model_live = 1'b0;
  end

  always @(posedge clk) begin
    if (rst_n) begin
      int count_before[SOURCES];
      bit all_room;
      for (int d = 0; d < SOURCES; d++) count_before[d] = expected[d].size();
      all_room = count_before[0] < QUEUE_DEPTH && count_before[1] < QUEUE_DEPTH &&
          count_before[DEST_DECERR] < QUEUE_DEPTH;

      // Ready from the register and the queues alone
      if (model_live && amo_req_ready !== (!model_held && all_room)) begin
        fail($sformatf("amo_req_ready %b with the register %s and queues %0d %0d %0d", amo_req_ready,
                       model_held ? "full" : "empty", count_before[0], count_before[1], count_before[DEST_DECERR]));
      end
      if (!model_live && amo_req_ready !== 1'b0) fail("amo_req_ready high in the first cycle after reset");
      if (hold_valid !== model_held) fail($sformatf("hold_valid %b, expected %b", hold_valid, model_held));

      // Pops come first, so an empty queue here means the new request is next
      if (amo0_valid && amo0_ready) begin
        compare_pipe(0, amo0_line, amo0_offset, amo0_op, amo0_size, amo0_tag, amo0_operand0, amo0_operand1,
                     amo0_operand2, amo0_operand3, amo0_src, amo0_class);
      end
      if (amo1_valid && amo1_ready) begin
        compare_pipe(1, amo1_line, amo1_offset, amo1_op, amo1_size, amo1_tag, amo1_operand0, amo1_operand1,
                     amo1_operand2, amo1_operand3, amo1_src, amo1_class);
      end
      if (decerr_valid && decerr_ready) begin
        request_t r;
        if (expected[DEST_DECERR].size() == 0) begin
          fail("decode error with none expected");
        end else begin
          r = expected[DEST_DECERR].pop_front();
          if (decerr_tag !== r.tag || decerr_src !== r.src || decerr_class !== r.class_of ||
              decerr_counted !== r.counted) begin
            fail($sformatf("decode error tag %h requester %0d class %0d counted %b, expected %h %0d %0d %b", decerr_tag,
                           decerr_src, decerr_class, decerr_counted, r.tag, r.src, r.class_of, r.counted));
          end
          if (r.strict && cycles != r.accepted + 1) fail("decode error not out in the cycle after admission");
          if (r.strict) strict_checked++;
          delivered[DEST_DECERR]++;
        end
      end

      if (model_held) begin
        // The held request, checked against the tables of this cycle
        request_t r;
        r = model_request;
        if (hold_src !== r.src) fail($sformatf("hold_src %0d, expected %0d", hold_src, r.src));
        if (class_table[r.src] != r.class_of) held_reclassed++;
        r.class_of = class_table[r.src];
        if (amo_req_valid && amo_req_ready) fail("handshake while the input register is full");
        if (fence_table[r.class_of]) begin
          expect_admission(1'b1, r, 1'b0, 1'b1);
          enqueue(r, 1'b0);
          model_held = 1'b0;
          held_fenced++;
        end else if (admit_table[r.src]) begin
          expect_admission(1'b1, r, 1'b1, 1'b1);
          enqueue(r, 1'b1);
          model_held = 1'b0;
          held_admitted++;
          if (destination(r) == DEST_DECERR) held_illegal++;
        end else begin
          expect_admission(1'b0, r, 1'b0, 1'b0);
        end
        if (!model_held && cycles - model_held_since > held_cycles_max) held_cycles_max = cycles - model_held_since;
      end else if (amo_req_valid && amo_req_ready) begin
        request_t r;
        r.tag      = amo_req_tag;
        r.op       = amo_req_op;
        r.size     = amo_req_size;
        r.addr     = amo_req_addr;
        r.operand0 = amo_req_operand0;
        r.operand1 = amo_req_operand1;
        r.operand2 = amo_req_operand2;
        r.operand3 = amo_req_operand3;
        r.src      = amo_req_src;
        r.class_of = class_table[amo_req_src];
        accepted++;
        if (admit_table[amo_req_src]) begin
          expect_admission(1'b1, r, 1'b1, 1'b0);
          enqueue(r, 1'b1);
          admitted_at_handshake++;
          if (fence_table[r.class_of]) admitted_over_fence++;
        end else if (fence_table[r.class_of]) begin
          expect_admission(1'b1, r, 1'b0, 1'b0);
          enqueue(r, 1'b0);
          fenced_at_handshake++;
        end else begin
          expect_admission(1'b0, r, 1'b0, 1'b0);
          model_request    = r;
          model_held       = 1'b1;
          model_held_since = cycles;
          held_requests++;
        end
      end else begin
        request_t r;
        expect_admission(1'b0, r, 1'b0, 1'b0);
      end
      model_live = 1'b1;
    end
  end

  // ==========================================================================
  // Request source: holds each request until it is taken
  // ==========================================================================

  logic [9:0] next_tag = 10'd0;

  // The source learns of a handshake at the edge that makes it
  logic amo_req_ready_seen = 1'b0;
  always @(posedge clk) amo_req_ready_seen <= amo_req_ready;

  function automatic logic [7:0] random_src();
    return ($urandom_range(0, 9) == 0) ? 8'($urandom) : 8'($urandom_range(0, 7));
  endfunction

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
    amo_req_src      = random_src();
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

  // A legal 8-byte ADD to the given pipeline, or an op code that is illegal
  task automatic chosen_request(input logic [7:0] src, input bit legal, input bit upper);
    amo_req_tag      = next_tag++;
    amo_req_op       = legal ? 4'd1 : 4'd13;
    amo_req_size     = 3'd3;
    amo_req_addr     = {$urandom, $urandom} & ~40'h47 | (upper ? 40'h40 : 40'h0);
    amo_req_operand0 = {$urandom, $urandom, $urandom, $urandom};
    amo_req_operand1 = {$urandom, $urandom, $urandom, $urandom};
    amo_req_operand2 = {$urandom, $urandom, $urandom, $urandom};
    amo_req_operand3 = {$urandom, $urandom, $urandom, $urandom};
    amo_req_src      = src;
    amo_req_valid    = 1'b1;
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
    amo_req_src      = 8'($urandom);
  endtask

  function automatic logic sink_ready();
    case (mode)
      MODE_ALWAYS: return 1'b1;
      MODE_HALF:   return 1'($urandom_range(0, 1));
      MODE_RARE:   return $urandom_range(0, 9) == 0;
      default:     return $urandom_range(0, 99) < 90 || (cycles % 64) < 40;
    endcase
  endfunction

  // ==========================================================================
  // Admission tables
  // ==========================================================================

  task automatic open_tables();
    admit_table = {REQUESTERS{1'b1}};
    fence_table = '0;
  endtask

  task automatic clear_classes();
    for (int r = 0; r < REQUESTERS; r++) class_table[r] = 2'd0;
  endtask

  task automatic random_tables();
    for (int r = 0; r < REQUESTERS; r++) begin
      admit_table[r] = $urandom_range(0, 99) < 70;
      class_table[r] = 2'($urandom);
    end
    fence_table = '0;
  endtask

  // A few requesters change each cycle, classes rarely, fences more rarely
  task automatic stir_tables();
    case (policy)
      POLICY_OPEN: open_tables();
      default: begin
        repeat (2) begin
          int r;
          r = $urandom_range(0, 7);
          admit_table[r] = $urandom_range(0, 99) < 60;
        end
        if ($urandom_range(0, 19) == 0) class_table[$urandom_range(0, 7)] = 2'($urandom);
        if (policy == POLICY_FENCED && $urandom_range(0, 15) == 0) fence_table[$urandom_range(0, 3)] ^= 1'b1;
        if (policy == POLICY_MIXED && $urandom_range(0, 63) == 0) fence_table = 4'b0001 << $urandom_range(0, 3);
        if (policy == POLICY_MIXED && $urandom_range(0, 15) == 0) fence_table = '0;
      end
    endcase
  endtask

  // The request ready must not follow a downstream ready, the request or the
  // admission inputs in the same cycle
  task automatic probe_ready_path();
    logic ready_before;
    logic [REQUESTERS-1:0] admit_before;
    logic [CLASSES-1:0] fence_before;
    logic valid_before;
    logic [7:0] src_before;
    #1;
    ready_before  = amo_req_ready;
    admit_before  = admit_table;
    fence_before  = fence_table;
    valid_before  = amo_req_valid;
    src_before    = amo_req_src;
    amo0_ready    = !amo0_ready;
    amo1_ready    = !amo1_ready;
    decerr_ready  = !decerr_ready;
    admit_table   = ~admit_table;
    fence_table   = ~fence_table;
    amo_req_valid = !amo_req_valid;
    amo_req_src   = ~amo_req_src;
    #1;
    if (amo_req_ready !== ready_before) fail("amo_req_ready follows an input in the same cycle");
    amo0_ready    = !amo0_ready;
    amo1_ready    = !amo1_ready;
    decerr_ready  = !decerr_ready;
    admit_table   = admit_before;
    fence_table   = fence_before;
    amo_req_valid = valid_before;
    amo_req_src   = src_before;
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
    stir_tables();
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
  // Directed admission cases
  // ==========================================================================

  // Present one request and idle once it is taken
  task automatic send(input logic [7:0] src, input bit legal, input bit upper);
    @(negedge clk);
    chosen_request(src, legal, upper);
    do @(negedge clk); while (!amo_req_ready_seen);
    idle_request();
  endtask

  task automatic wait_cycles(input int count);
    repeat (count) @(negedge clk);
  endtask

  task automatic directed_cases();
    mode         = MODE_ALWAYS;
    policy       = POLICY_OPEN;
    amo0_ready   = 1'b1;
    amo1_ready   = 1'b1;
    decerr_ready = 1'b1;
    clear_classes();
    open_tables();

    // Admit bit high in a class fenced in the same cycle: admitted, counted
    class_table[5] = 2'd3;
    fence_table    = 4'b1000;
    send(8'd5, 1'b1, 1'b0);
    send(8'd5, 1'b0, 1'b1);

    // Admit bit low in a fenced class: DECERR, not counted, ready stays high
    admit_table[6] = 1'b0;
    class_table[6] = 2'd3;
    send(8'd6, 1'b1, 1'b1);
    send(8'd6, 1'b0, 1'b0);
    fence_table = '0;

    // Held, its class changed while it waits, then admitted
    admit_table[7] = 1'b0;
    class_table[7] = 2'd1;
    send(8'd7, 1'b1, 1'b1);
    wait_cycles(4);
    class_table[7] = 2'd2;
    wait_cycles(3);
    admit_table[7] = 1'b1;
    wait_cycles(3);

    // Held, then fenced
    admit_table[8] = 1'b0;
    send(8'd8, 1'b1, 1'b0);
    wait_cycles(5);
    fence_table = 4'b0001;
    wait_cycles(3);
    fence_table = '0;

    // Held illegal request, admitted and answered DECERR
    admit_table[9] = 1'b0;
    send(8'd9, 1'b0, 1'b0);
    wait_cycles(2);
    admit_table[9] = 1'b1;
    wait_cycles(3);

    // Held while the pipeline stalls, admitted into the queue behind others
    mode       = MODE_STALLS;
    amo0_ready = 1'b0;
    send(8'd10, 1'b1, 1'b0);
    admit_table[11] = 1'b0;
    send(8'd11, 1'b1, 1'b0);
    wait_cycles(2);
    admit_table[11] = 1'b1;
    wait_cycles(2);
    amo0_ready = 1'b1;
    wait_cycles(4);
    mode = MODE_ALWAYS;
    open_tables();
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

    mode   = MODE_ALWAYS;
    policy = POLICY_OPEN;
    clear_classes();
    open_tables();
    idle_request();
    amo0_ready   = 1'b0;
    amo1_ready   = 1'b0;
    decerr_ready = 1'b0;
    #1 rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    first_cycle_request();

    directed_cases();

    for (int phase = 0; phase < phases; phase++) begin
      int load;
      mode   = phase % MODES;
      policy = (phase / MODES) % POLICIES;
      load   = (phase % 3 == 0) ? 100 : $urandom_range(20, 90);
      if (phase == reset_phase) reset_in_traffic();
      if (policy == POLICY_OPEN) open_tables();
      else random_tables();
      repeat (cycles_per_phase) step(load);
    end

    // Drain, with every requester admitted so that a held request leaves
    mode   = MODE_ALWAYS;
    policy = POLICY_OPEN;
    @(negedge clk);
    if (amo_req_ready_seen) idle_request();
    open_tables();
    amo0_ready   = 1'b1;
    amo1_ready   = 1'b1;
    decerr_ready = 1'b1;
    repeat (8) begin
      @(negedge clk);
      if (amo_req_valid && amo_req_ready_seen) idle_request();
    end

    for (int d = 0; d < SOURCES; d++) begin
      if (expected[d].size() != 0) fail($sformatf("%0d requests never left for destination %0d", expected[d].size(), d));
      if (delivered[d] == 0) fail($sformatf("nothing delivered to destination %0d", d));
    end
    if (amo_req_valid || model_held) fail("a request is still waiting at the end");
    if (strict_checked == 0) fail("no latency check ran");
    if (admitted_over_fence == 0) fail("no request admitted with its class fenced in the same cycle");
    if (fenced_at_handshake == 0) fail("no request fenced at its handshake");
    if (held_admitted == 0 || held_fenced == 0 || held_illegal == 0 || held_reclassed == 0) begin
      fail($sformatf("held requests: %0d admitted, %0d fenced, %0d illegal, %0d cycles with a new class", held_admitted,
                     held_fenced, held_illegal, held_reclassed));
    end
    $display("%0d requests accepted: %0d to pipeline 0, %0d to pipeline 1, %0d decode errors, %0d latency checks",
             accepted, delivered[0], delivered[1], delivered[DEST_DECERR], strict_checked);
    $display("%0d admitted at the handshake (%0d with the class fenced), %0d fenced at the handshake",
             admitted_at_handshake, admitted_over_fence, fenced_at_handshake);
    $display("%0d held: %0d admitted (%0d illegal), %0d fenced, longest hold %0d cycles", held_requests, held_admitted,
             held_illegal, held_fenced, held_cycles_max);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
