// ============================================================================
// snd_error_log_formal.sv : formal wrapper of the error log
// ============================================================================

module snd_error_log_formal (
    input logic        clk,
    input logic        rst_n,
    input logic        err0_valid,
    input logic [32:0] err0_line,
    input logic [ 1:0] err0_status,
    input logic [ 3:0] err0_device,
    input logic        err0_patrol,
    input logic        err0_x8,
    input logic        err1_valid,
    input logic [32:0] err1_line,
    input logic [ 1:0] err1_status,
    input logic [ 3:0] err1_device,
    input logic        err1_patrol,
    input logic        err1_x8,
    input logic        cfg_ecc_x8,
    input logic [15:0] cfg_ce_threshold,
    input logic [ 1:0] cfg_irq_enable,
    input logic [ 1:0] cmd_irq_clear,
    input logic [19:0] cmd_ce_clear,
    input logic [ 1:0] cmd_ue_clear,
    input logic        cmd_log_pop,
    input logic        cmd_overflow_clear
);

  localparam int COUNTERS = 20;
  localparam int DEVICES = 10;
  localparam int COUNT_W = 16;
  localparam int DEPTH = 16;
  localparam int LEVEL_W = 5;
  localparam int PTR_W = 4;
  localparam logic [1:0] CORRECTED = 2'd1;
  localparam logic [1:0] UNCORRECTABLE = 2'd2;
  localparam logic [COUNT_W-1:0] COUNT_MAX = '1;

  logic [                 1:0] log_irq_status;
  logic [COUNTERS*COUNT_W-1:0] log_ce_count;
  logic [       2*COUNT_W-1:0] log_ue_count;
  logic [         LEVEL_W-1:0] log_count;
  logic [         COUNT_W-1:0] log_overflow;
  logic                        log_head_x8;
  logic                        irq;

  // Of the record fields only X8 is observed, so synthesis of the model keeps
  // that column of the record memory alone
  snd_error_log u_error_log (
      .clk               (clk),
      .rst_n             (rst_n),
      .err0_valid        (err0_valid),
      .err0_line         (err0_line),
      .err0_status       (err0_status),
      .err0_device       (err0_device),
      .err0_patrol       (err0_patrol),
      .err0_x8           (err0_x8),
      .err1_valid        (err1_valid),
      .err1_line         (err1_line),
      .err1_status       (err1_status),
      .err1_device       (err1_device),
      .err1_patrol       (err1_patrol),
      .err1_x8           (err1_x8),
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
      .log_head_valid    (),
      .log_head_line     (),
      .log_head_device   (),
      .log_head_ue       (),
      .log_head_patrol   (),
      .log_head_x8       (log_head_x8),
      .irq               (irq)
  );

  // --------------------------------------------------------------------------
  // Start in reset
  // --------------------------------------------------------------------------

  logic first_q = 1'b1;

  always @(posedge clk) first_q <= 1'b0;

  always @(*) begin
    if (first_q) assume (!rst_n);
  end

  // --------------------------------------------------------------------------
  // Next values, predicted from this cycle's events and clears
  // --------------------------------------------------------------------------

  wire [1:0] ev_ce = {err1_valid && err1_status == CORRECTED, err0_valid && err0_status == CORRECTED};
  wire [1:0] ev_ue = {err1_valid && err1_status == UNCORRECTABLE, err0_valid && err0_status == UNCORRECTABLE};
  wire [1:0] events = 2'(ev_ce[0] || ev_ue[0]) + 2'(ev_ce[1] || ev_ue[1]);
  wire       pop = cmd_log_pop && (log_count != '0);

  // Corrected events of the mode held in their cycle, and of the other mode
  wire [1:0] x8 = {err1_x8, err0_x8};
  wire [1:0] ev_counted = ev_ce & ~(x8 ^ {2{cfg_ecc_x8}});
  wire [1:0] ev_other = ev_ce & (x8 ^ {2{cfg_ecc_x8}});

  function automatic logic [COUNT_W-1:0] next_count(logic [COUNT_W-1:0] count, logic event_now, logic clear);
    if (clear) return COUNT_W'(event_now);
    if (event_now && count != COUNT_MAX) return count + 1'b1;
    return count;
  endfunction

  logic [COUNTERS*COUNT_W-1:0] ce_expect;
  logic [       2*COUNT_W-1:0] ue_expect;
  logic [         COUNT_W-1:0] overflow_expect;
  logic [         LEVEL_W-1:0] level_expect;
  logic [COUNTERS*COUNT_W-1:0] ce_hold;
  logic [                 1:0] irq_expect;
  logic                        reach;

  always @(*) begin
    int room;
    int kept;
    int lost;
    reach = 1'b0;
    for (int c = 0; c < COUNTERS; c++) begin
      logic hit;
      hit = ev_counted[c/DEVICES] && ((c / DEVICES == 0 ? err0_device : err1_device) == 4'(c % DEVICES));
      ce_expect[c*COUNT_W+:COUNT_W] = next_count(log_ce_count[c*COUNT_W+:COUNT_W], hit, cmd_ce_clear[c]);
      ce_hold[c*COUNT_W+:COUNT_W] = {COUNT_W{ev_other[c/DEVICES] && !cmd_ce_clear[c]}};
      reach = reach || (hit && ce_expect[c*COUNT_W+:COUNT_W] >= cfg_ce_threshold);
    end
    irq_expect = (log_irq_status & ~cmd_irq_clear) | {|ev_ue, reach};
    for (int s = 0; s < 2; s++) begin
      ue_expect[s*COUNT_W+:COUNT_W] = next_count(log_ue_count[s*COUNT_W+:COUNT_W], ev_ue[s], cmd_ue_clear[s]);
    end
    room = DEPTH - int'(log_count) + int'(pop);
    kept = (int'(events) <= room) ? int'(events) : room;
    lost = int'(events) - kept;
    level_expect = LEVEL_W'(int'(log_count) - int'(pop) + kept);
    overflow_expect = cmd_overflow_clear ? COUNT_W'(lost) :
        (int'(log_overflow) + lost > int'(COUNT_MAX)) ? COUNT_MAX : COUNT_W'(int'(log_overflow) + lost);
  end

  logic                        check_q;
  logic [COUNTERS*COUNT_W-1:0] ce_expect_q;
  logic [       2*COUNT_W-1:0] ue_expect_q;
  logic [         COUNT_W-1:0] overflow_expect_q;
  logic [         LEVEL_W-1:0] level_expect_q;
  logic [COUNTERS*COUNT_W-1:0] ce_hold_q;
  logic [COUNTERS*COUNT_W-1:0] ce_prev_q;
  logic [                 1:0] irq_expect_q;
  logic                        other_quiet_q;
  logic                        arrive_empty_q;
  logic                        arrive_x8_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_q <= 1'b0;
    end else begin
      check_q <= 1'b1;
    end
  end

  always @(posedge clk) begin
    ce_expect_q       <= ce_expect;
    ue_expect_q       <= ue_expect;
    overflow_expect_q <= overflow_expect;
    level_expect_q    <= level_expect;
    ce_hold_q         <= ce_hold;
    ce_prev_q         <= log_ce_count;
    irq_expect_q      <= irq_expect;
    other_quiet_q     <= |ev_other && !(|ev_counted) && (!log_irq_status[0] || cmd_irq_clear[0]);
    arrive_empty_q    <= (events != 2'd0) && (log_count == LEVEL_W'(pop));
    arrive_x8_q       <= (ev_ce[0] || ev_ue[0]) ? err0_x8 : err1_x8;
  end

  // Distance of the write pointer from the read pointer, inside the log. It
  // makes the record property inductive.
  wire [PTR_W-1:0] ptr_gap = u_error_log.log_wr_q - u_error_log.log_rd_q;

  // --------------------------------------------------------------------------
  // Properties
  // --------------------------------------------------------------------------

  f_log_ce_step : assert property (@(posedge clk) !rst_n || !check_q || log_ce_count == ce_expect_q);
  f_log_ue_step : assert property (@(posedge clk) !rst_n || !check_q || log_ue_count == ue_expect_q);
  f_log_overflow_step : assert property (@(posedge clk) !rst_n || !check_q || log_overflow == overflow_expect_q);
  f_log_level_step : assert property (@(posedge clk) !rst_n || !check_q || log_count == level_expect_q);
  f_log_level_bound : assert property (@(posedge clk) !rst_n || log_count <= LEVEL_W'(DEPTH));
  f_log_irq_level : assert property (@(posedge clk) !rst_n || irq == |(log_irq_status & cfg_irq_enable));
  f_log_irq_step : assert property (@(posedge clk) !rst_n || !check_q || log_irq_status == irq_expect_q);
  f_log_mode_hold : assert property (@(posedge clk) !rst_n || !check_q || ((log_ce_count ^ ce_prev_q) & ce_hold_q) == '0);
  f_log_mode_no_cause : assert property (@(posedge clk) !rst_n || !check_q || !other_quiet_q || !log_irq_status[0]);
  f_log_record_mode : assert property (@(posedge clk) !rst_n || !check_q || !arrive_empty_q || log_head_x8 == arrive_x8_q);
  f_log_ptr_gap : assert property (@(posedge clk) !rst_n || ptr_gap == u_error_log.log_level_q[PTR_W-1:0]);

endmodule
