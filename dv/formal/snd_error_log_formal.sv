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
    input logic        err1_valid,
    input logic [32:0] err1_line,
    input logic [ 1:0] err1_status,
    input logic [ 3:0] err1_device,
    input logic        err1_patrol,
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
  localparam logic [1:0] CORRECTED = 2'd1;
  localparam logic [1:0] UNCORRECTABLE = 2'd2;
  localparam logic [COUNT_W-1:0] COUNT_MAX = '1;

  logic [                 1:0] log_irq_status;
  logic [COUNTERS*COUNT_W-1:0] log_ce_count;
  logic [       2*COUNT_W-1:0] log_ue_count;
  logic [         LEVEL_W-1:0] log_count;
  logic [         COUNT_W-1:0] log_overflow;
  logic                        irq;

  // The record fields are not observed, so synthesis of the model drops the
  // record memory
  snd_error_log u_error_log (
      .clk               (clk),
      .rst_n             (rst_n),
      .err0_valid        (err0_valid),
      .err0_line         (err0_line),
      .err0_status       (err0_status),
      .err0_device       (err0_device),
      .err0_patrol       (err0_patrol),
      .err1_valid        (err1_valid),
      .err1_line         (err1_line),
      .err1_status       (err1_status),
      .err1_device       (err1_device),
      .err1_patrol       (err1_patrol),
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

  function automatic logic [COUNT_W-1:0] next_count(logic [COUNT_W-1:0] count, logic event_now, logic clear);
    if (clear) return COUNT_W'(event_now);
    if (event_now && count != COUNT_MAX) return count + 1'b1;
    return count;
  endfunction

  logic [COUNTERS*COUNT_W-1:0] ce_expect;
  logic [       2*COUNT_W-1:0] ue_expect;
  logic [         COUNT_W-1:0] overflow_expect;
  logic [         LEVEL_W-1:0] level_expect;

  always @(*) begin
    int room;
    int kept;
    int lost;
    for (int c = 0; c < COUNTERS; c++) begin
      ce_expect[c*COUNT_W+:COUNT_W] = next_count(log_ce_count[c*COUNT_W+:COUNT_W],
                                                 ev_ce[c/DEVICES] && ((c / DEVICES == 0 ? err0_device : err1_device) ==
                                                                      4'(c % DEVICES)), cmd_ce_clear[c]);
    end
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
  end

  // --------------------------------------------------------------------------
  // Properties
  // --------------------------------------------------------------------------

  f_log_ce_step : assert property (@(posedge clk) !rst_n || !check_q || log_ce_count == ce_expect_q);
  f_log_ue_step : assert property (@(posedge clk) !rst_n || !check_q || log_ue_count == ue_expect_q);
  f_log_overflow_step : assert property (@(posedge clk) !rst_n || !check_q || log_overflow == overflow_expect_q);
  f_log_level_step : assert property (@(posedge clk) !rst_n || !check_q || log_count == level_expect_q);
  f_log_level_bound : assert property (@(posedge clk) !rst_n || log_count <= LEVEL_W'(DEPTH));
  f_log_irq_level : assert property (@(posedge clk) !rst_n || irq == |(log_irq_status & cfg_irq_enable));

endmodule
