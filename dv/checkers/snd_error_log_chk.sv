// ============================================================================
// snd_error_log_chk.sv : bound checks of the error log
// ============================================================================

module snd_error_log_chk #(
    parameter int COUNTERS = 20,
    parameter int COUNT_W  = 16,
    parameter int DEPTH    = 16,
    parameter int LEVEL_W  = 5
) (
    input logic                        clk,
    input logic                        rst_n,
    input logic                        err0_valid,
    input logic [                 1:0] err0_status,
    input logic [                 3:0] err0_device,
    input logic                        err1_valid,
    input logic [                 1:0] err1_status,
    input logic [                 3:0] err1_device,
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
    input logic                        irq
);

  localparam logic [1:0] CORRECTED = 2'd1;
  localparam logic [1:0] UNCORRECTABLE = 2'd2;
  localparam int DEVICES = COUNTERS / 2;
  localparam logic [COUNT_W-1:0] COUNT_MAX = '1;

  wire [1:0] valid = {err1_valid, err0_valid};
  wire [1:0] status[2];
  wire [3:0] device[2];
  assign status[0] = err0_status;
  assign status[1] = err1_status;
  assign device[0] = err0_device;
  assign device[1] = err1_device;

  wire [1:0] ev_ue = {valid[1] && status[1] == UNCORRECTABLE, valid[0] && status[0] == UNCORRECTABLE};
  wire [1:0] ev_ce = {valid[1] && status[1] == CORRECTED, valid[0] && status[0] == CORRECTED};
  wire [1:0] events = 2'(ev_ue[0] || ev_ce[0]) + 2'(ev_ue[1] || ev_ce[1]);
  wire pop = cmd_log_pop && log_count != '0;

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
    status_max_q <= (log_irq_status & ~cmd_irq_clear) | {|ev_ue, |ev_ce};
    status_min_q <= (log_irq_status & ~cmd_irq_clear) | {|ev_ue, 1'b0};
  end

  a_status_step : assert property (@(posedge clk) disable iff (!rst_n)
      check_q |-> (log_irq_status & ~status_max_q) == '0 && (status_min_q & ~log_irq_status) == '0)
  else $error("snd_error_log_chk %m: status %b outside %b to %b", log_irq_status, status_min_q, status_max_q);

  a_quiet_in_reset : assert property (@(posedge clk) !rst_n |-> !irq)
  else $error("snd_error_log_chk %m: irq high in reset");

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
    wire               hit = ev_ce[c/DEVICES] && device[c/DEVICES] == 4'(c % DEVICES);
    logic [COUNT_W-1:0] expect_q;

    always @(posedge clk) expect_q <= next_count(count, hit, cmd_ce_clear[c]);

    a_ce_step : assert property (@(posedge clk) disable iff (!rst_n) check_q |-> count == expect_q)
    else $error("snd_error_log_chk %m: CE counter %0d is %0d, expected %0d", c, count, expect_q);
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

  a_known : assert property (@(posedge clk) disable iff (!rst_n)
      !$isunknown({irq, log_irq_status, log_count, log_overflow, log_head_valid, log_ce_count, log_ue_count}))
  else $error("snd_error_log_chk %m: unknown status, level or counter");

endmodule
