// ============================================================================
// tb_admit.sv : admission unit against a model of its counts and admit vector
// ============================================================================

module tb_admit;

  `include "snd_params.vh"

  localparam int WATCHDOG_CYCLES = 400000;
  localparam int COUNT_MAX = (1 << ADMIT_CNT_W) - 1;
  localparam longint HELD_MAX = (64'd1 << HELD_W) - 1;
  localparam int PIPES = 2;

  // ==========================================================================
  // Clock, reset and watchdog
  // ==========================================================================

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  always #5 clk = ~clk;

  int cycles = 0;
  int watchdog = WATCHDOG_CYCLES;
  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles >= watchdog) begin
      $display("TEST FAILED: watchdog after %0d cycles", cycles);
      $finish;
    end
  end

  // Cycles since the release of reset: 0 in reset and in cycle 0, which
  // ends at the first edge that samples rst_n high
  int since_reset = 0;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) since_reset <= 0;
    else since_reset <= since_reset + 1;
  end

  // ==========================================================================
  // Device under test
  // ==========================================================================

  logic                           cfg_enable;
  logic [CLASSES*ADMIT_CNT_W-1:0] cfg_limit_req;
  logic [CLASSES*ADMIT_CNT_W-1:0] cfg_limit_class;
  logic [ REQUESTERS*CLASS_W-1:0] cfg_class;
  logic [            SRC_W-1:0] look_src;
  wire                            look_admit;
  wire  [            CLASS_W-1:0] look_class;
  wire                            look_fenced;
  logic                           hold_valid;
  logic [            SRC_W-1:0] hold_src;
  wire                            hold_admit;
  wire  [            CLASS_W-1:0] hold_class;
  wire                            hold_fenced;
  logic                           adm_valid;
  logic [            SRC_W-1:0] adm_src;
  logic [            CLASS_W-1:0] adm_class;
  logic                           adm_counted;
  logic                           adm_legal;
  logic                           adm_pipe;
  logic [            CLASSES-1:0] pop0;
  logic [            CLASSES-1:0] pop1;
  logic                           done_valid;
  logic [            SRC_W-1:0] done_src;
  logic [            CLASS_W-1:0] done_class;
  wire  [         REQUESTERS-1:0] admit;
  wire  [            CLASSES-1:0] room;
  wire  [CLASSES*ADMIT_CNT_W-1:0] class_count;
  wire  [     CLASSES*HELD_W-1:0] held_count;
  logic [            CLASSES-1:0] held_clear;
  logic [            SRC_W-1:0] query_src;
  wire  [        ADMIT_CNT_W-1:0] query_count;
  wire  [            CLASS_W-1:0] query_class;

  snd_admit u_dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .cfg_enable     (cfg_enable),
      .cfg_limit_req  (cfg_limit_req),
      .cfg_limit_class(cfg_limit_class),
      .cfg_class      (cfg_class),
      .look_src       (look_src),
      .look_admit     (look_admit),
      .look_class     (look_class),
      .look_fenced    (look_fenced),
      .hold_valid     (hold_valid),
      .hold_src       (hold_src),
      .hold_admit     (hold_admit),
      .hold_class     (hold_class),
      .hold_fenced    (hold_fenced),
      .adm_valid      (adm_valid),
      .adm_src        (adm_src),
      .adm_class      (adm_class),
      .adm_counted    (adm_counted),
      .adm_legal      (adm_legal),
      .adm_pipe       (adm_pipe),
      .pop0           (pop0),
      .pop1           (pop1),
      .done_valid     (done_valid),
      .done_src       (done_src),
      .done_class     (done_class),
      .admit          (admit),
      .room           (room),
      .class_count    (class_count),
      .held_count     (held_count),
      .held_clear     (held_clear),
      .query_src      (query_src),
      .query_count    (query_count),
      .query_class    (query_class)
  );

  // ==========================================================================
  // Model of the unit
  // ==========================================================================

  int     m_req     [REQUESTERS];
  int     m_class   [CLASSES];
  int     m_eff     [REQUESTERS];
  int     m_places  [PIPES][CLASSES];
  longint m_held    [CLASSES];

  // Register values of the cycle before
  bit     m_enable;
  int     m_limit_req  [CLASSES];
  int     m_limit_class[CLASSES];

  function automatic int limit_req(input int c);
    return int'(cfg_limit_req[c*ADMIT_CNT_W+:ADMIT_CNT_W]);
  endfunction

  function automatic int limit_class(input int c);
    return int'(cfg_limit_class[c*ADMIT_CNT_W+:ADMIT_CNT_W]);
  endfunction

  function automatic int table_class(input int r);
    return int'(cfg_class[r*CLASS_W+:CLASS_W]);
  endfunction

  function automatic bit m_room(input int c);
    return m_places[0][c] < CLASS_DEPTH && m_places[1][c] < CLASS_DEPTH;
  endfunction

  function automatic bit m_fenced(input int c);
    return m_enable && (m_limit_req[c] == 0 || m_limit_class[c] == 0);
  endfunction

  function automatic bit m_admit(input int r);
    int e;
    e = m_eff[r];
    return m_room(e) && (!m_enable || (m_req[r] < m_limit_req[e] && m_class[e] < m_limit_class[e]));
  endfunction

  task automatic model_reset();
    for (int r = 0; r < REQUESTERS; r++) begin
      m_req[r] = 0;
      m_eff[r] = 0;
    end
    for (int c = 0; c < CLASSES; c++) begin
      m_class[c]       = 0;
      m_places[0][c]   = 0;
      m_places[1][c]   = 0;
      m_held[c]        = 0;
      m_limit_req[c]   = COUNT_MAX;
      m_limit_class[c] = COUNT_MAX;
    end
    m_enable = 1'b0;
  endtask

  // Statistics of the outcomes seen
  int st_admitted = 0;
  int st_at_once = 0;
  int st_after_hold = 0;
  int st_fenced = 0;
  int st_fenced_held = 0;
  int st_deferred = 0;
  int st_room_low = 0;
  int st_same_req = 0;
  int st_same_class = 0;
  int st_over_limit = 0;
  int st_responses = 0;
  int st_pops = 0;
  int st_held_cycles = 0;
  int st_clears = 0;
  int st_resets = 0;

  // The counts, places and classes of the end of this cycle
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_reset();
    end else begin
      for (int c = 0; c < CLASSES; c++) begin
        if (held_clear[c]) m_held[c] = 0;
        if (hold_valid && m_eff[hold_src] == c && m_held[c] != HELD_MAX) m_held[c]++;
      end
      if (adm_valid && adm_counted) begin
        m_req[adm_src]++;
        m_class[adm_class]++;
        if (adm_legal) m_places[adm_pipe][adm_class]++;
      end
      if (done_valid) begin
        m_req[done_src]--;
        m_class[done_class]--;
      end
      for (int c = 0; c < CLASSES; c++) begin
        if (pop0[c]) m_places[0][c]--;
        if (pop1[c]) m_places[1][c]--;
      end
      for (int r = 0; r < REQUESTERS; r++) begin
        if (m_req[r] == 0) m_eff[r] = table_class(r);
      end
      m_enable = cfg_enable;
      for (int c = 0; c < CLASSES; c++) begin
        m_limit_req[c]   = limit_req(c);
        m_limit_class[c] = limit_class(c);
      end
    end
  end

  // ==========================================================================
  // Checks of every cycle
  // ==========================================================================

  int errors = 0;

  task automatic fail(input string message);
    errors++;
    if (errors <= 12) $display("error at cycle %0d (%0d after reset): %s", cycles, since_reset, message);
  endtask

  task automatic check_outputs();
    logic [REQUESTERS-1:0] expected;
    int                    e;
    if (!rst_n || since_reset == 0) begin
      if (admit !== '1) fail($sformatf("admit %h, all ones expected in reset and cycle 0", admit));
    end
    if (!rst_n) return;
    for (int r = 0; r < REQUESTERS; r++) expected[r] = m_admit(r);
    if (admit !== expected) begin
      for (int r = 0; r < REQUESTERS; r++) begin
        if (admit[r] !== expected[r]) begin
          fail($sformatf("admit[%0d] %b, expected %b (class %0d, counts %0d and %0d, limits %0d and %0d, room %b, enable %b)",
                         r, admit[r], expected[r], m_eff[r], m_req[r], m_class[m_eff[r]], m_limit_req[m_eff[r]],
                         m_limit_class[m_eff[r]], m_room(m_eff[r]), m_enable));
          break;
        end
      end
    end
    for (int c = 0; c < CLASSES; c++) begin
      if (room[c] !== m_room(c)) begin
        fail($sformatf("room[%0d] %b, expected %b with places %0d and %0d", c, room[c], m_room(c), m_places[0][c],
                       m_places[1][c]));
      end
      if (class_count[c*ADMIT_CNT_W+:ADMIT_CNT_W] !== ADMIT_CNT_W'(m_class[c])) begin
        fail($sformatf("class_count[%0d] %0d, expected %0d", c, class_count[c*ADMIT_CNT_W+:ADMIT_CNT_W], m_class[c]));
      end
      if (held_count[c*HELD_W+:HELD_W] !== HELD_W'(m_held[c])) begin
        fail($sformatf("held_count[%0d] %0d, expected %0d", c, held_count[c*HELD_W+:HELD_W], m_held[c]));
      end
    end
    if (query_count !== ADMIT_CNT_W'(m_req[query_src]) || query_class !== CLASS_W'(m_eff[query_src])) begin
      fail($sformatf("query of requester %0d: count %0d class %0d, expected %0d class %0d", query_src, query_count,
                     query_class, m_req[query_src], m_eff[query_src]));
    end
    e = m_eff[look_src];
    if (look_admit !== m_admit(look_src) || look_class !== CLASS_W'(e) || look_fenced !== m_fenced(e)) begin
      fail($sformatf("look-up of requester %0d: admit %b class %0d fenced %b, expected %b %0d %b", look_src, look_admit,
                     look_class, look_fenced, m_admit(look_src), e, m_fenced(e)));
    end
    if (hold_valid) begin
      e = m_eff[hold_src];
      if (hold_admit !== m_admit(hold_src) || hold_class !== CLASS_W'(e) || hold_fenced !== m_fenced(e)) begin
        fail($sformatf("look-up of held requester %0d: admit %b class %0d fenced %b, expected %b %0d %b", hold_src,
                       hold_admit, hold_class, hold_fenced, m_admit(hold_src), e, m_fenced(e)));
      end
    end
  endtask

  // ==========================================================================
  // Environment: the port, the pipelines and the response merge
  // ==========================================================================

  typedef struct {
    int src;
    int cls;
    int ready;
  } pending_t;

  typedef struct {
    int src;
    int cls;
    int since;
  } place_t;

  // Knobs of the traffic
  int  present_pct = 60;
  int  legal_pct = 90;
  int  accept_pct[PIPES] = '{70, 70};
  int  rsp_pct = 60;
  int  rsp_delay_max = 12;
  int  decerr_pct = 90;
  int  clear_pct = 1;
  int  requesters[$];
  int  pipe_bias = 50;

  // State of the environment
  bit       hold_q;
  int       hold_src_q;
  bit       hold_legal_q;
  bit       hold_pipe_q;
  int       hold_since_q;
  place_t   intake[PIPES][CLASSES][$];
  int       pop_next[PIPES];
  pending_t responses[$];

  // A presentation forced by a directed test for the next cycle
  bit       force_present;
  int       force_src;
  bit       force_legal;
  bit       force_pipe;
  bit       force_none;
  bit       last_outcome_admitted;
  bit       last_outcome_fenced;
  bit       last_outcome_held;

  task automatic environment_reset();
    hold_q = 1'b0;
    for (int p = 0; p < PIPES; p++) begin
      pop_next[p] = -1;
      for (int c = 0; c < CLASSES; c++) intake[p][c].delete();
    end
    responses.delete();
    force_present = 1'b0;
    force_none = 1'b0;
  endtask

  task automatic idle_inputs();
    adm_valid   = 1'b0;
    adm_src     = SRC_W'($urandom);
    adm_class   = CLASS_W'($urandom);
    adm_counted = 1'($urandom);
    adm_legal   = 1'($urandom);
    adm_pipe    = 1'($urandom);
    done_valid  = 1'b0;
    done_src    = SRC_W'($urandom);
    done_class  = CLASS_W'($urandom);
    pop0        = '0;
    pop1        = '0;
    hold_valid  = 1'b0;
    hold_src    = SRC_W'($urandom);
    held_clear  = '0;
    look_src    = SRC_W'($urandom);
    query_src   = SRC_W'($urandom);
  endtask

  function automatic int pick_requester();
    if (requesters.size() == 0 || $urandom_range(0, 99) < 3) return $urandom_range(0, REQUESTERS - 1);
    return requesters[$urandom_range(0, requesters.size() - 1)];
  endfunction

  task automatic admit_now(input int src, input bit legal, input bit pipe, input bit from_hold);
    int     c;
    place_t place;
    c           = m_eff[src];
    adm_valid   = 1'b1;
    adm_src     = SRC_W'(src);
    adm_class   = CLASS_W'(c);
    adm_counted = 1'b1;
    adm_legal   = legal;
    adm_pipe    = legal ? pipe : 1'($urandom);
    if (legal) begin
      place.src   = src;
      place.cls   = c;
      place.since = since_reset;
      intake[pipe][c].push_back(place);
    end else begin
      pending_t r;
      r.src   = src;
      r.cls   = c;
      r.ready = since_reset + $urandom_range(1, 4);
      responses.push_back(r);
    end
    st_admitted++;
    if (from_hold) st_after_hold++;
    else st_at_once++;
    if (table_class_prev(src) != c) st_deferred++;
    last_outcome_admitted = 1'b1;
  endtask

  task automatic fence_now(input int src, input bit from_hold);
    adm_valid   = 1'b1;
    adm_src     = SRC_W'(src);
    adm_class   = CLASS_W'(m_eff[src]);
    adm_counted = 1'b0;
    adm_legal   = 1'b0;
    adm_pipe    = 1'($urandom);
    st_fenced++;
    if (from_hold) st_fenced_held++;
    last_outcome_fenced = 1'b1;
  endtask

  // The table entry of the cycle before, against which a deferred class is
  // told from one taken at count zero
  int table_prev[REQUESTERS];
  always @(posedge clk) begin
    for (int r = 0; r < REQUESTERS; r++) table_prev[r] = table_class(r);
  end

  function automatic int table_class_prev(input int r);
    return table_prev[r];
  endfunction

  // Inputs of one cycle, from the model state at its start
  task automatic drive_cycle();
    idle_inputs();
    last_outcome_admitted = 1'b0;
    last_outcome_fenced   = 1'b0;
    last_outcome_held     = 1'b0;
    if (!rst_n || since_reset < 1) begin
      force_present = force_present && rst_n;
      return;
    end

    // Places given back the cycle after the tracker took their request
    for (int p = 0; p < PIPES; p++) begin
      if (pop_next[p] >= 0) begin
        if (p == 0) pop0[pop_next[p]] = 1'b1;
        else pop1[pop_next[p]] = 1'b1;
        pop_next[p] = -1;
        st_pops++;
      end
      if ($urandom_range(0, 99) < accept_pct[p]) begin
        int offset;
        offset = $urandom_range(0, CLASSES - 1);
        for (int k = 0; k < CLASSES; k++) begin
          int c;
          c = (offset + k) % CLASSES;
          if (intake[p][c].size() != 0 && intake[p][c][0].since < since_reset) begin
            place_t   place;
            pending_t r;
            place       = intake[p][c].pop_front();
            pop_next[p] = c;
            r.src       = place.src;
            r.cls       = place.cls;
            r.ready     = since_reset + $urandom_range(1, rsp_delay_max);
            responses.push_back(r);
            break;
          end
        end
      end
    end

    // One response handshake
    if (responses.size() != 0 && $urandom_range(0, 99) < rsp_pct) begin
      int ready[$];
      for (int i = 0; i < responses.size(); i++) if (responses[i].ready <= since_reset) ready.push_back(i);
      if (ready.size() != 0) begin
        int i;
        i          = ready[$urandom_range(0, ready.size() - 1)];
        done_valid = 1'b1;
        done_src   = SRC_W'(responses[i].src);
        done_class = CLASS_W'(responses[i].cls);
        responses.delete(i);
        st_responses++;
      end
    end

    // The port: a held request is checked again, otherwise one is presented
    if (hold_q) begin
      bit decerr_room;
      decerr_room = $urandom_range(0, 99) < decerr_pct;
      hold_valid  = 1'b1;
      hold_src    = SRC_W'(hold_src_q);
      look_src    = SRC_W'(force_present ? force_src : $urandom);
      st_held_cycles++;
      if (m_fenced(m_eff[hold_src_q])) begin
        if (decerr_room) begin
          fence_now(hold_src_q, 1'b1);
          hold_q = 1'b0;
        end
      end else if (m_admit(hold_src_q) && (hold_legal_q || decerr_room)) begin
        admit_now(hold_src_q, hold_legal_q, hold_pipe_q, 1'b1);
        hold_q = 1'b0;
      end
    end else if (force_present || (!force_none && $urandom_range(0, 99) < present_pct)) begin
      int src;
      bit legal;
      bit pipe;
      if (force_present) begin
        src   = force_src;
        legal = force_legal;
        pipe  = force_pipe;
        force_present = 1'b0;
      end else begin
        src   = pick_requester();
        legal = $urandom_range(0, 99) < legal_pct;
        pipe  = $urandom_range(0, 99) < pipe_bias;
      end
      look_src = SRC_W'(src);
      if (m_admit(src)) begin
        admit_now(src, legal, pipe, 1'b0);
      end else if (m_fenced(m_eff[src])) begin
        fence_now(src, 1'b0);
      end else begin
        hold_q            = 1'b1;
        hold_src_q        = src;
        hold_legal_q      = legal;
        hold_pipe_q       = pipe;
        hold_since_q      = since_reset;
        last_outcome_held = 1'b1;
      end
    end

    // Same-cycle admission and response of one requester or one class
    if (adm_valid && adm_counted && done_valid) begin
      if (adm_src == done_src) st_same_req++;
      else if (adm_class == done_class) st_same_class++;
    end

    for (int c = 0; c < CLASSES; c++) begin
      if ($urandom_range(0, 999) < clear_pct * 10) begin
        held_clear[c] = 1'b1;
        st_clears++;
      end
      if (!m_room(c)) st_room_low++;
      if (m_enable && (m_class[c] > m_limit_class[c])) st_over_limit++;
    end

    if (requesters.size() != 0 && $urandom_range(0, 1)) begin
      query_src = SRC_W'(requesters[$urandom_range(0, requesters.size() - 1)]);
    end
  endtask

  // One cycle: register writes and inputs at the falling edge, then the
  // outputs checked against the model, which the rising edge then advances.
  // A write made between two cycles is the register value of the second.
  task automatic cycle_start();
    @(negedge clk);
    apply_writes();
    drive_cycle();
  endtask

  task automatic cycle_check();
    #1;
    check_outputs();
  endtask

  task automatic step();
    cycle_start();
    cycle_check();
  endtask

  task automatic steps(input int n);
    repeat (n) step();
  endtask

  // ==========================================================================
  // Register writes, as the register file presents them
  // ==========================================================================

  // A write in the access phase of cycle c holds the new value from cycle
  // c+1, so a value set here at the falling edge is the register value of the
  // cycle that follows
  logic                           w_enable;
  logic [CLASSES*ADMIT_CNT_W-1:0] w_limit_req;
  logic [CLASSES*ADMIT_CNT_W-1:0] w_limit_class;
  logic [ REQUESTERS*CLASS_W-1:0] w_class;

  task automatic set_enable(input bit value);
    w_enable = value;
  endtask

  task automatic set_limits(input int c, input int req, input int cls);
    w_limit_req[c*ADMIT_CNT_W+:ADMIT_CNT_W]   = ADMIT_CNT_W'(req);
    w_limit_class[c*ADMIT_CNT_W+:ADMIT_CNT_W] = ADMIT_CNT_W'(cls);
  endtask

  task automatic set_class(input int r, input int c);
    w_class[r*CLASS_W+:CLASS_W] = CLASS_W'(c);
  endtask

  task automatic apply_writes();
    cfg_enable      = w_enable;
    cfg_limit_req   = w_limit_req;
    cfg_limit_class = w_limit_class;
    cfg_class       = w_class;
  endtask

  task automatic registers_reset();
    w_enable      = 1'b0;
    w_limit_req   = '1;
    w_limit_class = '1;
    w_class       = '0;
    apply_writes();
  endtask

  task automatic random_write();
    int kind;
    int c;
    kind = $urandom_range(0, 9);
    c    = $urandom_range(0, CLASSES - 1);
    case (kind)
      0: set_enable(!w_enable);
      1, 2: set_limits(c, ($urandom_range(0, 19) == 0) ? 0 : $urandom_range(1, 6),
                       int'(w_limit_class[c*ADMIT_CNT_W+:ADMIT_CNT_W]));
      3, 4: set_limits(c, int'(w_limit_req[c*ADMIT_CNT_W+:ADMIT_CNT_W]),
                       ($urandom_range(0, 19) == 0) ? 0 : $urandom_range(1, 14));
      5: set_limits(c, COUNT_MAX, COUNT_MAX);
      default: begin
        if (requesters.size() != 0) set_class(requesters[$urandom_range(0, requesters.size() - 1)], c);
      end
    endcase
  endtask

  // ==========================================================================
  // Reset
  // ==========================================================================

  // Reset clears the registers too, so their reset values are in force in
  // cycle 0, and the first request can be taken in cycle 1
  task automatic apply_reset(input int cycles_low);
    @(negedge clk);
    rst_n = 1'b0;
    registers_reset();
    environment_reset();
    idle_inputs();
    #1;
    check_outputs();
    repeat (cycles_low) begin
      @(negedge clk);
      idle_inputs();
      #1;
      check_outputs();
    end
    @(negedge clk);
    rst_n = 1'b1;
    idle_inputs();
    #1;
    check_outputs();
    st_resets++;
  endtask

  // ==========================================================================
  // Directed tests
  // ==========================================================================

  task automatic expect_count(input int r, input int count, input string what);
    cycle_start();
    query_src = SRC_W'(r);
    cycle_check();
    if (query_count !== ADMIT_CNT_W'(count)) fail($sformatf("%s: count of requester %0d is %0d, %0d expected", what, r,
                                                          query_count, count));
  endtask

  task automatic expect_class(input int r, input int c, input string what);
    cycle_start();
    query_src = SRC_W'(r);
    cycle_check();
    if (query_class !== CLASS_W'(c)) fail($sformatf("%s: class of requester %0d is %0d, %0d expected", what, r,
                                                  query_class, c));
  endtask

  function automatic int class_count_of(input int c);
    return int'(class_count[c*ADMIT_CNT_W+:ADMIT_CNT_W]);
  endfunction

  task automatic quiet();
    present_pct = 0;
    accept_pct  = '{0, 0};
    rsp_pct     = 0;
    clear_pct   = 0;
    decerr_pct  = 100;
  endtask

  task automatic drain();
    present_pct = 0;
    accept_pct  = '{100, 100};
    rsp_pct     = 100;
    while (hold_q || responses.size() != 0 || pop_next[0] >= 0 || pop_next[1] >= 0 ||
           intake[0][0].size() + intake[0][1].size() + intake[0][2].size() + intake[0][3].size() +
           intake[1][0].size() + intake[1][1].size() + intake[1][2].size() + intake[1][3].size() != 0) begin
      step();
    end
    step();
  endtask

  // Presents one request in the next cycle and returns its outcome
  task automatic present(input int src, input bit legal, input bit pipe, output int outcome);
    force_present = 1'b1;
    force_src     = src;
    force_legal   = legal;
    force_pipe    = pipe;
    step();
    outcome = last_outcome_admitted ? 1 : last_outcome_fenced ? 2 : last_outcome_held ? 3 : 0;
  endtask

  localparam int OUT_ADMITTED = 1;
  localparam int OUT_FENCED = 2;
  localparam int OUT_HELD = 3;

  // Increments, decrements and same-cycle admissions and responses
  task automatic test_counts();
    int outcome;
    quiet();
    for (int i = 0; i < 6; i++) begin
      present(7, 1'b1, 1'(i % 2), outcome);
      if (outcome != OUT_ADMITTED) fail("request of requester 7 not admitted with the limits off");
    end
    expect_count(7, 6, "six admissions");
    if (class_count_of(0) != 6) fail("class 0 count not 6 after six admissions");
    present(7, 1'b0, 1'b0, outcome);
    expect_count(7, 7, "an illegal request");
    drain();
    expect_count(7, 0, "drained");
    if (class_count_of(0) != 0) fail("class 0 count not 0 after the responses");

    // One requester: an admission and a response in most cycles
    requesters.delete();
    requesters.push_back(7);
    present_pct   = 100;
    legal_pct     = 50;
    accept_pct    = '{100, 100};
    rsp_pct       = 100;
    rsp_delay_max = 1;
    steps(300);
    drain();
    expect_count(7, 0, "drained");

    // Two requesters of one class
    quiet();
    set_class(9, 1);
    set_class(11, 1);
    steps(2);
    requesters.delete();
    requesters.push_back(9);
    requesters.push_back(11);
    present_pct   = 100;
    accept_pct    = '{100, 100};
    rsp_pct       = 100;
    rsp_delay_max = 2;
    steps(300);
    drain();
    expect_count(9, 0, "drained");
    expect_count(11, 0, "drained");
    requesters.delete();
    if (st_same_req == 0) fail("no admission and response of one requester in one cycle");
    if (st_same_class == 0) fail("no admission and response of two requesters of one class in one cycle");
  endtask

  // Class writes with requests outstanding take effect at count zero
  task automatic test_class_defer();
    int outcome;
    quiet();
    for (int i = 0; i < 3; i++) present(5, 1'b1, 1'b1, outcome);
    set_class(5, 2);
    steps(3);
    expect_class(5, 0, "class written with requests outstanding");
    present(5, 1'b0, 1'b0, outcome);
    if (outcome != OUT_ADMITTED) fail("request of requester 5 not admitted");
    expect_count(5, 4, "three requests and a DECERR request");
    if (class_count_of(0) != 4 || class_count_of(2) != 0) begin
      fail($sformatf("class counts %0d and %0d, 4 in class 0 expected", class_count_of(0), class_count_of(2)));
    end
    drain();
    expect_count(5, 0, "drained");
    expect_class(5, 2, "count 0 after the class write");
    quiet();
    present(5, 1'b1, 1'b0, outcome);
    steps(1);
    if (class_count_of(2) != 1) fail("request of requester 5 not counted in class 2");
    drain();

    // Review case AL-1: class 3 fenced, requester 5 moved into it while its
    // bit is high
    quiet();
    set_class(5, 0);
    steps(3);
    set_enable(1'b1);
    set_limits(3, 0, COUNT_MAX);
    steps(2);
    if (admit[5] !== 1'b1) fail("admit bit of requester 5 low in class 0");
    set_class(5, 3);
    present(5, 1'b1, 1'b0, outcome);
    if (outcome != OUT_ADMITTED) fail("request of requester 5 presented with its bit high not admitted");
    expect_class(5, 0, "class 3 written with a request outstanding");
    if (class_count_of(0) != 1 || class_count_of(3) != 0) fail("request of requester 5 not counted in class 0");
    drain();
    expect_class(5, 3, "count 0 after the move to class 3");
    if (admit[5] !== 1'b0) fail("admit bit of requester 5 high in fenced class 3");
    for (int i = 0; i < 4; i++) begin
      present(5, 1'b1, 1'(i % 2), outcome);
      if (outcome != OUT_FENCED) fail("request of requester 5 in fenced class 3 not fenced");
    end
    expect_count(5, 0, "fenced requests not counted");
    if (hold_q) fail("fenced request held");
    set_limits(3, COUNT_MAX, COUNT_MAX);
    set_enable(1'b0);
    set_class(5, 0);
    steps(3);
  endtask

  // Places taken and given back per pipeline
  task automatic test_room();
    int outcome;
    quiet();
    set_class(20, 1);
    set_class(21, 1);
    steps(3);
    for (int i = 0; i < CLASS_DEPTH; i++) begin
      present(20, 1'b1, 1'b0, outcome);
      if (outcome != OUT_ADMITTED) fail("request of requester 20 not admitted with room");
      if (room[1] !== 1'b1) fail($sformatf("room[1] low with %0d places of pipeline 0 taken", i));
    end
    step();
    if (room[1] !== 1'b0) fail("room[1] high with every place of pipeline 0 taken");
    if (admit[21] !== 1'b0 || admit[20] !== 1'b0) fail("admit bits of class 1 high without room");
    if (room[0] !== 1'b1 || admit[22] !== 1'b1) fail("class 0 without room");
    present(21, 1'b1, 1'b1, outcome);
    if (outcome != OUT_HELD) fail("request of requester 21 for pipeline 1 not held without room in pipeline 0");
    steps(5);
    if (!hold_q) fail("held request left without room");

    // The tracker takes one request in cycle a, its place is given back in
    // cycle a+1 and the room is there in cycle a+2
    accept_pct = '{100, 0};
    step();
    accept_pct = '{0, 0};
    step();
    if (pop0 !== 4'b0010) fail("no pop of class 1 in the cycle after the acceptance");
    if (room[1] !== 1'b0) fail("room[1] high in the cycle of the pop");
    step();
    if (room[1] !== 1'b1) fail("room[1] low in the cycle after the pop");
    if (hold_q) fail("held request not admitted in the cycle its room returned");
    drain();

    // Both pipelines, every class, acceptance slower than the requests
    quiet();
    requesters.delete();
    requesters.push_back(20);
    requesters.push_back(21);
    requesters.push_back(40);
    requesters.push_back(41);
    requesters.push_back(42);
    requesters.push_back(43);
    set_class(40, 2);
    set_class(41, 3);
    set_class(43, 3);
    present_pct = 90;
    legal_pct   = 95;
    accept_pct  = '{25, 35};
    rsp_pct     = 80;
    steps(1500);
    pipe_bias = 90;
    steps(1000);
    pipe_bias = 50;
    drain();
    requesters.delete();
    if (st_room_low == 0) fail("no cycle without room");
  endtask

  // Limits lowered below the counts (review case AL-4)
  task automatic test_lower();
    int outcome;
    quiet();
    set_enable(1'b1);
    for (int r = 1; r <= 6; r++) for (int i = 0; i < 2; i++) present(r, 1'b0, 1'b0, outcome);
    steps(1);
    if (class_count_of(0) != 12) fail($sformatf("class 0 count %0d, 12 expected", class_count_of(0)));

    // The first cycle of the new values still admits by the old ones
    set_limits(0, 1, 4);
    present(1, 1'b0, 1'b0, outcome);
    if (outcome != OUT_ADMITTED) fail("request in the first cycle of the lowered limits not admitted by the old ones");
    present(2, 1'b0, 1'b0, outcome);
    if (outcome != OUT_HELD) fail("request above the lowered limits not held");
    steps(1);
    if (class_count_of(0) != 13) fail($sformatf("class 0 count %0d, 13 expected", class_count_of(0)));
    rsp_pct = 30;
    steps(400);
    if (hold_q) fail("held request not admitted once the counts fell below the limits");

    // Traffic against limits moved up and down
    requesters.delete();
    for (int r = 1; r <= 6; r++) requesters.push_back(r);
    legal_pct   = 60;
    present_pct = 100;
    accept_pct  = '{50, 50};
    steps(600);
    set_limits(0, 2, 2);
    steps(600);
    set_limits(0, 5, 9);
    steps(300);
    set_limits(0, 1, 1);
    steps(300);
    drain();
    set_limits(0, COUNT_MAX, COUNT_MAX);
    set_enable(1'b0);
    requesters.delete();
    steps(2);
  endtask

  // Fenced classes, presented and held
  task automatic test_fence();
    int outcome;
    quiet();
    set_enable(1'b1);
    set_class(50, 2);
    set_class(51, 3);
    set_class(52, 1);
    set_limits(2, 0, COUNT_MAX);
    set_limits(3, COUNT_MAX, 0);
    set_limits(1, 1, COUNT_MAX);
    steps(3);
    present(50, 1'b1, 1'b0, outcome);
    if (outcome != OUT_FENCED) fail("requester 50 of class 2 with REQ 0 not fenced");
    present(51, 1'b1, 1'b1, outcome);
    if (outcome != OUT_FENCED) fail("requester 51 of class 3 with CLASS 0 not fenced");
    steps(1);
    if (class_count_of(2) != 0 || class_count_of(3) != 0) fail("fenced request counted");

    // A held request of class 1 is fenced once its class is
    present(52, 1'b1, 1'b0, outcome);
    present(52, 1'b1, 1'b0, outcome);
    if (outcome != OUT_HELD) fail("second request of requester 52 at REQ 1 not held");
    steps(3);
    set_limits(1, 0, COUNT_MAX);
    step();
    if (!hold_q) fail("held request left in the first cycle of the fence");
    step();
    if (hold_q || st_fenced_held == 0) fail("held request not fenced in the second cycle of the fence");

    // With ENABLE clear the admit bits follow room alone
    set_enable(1'b0);
    steps(2);
    present(50, 1'b1, 1'b0, outcome);
    if (outcome != OUT_ADMITTED) fail("requester 50 not admitted with ENABLE clear");
    drain();
    for (int c = 1; c < CLASSES; c++) set_limits(c, COUNT_MAX, COUNT_MAX);
    steps(2);
  endtask

  // ENABLE set and cleared in mid-traffic
  task automatic test_enable();
    requesters.delete();
    for (int i = 0; i < 16; i++) requesters.push_back($urandom_range(0, REQUESTERS - 1));
    foreach (requesters[i]) set_class(requesters[i], $urandom_range(0, CLASSES - 1));
    for (int c = 0; c < CLASSES; c++) set_limits(c, $urandom_range(1, 3), $urandom_range(2, 8));
    present_pct   = 80;
    legal_pct     = 85;
    accept_pct    = '{50, 60};
    rsp_pct       = 40;
    rsp_delay_max = 20;
    for (int i = 0; i < 30; i++) begin
      set_enable(!w_enable);
      steps($urandom_range(20, 200));
    end
    drain();
    requesters.delete();
  endtask

  // Held cycles per class, cleared by writes
  task automatic test_held();
    int outcome;
    quiet();
    set_enable(1'b1);
    set_class(60, 2);
    set_limits(2, 1, COUNT_MAX);
    steps(3);
    present(60, 1'b1, 1'b0, outcome);
    present(60, 1'b1, 1'b0, outcome);
    if (outcome != OUT_HELD) fail("second request of requester 60 not held");

    // Held from the cycle after the handshake, counted at the end of each
    steps(9);
    if (held_count[2*HELD_W+:HELD_W] !== 32'd8) begin
      fail($sformatf("held_count[2] %0d in the ninth held cycle, 8 expected", held_count[2*HELD_W+:HELD_W]));
    end

    // A clear in a held cycle leaves that cycle counted
    cycle_start();
    held_clear[2] = 1'b1;
    cycle_check();
    step();
    if (held_count[2*HELD_W+:HELD_W] !== 32'd1) fail("a clear did not leave the held cycle of its own cycle");
    clear_pct = 20;
    steps(200);
    clear_pct = 0;
    drain();
    if (held_count[2*HELD_W+:HELD_W] === 32'd0) fail("held_count[2] cleared by nothing");
    cycle_start();
    held_clear = '1;
    cycle_check();
    step();
    if (held_count !== '0) fail("held counters not cleared without a held request");
    set_limits(2, COUNT_MAX, COUNT_MAX);
    set_enable(1'b0);
    steps(2);
  endtask

  // Random traffic with register writes
  task automatic test_random(input int cycles_total, input int write_gap, input int resets);
    int reset_at[$];
    requesters.delete();
    for (int i = 0; i < 12; i++) requesters.push_back($urandom_range(0, REQUESTERS - 1));
    foreach (requesters[i]) set_class(requesters[i], $urandom_range(0, CLASSES - 1));
    for (int i = 0; i < resets; i++) reset_at.push_back($urandom_range(100, cycles_total - 100));
    set_enable(1'($urandom));
    for (int t = 0; t < cycles_total; t++) begin
      if (t % 500 == 0) begin
        present_pct   = $urandom_range(30, 100);
        legal_pct     = $urandom_range(60, 100);
        accept_pct[0] = $urandom_range(10, 100);
        accept_pct[1] = $urandom_range(10, 100);
        rsp_pct       = $urandom_range(20, 100);
        rsp_delay_max = $urandom_range(1, 30);
        decerr_pct    = $urandom_range(50, 100);
        clear_pct     = $urandom_range(0, 3);
        pipe_bias     = $urandom_range(0, 100);
      end
      if (write_gap != 0 && $urandom_range(1, write_gap) == 1) random_write();
      foreach (reset_at[i]) begin
        if (reset_at[i] == t) begin
          apply_reset($urandom_range(0, 3));
          // Cycle 1: a request of a requester whose bit is high is admitted
          force_present = 1'b1;
          force_src     = pick_requester();
          force_legal   = 1'b1;
          force_pipe    = 1'($urandom);
          step();
          if (!last_outcome_admitted) fail("request in cycle 1 after reset not admitted");
          for (int i = 0; i < requesters.size(); i++) set_class(requesters[i], $urandom_range(0, CLASSES - 1));
        end
      end
      step();
    end
    drain();
  endtask

  // ==========================================================================
  // Test sequence
  // ==========================================================================

  initial begin
    string test;
    int    n;
    int    write_gap;
    int    resets;

    if (!$value$plusargs("test=%s", test)) test = "random";
    if (!$value$plusargs("n=%d", n)) n = 20000;
    if (!$value$plusargs("write_gap=%d", write_gap)) write_gap = 40;
    if (!$value$plusargs("resets=%d", resets)) resets = 0;
    void'($value$plusargs("watchdog=%d", watchdog));

    registers_reset();
    environment_reset();
    model_reset();
    idle_inputs();
    #1 rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    #1;
    check_outputs();

    case (test)
      "counts":      test_counts();
      "class_defer": test_class_defer();
      "room":        test_room();
      "lower":       test_lower();
      "fence":       test_fence();
      "enable":      test_enable();
      "held":        test_held();
      "directed": begin
        test_counts();
        test_class_defer();
        test_room();
        test_lower();
        test_fence();
        test_held();
      end
      "random":      test_random(n, write_gap, resets);
      default:       fail($sformatf("unknown test %s", test));
    endcase
    drain();

    $display("%0d admitted (%0d at once, %0d after holding), %0d fenced (%0d held first), %0d deferred classes",
             st_admitted, st_at_once, st_after_hold, st_fenced, st_fenced_held, st_deferred);
    $display("%0d responses, %0d places given back, %0d cycles without room, %0d held cycles, %0d clears",
             st_responses, st_pops, st_room_low, st_held_cycles, st_clears);
    $display("%0d same-requester and %0d same-class admissions with a response, %0d class cycles over a limit, %0d resets",
             st_same_req, st_same_class, st_over_limit, st_resets);
    if (st_admitted == 0) fail("nothing admitted");
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
