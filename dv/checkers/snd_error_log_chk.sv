// ============================================================================
// snd_error_log_chk.sv : bound checks of the error log
// ============================================================================

module snd_error_log_chk #(
    parameter int COUNTERS = 20,
    parameter int COUNT_W  = 16,
    parameter int DEPTH    = 16,
    parameter int LEVEL_W  = 5,
    parameter int PTR_W    = 4
) (
    input logic                        clk,
    input logic                        rst_n,
    input logic                        err0_valid,
    input logic [                 1:0] err0_status,
    input logic [                 3:0] err0_device,
    input logic                        err0_x8,
    input logic                        err1_valid,
    input logic [                 1:0] err1_status,
    input logic [                 3:0] err1_device,
    input logic                        err1_x8,
    input logic                        cfg_ecc_x8,
    input logic [         COUNT_W-1:0] cfg_ce_threshold,
    input logic [                 1:0] cfg_irq_enable,
    input logic [                 1:0] cmd_irq_clear,
    input logic [        COUNTERS-1:0] cmd_ce_clear,
    input logic [                 1:0] cmd_ue_clear,
    input logic                        cmd_log_pop,
    input logic                        cmd_overflow_clear,
    input logic [                 1:0] log_irq_status,
    input logic [COUNTERS*COUNT_W-1:0] log_ce_count,
    input logic [       2*COUNT_W-1:0] log_ue_count,
    input logic [         LEVEL_W-1:0] log_count,
    input logic [         COUNT_W-1:0] log_overflow,
    input logic                        log_head_valid,
    input logic                        log_head_x8,
    input logic [           PTR_W-1:0] log_rd_q,
    input logic [           PTR_W-1:0] log_wr_q,
    input logic [         LEVEL_W-1:0] log_level_q,
    input logic                        irq
);

  localparam logic [1:0] CORRECTED = 2'd1;
  localparam logic [1:0] UNCORRECTABLE = 2'd2;
  localparam int DEVICES = COUNTERS / 2;
  localparam logic [COUNT_W-1:0] COUNT_MAX = '1;

  wire [1:0] valid = {err1_valid, err0_valid};
  wire [1:0] status[2];
  wire [3:0] device[2];
  wire [1:0] x8 = {err1_x8, err0_x8};
  assign status[0] = err0_status;
  assign status[1] = err1_status;
  assign device[0] = err0_device;
  assign device[1] = err1_device;

  wire [1:0] ev_ue = {valid[1] && status[1] == UNCORRECTABLE, valid[0] && status[0] == UNCORRECTABLE};
  wire [1:0] ev_ce = {valid[1] && status[1] == CORRECTED, valid[0] && status[0] == CORRECTED};
  wire [1:0] events = 2'(ev_ue[0] || ev_ce[0]) + 2'(ev_ue[1] || ev_ce[1]);
  wire pop = cmd_log_pop && log_count != '0;

  // Corrected events decoded under the mode held in their cycle are counted,
  // the others only recorded
  wire [1:0] ev_counted = ev_ce & ~(x8 ^ {2{cfg_ecc_x8}});
  wire [1:0] ev_other = ev_ce & (x8 ^ {2{cfg_ecc_x8}});

  // Predictions made in one cycle are checked in the next
  logic check_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) check_q <= 1'b0;
    else check_q <= 1'b1;
  end

  // --------------------------------------------------------------------------
  // Interrupt
  // --------------------------------------------------------------------------

  a_irq_level : assert property (@(posedge clk) disable iff (!rst_n) irq == |(log_irq_status & cfg_irq_enable))
  else $error("snd_error_log_chk %m: irq %b, status %b, enable %b", irq, log_irq_status, cfg_irq_enable);

  // Status bits rise only with their events and fall only where a one is
  // written
  logic [1:0] status_max_q;
  logic [1:0] status_min_q;

  always @(posedge clk) begin
    status_max_q <= (log_irq_status & ~cmd_irq_clear) | {|ev_ue, |ev_counted};
    status_min_q <= (log_irq_status & ~cmd_irq_clear) | {|ev_ue, 1'b0};
  end

  a_status_step : assert property (@(posedge clk) disable iff (!rst_n)
      check_q |-> (log_irq_status & ~status_max_q) == '0 && (status_min_q & ~log_irq_status) == '0)
  else $error("snd_error_log_chk %m: status %b outside %b to %b", log_irq_status, status_min_q, status_max_q);

  a_quiet_in_reset : assert property (@(posedge clk) !rst_n |-> !irq)
  else $error("snd_error_log_chk %m: irq high in reset");

  // CE_THRESHOLD is set by a counted event whose counter, after the event,
  // is at or above the threshold held in the event's cycle
  logic [1:0] cause_expect_q;

  always @(posedge clk) begin
    logic reach;
    reach = 1'b0;
    for (int s = 0; s < 2; s++) begin
      for (int d = 0; d < DEVICES; d++) begin
        if (ev_counted[s] && device[s] == 4'(d)) begin
          reach |= next_count(log_ce_count[(s*DEVICES+d)*COUNT_W+:COUNT_W], 1'b1,
                              cmd_ce_clear[s*DEVICES+d]) >= cfg_ce_threshold;
        end
      end
    end
    cause_expect_q <= (log_irq_status & ~cmd_irq_clear) | {|ev_ue, reach};
  end

  a_irq_step : assert property (@(posedge clk) disable iff (!rst_n) check_q |-> log_irq_status == cause_expect_q)
  else $error("snd_error_log_chk %m: status %b, expected %b", log_irq_status, cause_expect_q);

  a_mode_no_cause : assert property (@(posedge clk) disable iff (!rst_n)
      |ev_other && !(|ev_counted) && (!log_irq_status[0] || cmd_irq_clear[0]) |=> !log_irq_status[0])
  else $error("snd_error_log_chk %m: an event of the other mode set CE_THRESHOLD");

  // --------------------------------------------------------------------------
  // Counters never wrap
  // --------------------------------------------------------------------------

  // Each counter's next value is predicted from this cycle's event and clear
  function automatic logic [COUNT_W-1:0] next_count(logic [COUNT_W-1:0] count, logic event_now, logic clear);
    if (clear) return COUNT_W'(event_now);
    if (event_now && count != COUNT_MAX) return count + 1'b1;
    return count;
  endfunction

  for (genvar c = 0; c < COUNTERS; c++) begin : g_ce
    wire [COUNT_W-1:0] count = log_ce_count[c*COUNT_W+:COUNT_W];
    wire               hit = ev_counted[c/DEVICES] && device[c/DEVICES] == 4'(c % DEVICES);
    logic [COUNT_W-1:0] expect_q;

    always @(posedge clk) expect_q <= next_count(count, hit, cmd_ce_clear[c]);

    a_ce_step : assert property (@(posedge clk) disable iff (!rst_n) check_q |-> count == expect_q)
    else $error("snd_error_log_chk %m: CE counter %0d is %0d, expected %0d", c, count, expect_q);

    // Registered here rather than read through $past, which the coverage
    // build sampled after the counter update
    logic               hold_q;
    logic [COUNT_W-1:0] held_q;

    always @(posedge clk) begin
      hold_q <= ev_other[c/DEVICES] && !cmd_ce_clear[c];
      held_q <= count;
    end

    a_mode_hold : assert property (@(posedge clk) disable iff (!rst_n) check_q && hold_q |-> count == held_q)
    else $error("snd_error_log_chk %m: CE counter %0d moved on an event of the other mode", c);
  end

  for (genvar s = 0; s < 2; s++) begin : g_ue
    wire [COUNT_W-1:0] count = log_ue_count[s*COUNT_W+:COUNT_W];
    logic [COUNT_W-1:0] expect_q;

    always @(posedge clk) expect_q <= next_count(count, ev_ue[s], cmd_ue_clear[s]);

    a_ue_step : assert property (@(posedge clk) disable iff (!rst_n) check_q |-> count == expect_q)
    else $error("snd_error_log_chk %m: UE counter %0d is %0d, expected %0d", s, count, expect_q);
  end

  // --------------------------------------------------------------------------
  // Record FIFO
  // --------------------------------------------------------------------------

  a_level_bound : assert property (@(posedge clk) disable iff (!rst_n) log_count <= LEVEL_W'(DEPTH))
  else $error("snd_error_log_chk %m: %0d records held", log_count);

  a_head_valid : assert property (@(posedge clk) disable iff (!rst_n) log_head_valid == (log_count != '0))
  else $error("snd_error_log_chk %m: head valid disagrees with %0d records", log_count);

  // Every event is either recorded or counted as lost, and none is lost
  // while the FIFO has room
  int level_expect_q;
  int overflow_expect_q;

  always @(posedge clk) begin
    int room;
    int kept;
    room = DEPTH - int'(log_count) + int'(pop);
    kept = (int'(events) <= room) ? int'(events) : room;
    level_expect_q    <= int'(log_count) - int'(pop) + kept;
    overflow_expect_q <= (cmd_overflow_clear ? 0 : int'(log_overflow)) + int'(events) - kept;
  end

  a_level_step : assert property (@(posedge clk) disable iff (!rst_n) check_q |-> int'(log_count) == level_expect_q)
  else $error("snd_error_log_chk %m: %0d records, expected %0d", log_count, level_expect_q);

  a_overflow_step : assert property (@(posedge clk) disable iff (!rst_n)
      check_q |-> int'(log_overflow) == ((overflow_expect_q > int'(COUNT_MAX)) ? int'(COUNT_MAX) : overflow_expect_q))
  else $error("snd_error_log_chk %m: overflow %0d, expected %0d", log_overflow, overflow_expect_q);

  // --------------------------------------------------------------------------
  // Record mode
  // --------------------------------------------------------------------------

  // The mode bits of the held records, kept in a shadow FIFO by the rules of
  // a_level_step, so the head's X8 is checked for every record
  logic [DEPTH-1:0] mode_q;
  int               mode_rd_q;
  int               mode_level_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mode_rd_q    <= 0;
      mode_level_q <= 0;
    end else begin
      int rd;
      int level;
      rd    = mode_rd_q;
      level = mode_level_q;
      if (cmd_log_pop && level != 0) begin
        rd    = (rd + 1) % DEPTH;
        level = level - 1;
      end
      for (int s = 0; s < 2; s++) begin
        if ((ev_ue[s] || ev_ce[s]) && level < DEPTH) begin
          mode_q[(rd+level)%DEPTH] <= x8[s];
          level = level + 1;
        end
      end
      mode_rd_q    <= rd;
      mode_level_q <= level;
    end
  end

  a_record_mode : assert property (@(posedge clk) disable iff (!rst_n)
      log_head_x8 == (mode_level_q != 0 && mode_q[mode_rd_q]))
  else $error("snd_error_log_chk %m: head X8 %b, expected %b", log_head_x8, mode_level_q != 0 && mode_q[mode_rd_q]);

  a_ptr_gap : assert property (@(posedge clk) disable iff (!rst_n) PTR_W'(log_wr_q - log_rd_q) == PTR_W'(log_level_q))
  else $error("snd_error_log_chk %m: pointers %0d and %0d with %0d records", log_wr_q, log_rd_q, log_level_q);

  a_known : assert property (@(posedge clk) disable iff (!rst_n)
      !$isunknown({irq, log_irq_status, log_count, log_overflow, log_head_valid, log_head_x8, log_ce_count,
                   log_ue_count}))
  else $error("snd_error_log_chk %m: unknown status, level or counter");

endmodule
