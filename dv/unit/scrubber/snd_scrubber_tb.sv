// ============================================================================
// snd_scrubber_tb.sv : patrol scrubber against a walk model
// ============================================================================

module snd_scrubber_tb;

  localparam int LINE_W = 34;
  localparam int IVL_W = 24;
  localparam int PASSES_W = 32;
  localparam longint IVL_MAX = (64'd1 << IVL_W) - 1;
  localparam longint PASSES_MAX = (64'd1 << PASSES_W) - 1;
  localparam logic [LINE_W-1:0] LINE_MAX = '1;
  localparam int IVL_RESET = 4096;

  logic                clk = 1'b0;
  logic                rst_n = 1'b1;
  longint              cycle = 0;
  int                  errors = 0;
  int                  watchdog = 400000;

  logic                cfg_patrol_enable;
  logic [   IVL_W-1:0] cfg_patrol_interval;
  logic [  LINE_W-1:0] cfg_patrol_base;
  logic [  LINE_W-1:0] cfg_patrol_limit;
  logic                cmd_patrol_restart;
  logic                cmd_passes_clear;
  logic                scrub0_valid;
  logic                scrub0_ready;
  logic [  LINE_W-2:0] scrub0_line;
  logic                scrub1_valid;
  logic                scrub1_ready;
  logic [  LINE_W-2:0] scrub1_line;
  logic [  LINE_W-1:0] scr_pos;
  logic [PASSES_W-1:0] scr_passes;

  snd_scrubber u_dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .cfg_patrol_enable  (cfg_patrol_enable),
      .cfg_patrol_interval(cfg_patrol_interval),
      .cfg_patrol_base    (cfg_patrol_base),
      .cfg_patrol_limit   (cfg_patrol_limit),
      .cmd_patrol_restart (cmd_patrol_restart),
      .cmd_passes_clear   (cmd_passes_clear),
      .scrub0_valid       (scrub0_valid),
      .scrub0_ready       (scrub0_ready),
      .scrub0_line        (scrub0_line),
      .scrub1_valid       (scrub1_valid),
      .scrub1_ready       (scrub1_ready),
      .scrub1_line        (scrub1_line),
      .scr_pos            (scr_pos),
      .scr_passes         (scr_passes)
  );

  always #5 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle == watchdog) begin
      $display("TEST FAILED: watchdog at cycle %0d", cycle);
      $finish;
    end
  end

  task automatic fail(string what);
    errors++;
    if (errors <= 10) $display("ERROR cycle %0d: %s", cycle, what);
  endtask

  // ==========================================================================
  // Register emulation
  // ==========================================================================

  // Inputs change on the falling edge. A register write in cycle c gives its
  // action pulse in c and the new value from c+1, as the register file does:
  // values set in next_* are staged by next_cycle and applied by the one
  // after.
  logic [LINE_W-1:0] next_base;
  logic [LINE_W-1:0] next_limit;
  logic [ IVL_W-1:0] next_interval;
  logic              next_enable;
  logic [LINE_W-1:0] staged_base;
  logic [LINE_W-1:0] staged_limit;
  logic [ IVL_W-1:0] staged_interval;
  logic              staged_enable;
  int                ready_pct[2] = '{100, 100};

  task automatic idle_inputs();
    cfg_patrol_enable   = 1'b0;
    cfg_patrol_interval = IVL_W'(IVL_RESET);
    cfg_patrol_base     = '0;
    cfg_patrol_limit    = '0;
    cmd_patrol_restart  = 1'b0;
    cmd_passes_clear    = 1'b0;
    next_base           = '0;
    next_limit          = '0;
    next_interval       = IVL_W'(IVL_RESET);
    next_enable         = 1'b0;
    staged_base         = '0;
    staged_limit        = '0;
    staged_interval     = IVL_W'(IVL_RESET);
    staged_enable       = 1'b0;
  endtask

  initial idle_inputs();

  // One cycle, called before a falling edge
  task automatic next_cycle(input bit restart = 0, input bit clear = 0);
    @(negedge clk);
    cfg_patrol_base     = staged_base;
    cfg_patrol_limit    = staged_limit;
    cfg_patrol_interval = staged_interval;
    cfg_patrol_enable   = staged_enable;
    cmd_patrol_restart  = restart;
    cmd_passes_clear    = clear;
    scrub0_ready        = ($urandom % 100) < ready_pct[0];
    scrub1_ready        = ($urandom % 100) < ready_pct[1];
    staged_base         = next_base;
    staged_limit        = next_limit;
    staged_interval     = next_interval;
    staged_enable       = next_enable;
  endtask

  task automatic write_range(input logic [LINE_W-1:0] base, input logic [LINE_W-1:0] limit);
    next_base  = base;
    next_limit = limit;
    next_cycle(1'b1, 1'b0);
  endtask

  task automatic run(input int cycles);
    repeat (cycles) next_cycle();
  endtask

  // ==========================================================================
  // Walk model
  // ==========================================================================

  // An interval starts in the cycle a request is first presented, or in the
  // first enabled cycle. The next request is raised once max(IVL, 1) cycles
  // have passed since that start and no request is left waiting, and it is
  // presented in the cycle after.
  bit                m_pending;
  logic [LINE_W-1:0] m_line;
  longint            m_start;
  logic [LINE_W-1:0] m_walk;
  bit                m_restart;
  longint            m_passes;
  bit                m_enabled;
  int                taken = 0;
  int                wraps = 0;
  int                restarts = 0;
  int                resets = 0;
  int                stalls = 0;
  longint            presented[$];
  logic [LINE_W-1:0] presented_line[$];

  function automatic void model_reset();
    m_pending = 1'b0;
    m_start   = 0;
    m_walk    = '0;
    m_restart = 1'b0;
    m_passes  = 0;
    m_enabled = 1'b0;
  endfunction

  initial model_reset();

  always @(posedge clk) begin
    logic [LINE_W-1:0] line;
    logic              handshake;
    logic              raise;
    logic              wrap;
    longint            interval;
    if (!rst_n) begin
      model_reset();
    end else begin

      // Outputs of this cycle
      if (scrub0_valid !== (m_pending && !m_line[0]) || scrub1_valid !== (m_pending && m_line[0])) begin
        fail($sformatf("valid %b%b, model %b line %h", scrub1_valid, scrub0_valid, m_pending, m_line));
      end else if (m_pending && (m_line[0] ? scrub1_line : scrub0_line) !== m_line[LINE_W-1:1]) begin
        fail($sformatf("line %h, model %h", m_line[0] ? {scrub1_line, 1'b1} : {scrub0_line, 1'b0}, m_line));
      end
      line = m_restart ? cfg_patrol_base : m_walk;
      if (scr_pos !== line) fail($sformatf("position %h, model %h", scr_pos, line));
      if (scr_passes !== PASSES_W'(m_passes)) fail($sformatf("passes %0d, model %0d", scr_passes, m_passes));

      // Step
      handshake = m_pending && (m_line[0] ? scrub1_ready : scrub0_ready);
      if (m_pending && !handshake) stalls++;
      if (cfg_patrol_enable && !m_enabled) m_start = cycle;
      interval = (cfg_patrol_interval == 0) ? 1 : longint'(cfg_patrol_interval);
      raise = cfg_patrol_enable && (cycle + 1 - m_start >= interval) && (!m_pending || handshake);
      wrap = line >= cfg_patrol_limit;
      if (cmd_passes_clear) m_passes = 0;
      if (handshake) begin
        m_pending = 1'b0;
        taken++;
      end
      if (raise) begin
        m_pending = 1'b1;
        m_line    = line;
        m_start   = cycle + 1;
        m_walk    = wrap ? cfg_patrol_base : line + 1'b1;
        presented.push_back(cycle + 1);
        presented_line.push_back(line);
        if (wrap) begin
          wraps++;
          if (m_passes != PASSES_MAX) m_passes++;
        end
      end else if (m_restart) begin
        m_walk = cfg_patrol_base;
      end
      if (m_restart) restarts++;
      m_restart = cmd_patrol_restart;
      m_enabled = cfg_patrol_enable;
    end
  end

  // ==========================================================================
  // Resets
  // ==========================================================================

  // Asserted at a falling edge, in mid-traffic, and released at a falling
  // edge with a request possible in the first cycle after
  task automatic reset_pulse(input int cycles, input bit first_enable);
    @(negedge clk);
    rst_n = 1'b0;
    resets++;
    idle_inputs();
    repeat (cycles) begin
      @(posedge clk);
      if (scrub0_valid !== 1'b0 || scrub1_valid !== 1'b0) fail("request valid in reset");
      @(negedge clk);
    end
    rst_n               = 1'b1;
    next_enable         = first_enable;
    next_interval       = IVL_W'($urandom % 3);
    staged_enable       = first_enable;
    staged_interval     = next_interval;
    cfg_patrol_enable   = first_enable;
    cfg_patrol_interval = next_interval;
    scrub0_ready        = 1'b1;
    scrub1_ready        = 1'b1;
  endtask

  // ==========================================================================
  // Directed cases
  // ==========================================================================

  // Literal expectations for one steady walk, independent of the model
  task automatic directed_walk();
    longint first;
    presented.delete();
    presented_line.delete();
    ready_pct = '{100, 100};
    next_interval = 7;
    next_cycle(1'b0, 1'b1);
    write_range(34'd10, 34'd13);
    next_enable = 1'b1;
    next_cycle();
    first = cycle + 1;
    run(7 * 10 + 3);
    next_enable = 1'b0;
    next_cycle();
    if (presented.size() != 10) fail($sformatf("%0d requests in 10 intervals", presented.size()));
    for (int i = 0; i < presented.size(); i++) begin
      if (presented[i] != first + 7 * (i + 1)) begin
        fail($sformatf("request %0d presented at %0d, first enabled cycle %0d", i, presented[i], first - 1));
      end
      if (presented_line[i] != 34'd10 + 34'(i % 4)) fail($sformatf("request %0d line %h", i, presented_line[i]));
    end
    if (scr_passes != 2) fail($sformatf("%0d passes after ten lines of four", scr_passes));
  endtask

  // A limit below the base scrubs the base alone, and the top line wraps
  task automatic directed_edges();
    ready_pct     = '{100, 100};
    next_interval = 1;
    write_range(34'd100, 34'd5);
    next_enable = 1'b1;
    run(20);
    write_range(LINE_MAX - 3, LINE_MAX);
    run(20);
    next_interval = 0;
    write_range(34'hffff_fffe, 34'h1_0000_0001);
    run(20);
    next_enable = 1'b0;
    run(5);
  endtask

  // A request stalled at its pipeline holds the walk, and disabling lets it
  // finish
  task automatic directed_stall();
    next_interval = 2;
    write_range(34'd0, 34'd63);
    next_enable = 1'b1;
    ready_pct   = '{0, 100};
    run(40);
    next_enable = 1'b0;
    run(10);
    ready_pct = '{100, 100};
    run(10);
    if (scrub0_valid || scrub1_valid) fail("request still waiting after the stall ended");
  endtask

  // Saturation of the pass count from a preloaded value. Assertions are off
  // while the count is forced.
  task automatic directed_saturation();
    next_interval = 0;
    write_range(34'd0, 34'd0);
    next_enable = 1'b1;
    ready_pct   = '{100, 100};
    run(4);
    $assertoff;
    @(posedge clk);
    #1;
    force u_dut.scr_passes_q = 32'hffff_fffd;
    m_passes = 64'hffff_fffd;
    @(negedge clk);
    release u_dut.scr_passes_q;
    repeat (2) @(posedge clk);
    #1 $asserton;
    run(10);
    if (scr_passes != 32'hffff_ffff) fail($sformatf("pass count %h did not saturate", scr_passes));
    next_cycle(1'b0, 1'b1);
    next_enable = 1'b0;
    run(4);
  endtask

  // The timer stops at its top value, which still meets the largest interval.
  // This takes twice 2^24 cycles.
  task automatic directed_long_interval();
    longint start;
    next_interval = IVL_W'(IVL_MAX);
    next_enable   = 1'b1;
    ready_pct     = '{0, 0};
    next_cycle();
    start = cycle + 1;
    presented.delete();
    while (presented.size() < 1) next_cycle();
    if (presented[0] != start + IVL_MAX) begin
      fail($sformatf("largest interval: request at %0d from %0d", presented[0], start));
    end

    // Held past a whole interval by a stalled pipeline, so the timer stops
    // at its top value, then taken at once
    repeat (IVL_MAX + 1000) next_cycle();
    ready_pct = '{100, 100};
    run(4);
    next_enable = 1'b0;
    run(4);
  endtask

  // ==========================================================================
  // Random traffic
  // ==========================================================================

  function automatic logic [LINE_W-1:0] random_line();
    case ($urandom % 4)
      0:       return LINE_W'($urandom % 64);
      1:       return {2'($urandom), 32'($urandom)};
      2:       return LINE_MAX - LINE_W'($urandom % 32);
      default: return 34'h1_0000_0000 - LINE_W'($urandom % 32);
    endcase
  endfunction

  task automatic random_phase(input int cycles);
    logic [LINE_W-1:0] base;
    for (int n = 0; n < cycles; n++) begin
      case ($urandom % 200)
        0: next_enable = !next_enable;
        1, 2: begin
          next_interval = ($urandom % 4 == 0) ? IVL_W'($urandom % 200) : IVL_W'($urandom % 6);
        end
        3, 4: begin
          base = random_line();
          write_range(base, ($urandom % 4 == 0) ? random_line() : base + LINE_W'($urandom % 24));
          continue;
        end
        5: begin
          next_cycle(1'b0, 1'b1);
          continue;
        end
        6: begin
          ready_pct[$urandom%2] = $urandom % 101;
        end
        7: begin
          next_cycle(1'b1, $urandom % 2);
          continue;
        end
        default: ;
      endcase
      next_cycle();
    end
  endtask

  // ==========================================================================
  // Sequence
  // ==========================================================================

  initial begin
    int cycles_per_round;
    int rounds;
    cycles_per_round = 4000;
    rounds = 6;
    void'($value$plusargs("cycles=%d", cycles_per_round));
    void'($value$plusargs("rounds=%d", rounds));
    void'($value$plusargs("watchdog=%d", watchdog));

    // Reset from the start, a request allowed in the first cycle after
    scrub0_ready = 1'b1;
    scrub1_ready = 1'b1;
    #1 rst_n = 1'b0;
    reset_pulse(3, 1'b1);
    run(20);

    next_enable = 1'b0;
    run(5);
    directed_walk();
    directed_edges();
    directed_stall();
    directed_saturation();
    if ($test$plusargs("long_interval")) directed_long_interval();

    // Random rounds, each ended by a reset in mid-traffic
    for (int r = 0; r < rounds; r++) begin
      next_enable   = 1'b1;
      next_interval = IVL_W'($urandom % 5);
      ready_pct     = '{50 + $urandom % 51, 50 + $urandom % 51};
      write_range(random_line(), random_line());
      random_phase(cycles_per_round);
      reset_pulse(1 + $urandom % 3, $urandom % 2);
      run(10);
    end

    run(20);
    if (errors == 0 && taken > 1000 && wraps > 50 && restarts > 20 && stalls > 100) begin
      $display("TEST PASSED: %0d requests, %0d wraps, %0d restarts, %0d stalled cycles, %0d resets", taken, wraps,
               restarts, stalls, resets);
    end else begin
      $display("TEST FAILED: %0d errors, %0d requests, %0d wraps, %0d restarts, %0d stalled cycles", errors, taken,
               wraps, restarts, stalls);
    end
    $finish;
  end

endmodule
