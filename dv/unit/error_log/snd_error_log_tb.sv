// ============================================================================
// snd_error_log_tb.sv : error log against a counter and record model
// ============================================================================

module snd_error_log_tb;

  localparam int SUBS = 2;
  localparam int DEVICES = 10;
  localparam int COUNTERS = SUBS * DEVICES;
  localparam int COUNT_MAX = 16'hffff;
  localparam int DEPTH = 16;
  localparam logic [1:0] CORRECTED = 2'd1;
  localparam logic [1:0] UNCORRECTABLE = 2'd2;

  logic           clk = 1'b0;
  logic           rst_n = 1'b1;
  longint         cycle = 0;
  int             errors = 0;
  int             watchdog = 1000000;

  logic           err_valid                 [SUBS];
  logic   [ 32:0] err_line                  [SUBS];
  logic   [  1:0] err_status                [SUBS];
  logic   [  3:0] err_device                [SUBS];
  logic           err_patrol                [SUBS];
  logic           err_x8                    [SUBS];
  logic           cfg_ecc_x8;
  logic   [ 15:0] cfg_ce_threshold;
  logic   [  1:0] cfg_irq_enable;
  logic   [  1:0] cmd_irq_clear;
  logic   [ 19:0] cmd_ce_clear;
  logic   [  1:0] cmd_ue_clear;
  logic           cmd_log_pop;
  logic           cmd_overflow_clear;
  logic   [  1:0] log_irq_status;
  logic   [319:0] log_ce_count;
  logic   [ 31:0] log_ue_count;
  logic   [  4:0] log_count;
  logic   [ 15:0] log_overflow;
  logic           log_head_valid;
  logic   [ 33:0] log_head_line;
  logic   [  3:0] log_head_device;
  logic           log_head_ue;
  logic           log_head_patrol;
  logic           log_head_x8;
  logic           irq;

  snd_error_log u_dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .err0_valid        (err_valid[0]),
      .err0_line         (err_line[0]),
      .err0_status       (err_status[0]),
      .err0_device       (err_device[0]),
      .err0_patrol       (err_patrol[0]),
      .err0_x8           (err_x8[0]),
      .err1_valid        (err_valid[1]),
      .err1_line         (err_line[1]),
      .err1_status       (err_status[1]),
      .err1_device       (err_device[1]),
      .err1_patrol       (err_patrol[1]),
      .err1_x8           (err_x8[1]),
      .cfg_ecc_x8        (cfg_ecc_x8),
      .cfg_ce_threshold  (cfg_ce_threshold),
      .cfg_irq_enable    (cfg_irq_enable),
      .cmd_irq_clear     (cmd_irq_clear),
      .cmd_ce_clear      (cmd_ce_clear),
      .cmd_ue_clear      (cmd_ue_clear),
      .cmd_log_pop       (cmd_log_pop),
      .cmd_overflow_clear(cmd_overflow_clear),
      .log_irq_status    (log_irq_status),
      .log_ce_count      (log_ce_count),
      .log_ue_count      (log_ue_count),
      .log_count         (log_count),
      .log_overflow      (log_overflow),
      .log_head_valid    (log_head_valid),
      .log_head_line     (log_head_line),
      .log_head_device   (log_head_device),
      .log_head_ue       (log_head_ue),
      .log_head_patrol   (log_head_patrol),
      .log_head_x8       (log_head_x8),
      .irq               (irq)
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
  // Model
  // ==========================================================================

  typedef struct packed {
    logic [33:0] line;
    logic [3:0]  device;
    logic        ue;
    logic        patrol;
    logic        x8;
  } record_t;

  int      m_ce        [COUNTERS];
  int      m_ue        [SUBS];
  bit      m_status    [2];
  record_t m_log       [$];
  int      m_overflow;

  // Coverage of the cases the log must get right
  int      events = 0;
  int      both_events = 0;
  int      one_room_two_events = 0;
  int      pop_full_events = 0;
  int      lost = 0;
  int      clear_with_event = 0;
  int      ce_saturated = 0;
  int      ue_saturated = 0;
  int      threshold_hits = 0;
  int      irq_cycles = 0;
  int      empty_pops = 0;
  int      resets = 0;
  int      x8_events = 0;
  int      other_mode_events = 0;
  int      other_mode_ue = 0;
  int      mixed_pairs = 0;
  int      mode_flips = 0;

  function automatic void model_reset();
    foreach (m_ce[i]) m_ce[i] = 0;
    foreach (m_ue[i]) m_ue[i] = 0;
    m_status   = '{0, 0};
    m_log.delete();
    m_overflow = 0;
  endfunction

  initial model_reset();

  function automatic int bump(int value);
    return (value == COUNT_MAX) ? COUNT_MAX : value + 1;
  endfunction

  task automatic check_outputs();
    record_t head;
    bit      expect_irq;
    expect_irq = (m_status[0] && cfg_irq_enable[0]) || (m_status[1] && cfg_irq_enable[1]);
    if (irq !== expect_irq) fail($sformatf("irq %b, model %b", irq, expect_irq));
    if (log_irq_status !== {m_status[1], m_status[0]}) begin
      fail($sformatf("status %b, model %b%b", log_irq_status, m_status[1], m_status[0]));
    end
    for (int c = 0; c < COUNTERS; c++) begin
      if (log_ce_count[16*c+:16] !== 16'(m_ce[c])) begin
        fail($sformatf("CE counter %0d is %0d, model %0d", c, log_ce_count[16*c+:16], m_ce[c]));
      end
    end
    for (int s = 0; s < SUBS; s++) begin
      if (log_ue_count[16*s+:16] !== 16'(m_ue[s])) begin
        fail($sformatf("UE counter %0d is %0d, model %0d", s, log_ue_count[16*s+:16], m_ue[s]));
      end
    end
    if (log_count !== 5'(m_log.size())) fail($sformatf("%0d records, model %0d", log_count, m_log.size()));
    if (log_overflow !== 16'(m_overflow)) fail($sformatf("overflow %0d, model %0d", log_overflow, m_overflow));
    head = (m_log.size() != 0) ? m_log[0] : '0;
    if (log_head_valid !== (m_log.size() != 0) ||
        {log_head_line, log_head_device, log_head_ue, log_head_patrol, log_head_x8} !== head) begin
      fail($sformatf("head %b %h/%0d/%b/%b/%b, model %h/%0d/%b/%b/%b", log_head_valid, log_head_line,
                     log_head_device, log_head_ue, log_head_patrol, log_head_x8, head.line, head.device, head.ue,
                     head.patrol, head.x8));
    end
  endtask

  // Clears and the pop apply first, then the events of the cycle in
  // subchannel order
  // A corrected event of the other mode is recorded but not counted
  logic mode_last = 1'b0;

  always @(posedge clk) begin
    record_t record;
    bit      set      [2];
    int      arriving;
    int      counter;
    if (!rst_n) begin
      model_reset();
    end else begin
      check_outputs();
      if (irq) irq_cycles++;

      arriving = 0;
      for (int s = 0; s < SUBS; s++) arriving += err_valid[s];
      if (arriving == 2) both_events++;
      if (arriving == 2 && err_x8[0] != err_x8[1]) mixed_pairs++;
      if (cfg_ecc_x8 !== mode_last) mode_flips++;
      mode_last = cfg_ecc_x8;
      if (arriving == 2 && m_log.size() - (cmd_log_pop && m_log.size() != 0) == DEPTH - 1) one_room_two_events++;
      if (arriving != 0 && cmd_log_pop && m_log.size() == DEPTH) pop_full_events++;
      if (cmd_log_pop && m_log.size() == 0) empty_pops++;

      for (int c = 0; c < COUNTERS; c++) begin
        if (cmd_ce_clear[c]) begin
          if (err_valid[c/DEVICES] && err_status[c/DEVICES] == CORRECTED && err_device[c/DEVICES] == c % DEVICES &&
              err_x8[c/DEVICES] == cfg_ecc_x8) begin
            clear_with_event++;
          end
          m_ce[c] = 0;
        end
      end
      for (int s = 0; s < SUBS; s++) if (cmd_ue_clear[s]) m_ue[s] = 0;
      if (cmd_overflow_clear) m_overflow = 0;
      if (cmd_log_pop && m_log.size() != 0) void'(m_log.pop_front());

      set = '{0, 0};
      for (int s = 0; s < SUBS; s++) begin
        if (!err_valid[s]) continue;
        events++;
        if (err_x8[s]) x8_events++;
        if (err_x8[s] != cfg_ecc_x8) other_mode_events++;
        record.line   = {err_line[s], 1'(s)};
        record.ue     = (err_status[s] == UNCORRECTABLE);
        record.device = record.ue ? 4'd0 : err_device[s];
        record.patrol = err_patrol[s];
        record.x8     = err_x8[s];
        counter       = s * DEVICES + int'(err_device[s]);
        if (record.ue) begin
          if (err_x8[s] != cfg_ecc_x8) other_mode_ue++;
          m_ue[s] = bump(m_ue[s]);
          if (m_ue[s] == COUNT_MAX) ue_saturated++;
          set[1] = 1;
        end else if (err_x8[s] == cfg_ecc_x8) begin
          m_ce[counter] = bump(m_ce[counter]);
          if (m_ce[counter] == COUNT_MAX) ce_saturated++;
          if (m_ce[counter] >= cfg_ce_threshold) begin
            set[0] = 1;
            threshold_hits++;
          end
        end
        if (m_log.size() < DEPTH) begin
          m_log.push_back(record);
        end else begin
          lost++;
          m_overflow = bump(m_overflow);
        end
      end
      for (int b = 0; b < 2; b++) m_status[b] = (m_status[b] && !cmd_irq_clear[b]) || set[b];
    end
  end

  // ==========================================================================
  // Stimulus
  // ==========================================================================

  int event_pct = 30;
  int ue_pct = 20;
  int pop_pct = 20;
  int clear_pct = 1;
  int hot_device = -1;
  int other_pct = 0;
  int flip_pct = 0;

  task automatic idle_inputs();
    for (int s = 0; s < SUBS; s++) begin
      err_valid[s]  = 1'b0;
      err_line[s]   = '0;
      err_status[s] = '0;
      err_device[s] = '0;
      err_patrol[s] = 1'b0;
      err_x8[s]     = 1'b0;
    end
    cfg_ecc_x8         = 1'b0;
    cfg_ce_threshold   = 16'hffff;
    cfg_irq_enable     = 2'b00;
    cmd_irq_clear      = 2'b00;
    cmd_ce_clear       = '0;
    cmd_ue_clear       = '0;
    cmd_log_pop        = 1'b0;
    cmd_overflow_clear = 1'b0;
  endtask

  initial idle_inputs();

  // Inputs of one cycle, set at the falling edge. The device of an
  // uncorrectable event is left random, as the pipeline leaves it undefined.
  // A corrected x8 event names one of the five x8 devices.
  task automatic next_cycle();
    int devices;
    @(negedge clk);
    if (($urandom % 100) < flip_pct) cfg_ecc_x8 = !cfg_ecc_x8;
    for (int s = 0; s < SUBS; s++) begin
      err_valid[s]  = ($urandom % 100) < event_pct;
      err_line[s]   = {1'($urandom), 32'($urandom)};
      err_status[s] = (($urandom % 100) < ue_pct) ? UNCORRECTABLE : CORRECTED;
      err_x8[s]     = (($urandom % 100) < other_pct) ? !cfg_ecc_x8 : cfg_ecc_x8;
      devices       = err_x8[s] ? DEVICES / 2 : DEVICES;
      err_device[s] = (hot_device >= 0 && err_status[s] == CORRECTED) ? 4'(hot_device % devices) :
          (err_status[s] == CORRECTED) ? 4'($urandom % devices) : 4'($urandom);
      err_patrol[s] = 1'($urandom);
      if (!err_valid[s]) err_status[s] = 2'($urandom);
    end
    cmd_log_pop        = ($urandom % 100) < pop_pct;
    cmd_irq_clear      = (($urandom % 100) < 5 * clear_pct) ? 2'($urandom) : 2'b00;
    cmd_ce_clear       = '0;
    cmd_ue_clear       = '0;
    cmd_overflow_clear = ($urandom % 100) < clear_pct;
    if (($urandom % 100) < 4 * clear_pct) cmd_ce_clear[$urandom%COUNTERS] = 1'b1;
    if (($urandom % 100) < clear_pct) cmd_ue_clear[$urandom%SUBS] = 1'b1;
  endtask

  task automatic run(input int cycles);
    repeat (cycles) next_cycle();
  endtask

  // Asserted at a falling edge in mid-traffic, released at a falling edge
  // with events, a pop and clears in the first cycle after
  task automatic reset_pulse(input int cycles);
    @(negedge clk);
    rst_n = 1'b0;
    resets++;
    idle_inputs();
    repeat (cycles) begin
      @(posedge clk);
      if (irq !== 1'b0) fail("irq high in reset");
      @(negedge clk);
    end
    rst_n = 1'b1;
    for (int s = 0; s < SUBS; s++) begin
      err_valid[s]  = 1'b1;
      err_status[s] = s ? UNCORRECTABLE : CORRECTED;
      err_device[s] = 4'($urandom % DEVICES);
      err_line[s]   = {1'($urandom), 32'($urandom)};
    end
    cfg_ce_threshold = 16'd1;
    cfg_irq_enable   = 2'b11;
    cmd_log_pop      = 1'b1;
    cmd_irq_clear    = 2'b11;
  endtask

  // ==========================================================================
  // Mode change around events
  // ==========================================================================

  // The mode input changes in cycle M, which follows the register write of
  // cycle M - 1. An event in cycle M + offset, offset -3 to 3, is counted
  // exactly when its mode equals the mode held in its own cycle. The result
  // is checked here directly, as well as by the model.
  localparam logic [3:0] SWEEP_DEVICE = 4'd2;

  int sweep_cases = 0;
  int sweep_counted = 0;

  task automatic sweep_case(input bit old_mode, input int offset, input bit mode0, input bit mode1,
                            input bit [1:0] valid, input bit ue);
    bit      mode_at_event;
    bit      counted       [SUBS];
    bit      modes         [SUBS];
    int      counter;
    record_t head;

    // Counters, status and records emptied first
    @(negedge clk);
    for (int s = 0; s < SUBS; s++) err_valid[s] = 1'b0;
    cfg_ecc_x8         = old_mode;
    cfg_ce_threshold   = 16'd1;
    cmd_ce_clear       = '1;
    cmd_ue_clear       = '1;
    cmd_irq_clear      = 2'b11;
    cmd_overflow_clear = 1'b1;
    cmd_log_pop        = 1'b1;
    repeat (DEPTH + 1) @(negedge clk);
    cmd_ce_clear       = '0;
    cmd_ue_clear       = '0;
    cmd_irq_clear      = 2'b00;
    cmd_overflow_clear = 1'b0;
    cmd_log_pop        = 1'b0;

    modes = '{mode0, mode1};
    for (int i = -3; i <= 3; i++) begin
      cfg_ecc_x8 = (i >= 0) ? !old_mode : old_mode;
      for (int s = 0; s < SUBS; s++) begin
        err_valid[s]  = valid[s] && (i == offset);
        err_status[s] = ue ? UNCORRECTABLE : CORRECTED;
        err_device[s] = SWEEP_DEVICE;
        err_line[s]   = {1'($urandom), 32'($urandom)};
        err_patrol[s] = 1'b0;
        err_x8[s]     = modes[s];
      end
      @(negedge clk);
    end
    for (int s = 0; s < SUBS; s++) err_valid[s] = 1'b0;

    mode_at_event = (offset >= 0) ? !old_mode : old_mode;
    for (int s = 0; s < SUBS; s++) begin
      counted[s] = valid[s] && !ue && (modes[s] == mode_at_event);
      if (counted[s]) sweep_counted++;
    end
    sweep_cases++;
    for (int c = 0; c < COUNTERS; c++) begin
      counter = (c % DEVICES == int'(SWEEP_DEVICE)) ? int'(counted[c/DEVICES]) : 0;
      if (log_ce_count[16*c+:16] !== 16'(counter)) begin
        fail($sformatf("mode %b to %b, event at offset %0d, modes %b%b: CE counter %0d is %0d, expected %0d",
                       old_mode, !old_mode, offset, mode1, mode0, c, log_ce_count[16*c+:16], counter));
      end
    end
    for (int s = 0; s < SUBS; s++) begin
      if (log_ue_count[16*s+:16] !== 16'(valid[s] && ue)) begin
        fail($sformatf("mode %b to %b, UE at offset %0d: UE counter %0d is %0d", old_mode, !old_mode, offset, s,
                       log_ue_count[16*s+:16]));
      end
    end
    if (log_irq_status !== {ue, counted[0] || counted[1]}) begin
      fail($sformatf("mode %b to %b, event at offset %0d, modes %b%b: status %b", old_mode, !old_mode, offset, mode1,
                     mode0, log_irq_status));
    end
    if (log_count !== 5'(valid[0] + valid[1])) fail($sformatf("sweep: %0d records", log_count));
    if (!log_head_valid || log_head_x8 !== (valid[0] ? mode0 : mode1) ||
        log_head_device !== (ue ? 4'd0 : SWEEP_DEVICE)) begin
      fail($sformatf("mode %b to %b, event at offset %0d: head X8 %b device %0d", old_mode, !old_mode, offset,
                     log_head_x8, log_head_device));
    end

    // The second record of a pair
    if (valid == 2'b11) begin
      cmd_log_pop = 1'b1;
      @(negedge clk);
      cmd_log_pop = 1'b0;
      if (log_head_x8 !== mode1) fail($sformatf("sweep: second record X8 %b, expected %b", log_head_x8, mode1));
    end
  endtask

  task automatic mode_sweep();
    event_pct = 0;
    for (int old_mode = 0; old_mode < 2; old_mode++) begin
      for (int offset = -3; offset <= 3; offset++) begin
        for (int modes = 0; modes < 4; modes++) begin
          sweep_case(1'(old_mode), offset, modes[0], modes[1], 2'b11, 1'b0);
          sweep_case(1'(old_mode), offset, modes[0], modes[1], 2'b01, 1'b0);
          sweep_case(1'(old_mode), offset, modes[0], modes[1], 2'b10, 1'b0);
        end
        sweep_case(1'(old_mode), offset, !old_mode, !old_mode, 2'b01, 1'b1);
        sweep_case(1'(old_mode), offset, old_mode, old_mode, 2'b10, 1'b1);
      end
    end
  endtask

  // ==========================================================================
  // Sequence
  // ==========================================================================

  initial begin
    int cycles_per_round;
    cycles_per_round = 5000;
    void'($value$plusargs("cycles=%d", cycles_per_round));
    void'($value$plusargs("watchdog=%d", watchdog));

    #1 rst_n = 1'b0;
    reset_pulse(3);
    run(50);

    // Random rounds with thresholds, masks, pop rates and clears varied
    for (int r = 0; r < 8; r++) begin
      event_pct        = 10 + $urandom % 90;
      ue_pct           = $urandom % 40;
      pop_pct          = $urandom % 80;
      clear_pct        = $urandom % 4;
      hot_device       = ($urandom % 3 == 0) ? int'($urandom % DEVICES) : -1;
      cfg_ce_threshold = ($urandom % 4 == 0) ? 16'hffff : 16'($urandom % 40);
      cfg_irq_enable   = 2'($urandom);
      cfg_ecc_x8       = 1'($urandom);
      other_pct        = (r % 4 == 0) ? 0 : (r % 4 == 1) ? 5 : 30;
      flip_pct         = (r % 3 == 2) ? 1 : 0;
      run(cycles_per_round);
      if (r % 2 == 1) begin
        reset_pulse(1 + $urandom % 3);
        run(5);
      end
    end

    // Events of both modes at each cycle offset around a mode change
    other_pct = 0;
    flip_pct  = 0;
    mode_sweep();
    idle_inputs();

    // Pops of an empty log, with no events
    event_pct = 0;
    pop_pct   = 100;
    run(40);

    // Saturation: one device of each subchannel hammered past the counter
    // top and the default threshold, the log full all the while
    event_pct        = 100;
    ue_pct           = 0;
    pop_pct          = 0;
    clear_pct        = 0;
    hot_device       = 3;
    cfg_ce_threshold = 16'hffff;
    cfg_irq_enable   = 2'b01;
    cmd_irq_clear    = 2'b00;
    run(COUNT_MAX + 100);
    if (!irq) fail("CE threshold at the reset value never raised irq");
    ue_pct = 100;
    run(COUNT_MAX + 100);

    // Then drained with clears and pops
    event_pct = 0;
    pop_pct   = 50;
    clear_pct = 10;
    run(2000);

    if (errors == 0 && both_events > 1000 && one_room_two_events > 10 && pop_full_events > 10 && lost > 1000 &&
        clear_with_event > 0 && ce_saturated > 0 && ue_saturated > 0 && threshold_hits > 100 && irq_cycles > 100 &&
        empty_pops > 10 && x8_events > 1000 && other_mode_events > 1000 && other_mode_ue > 10 && mixed_pairs > 100 &&
        mode_flips > 10 && sweep_cases == 196 && sweep_counted > 0) begin
      $display(
          "TEST PASSED: %0d events, %0d pairs, %0d lost, %0d threshold hits, %0d resets, %0d x8 events, %0d of the other mode, %0d mode changes, %0d sweep cases",
          events, both_events, lost, threshold_hits, resets, x8_events, other_mode_events, mode_flips, sweep_cases);
    end else begin
      $display(
          "TEST FAILED: %0d errors; pairs %0d, one room %0d, pop when full %0d, lost %0d, clear with event %0d, CE saturated %0d, UE saturated %0d, threshold %0d, irq %0d, empty pops %0d, x8 %0d, other mode %0d, other mode UE %0d, mixed pairs %0d, mode changes %0d, sweep cases %0d, sweep counted %0d",
          errors, both_events, one_room_two_events, pop_full_events, lost, clear_with_event, ce_saturated,
          ue_saturated, threshold_hits, irq_cycles, empty_pops, x8_events, other_mode_events, other_mode_ue,
          mixed_pairs, mode_flips, sweep_cases, sweep_counted);
    end
    $finish;
  end

endmodule
