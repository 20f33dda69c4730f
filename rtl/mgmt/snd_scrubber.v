// ============================================================================
// snd_scrubber.v : patrol walk issuing scrub requests
// ============================================================================

module snd_scrubber (
    clk,
    rst_n,
    cfg_patrol_enable,
    cfg_patrol_interval,
    cfg_patrol_base,
    cfg_patrol_limit,
    cmd_patrol_restart,
    cmd_passes_clear,
    scrub0_valid,
    scrub0_ready,
    scrub0_line,
    scrub1_valid,
    scrub1_ready,
    scrub1_line,
    scr_pos,
    scr_passes
);

  `include "snd_params.vh"

  input wire clk;
  input wire rst_n;

  // Patrol settings
  input wire cfg_patrol_enable;
  input wire [PATROL_IVL_W-1:0] cfg_patrol_interval;
  input wire [CH_LINE_W-1:0] cfg_patrol_base;
  input wire [CH_LINE_W-1:0] cfg_patrol_limit;
  input wire cmd_patrol_restart;
  input wire cmd_passes_clear;

  // Scrub requests, one pipeline each
  output wire scrub0_valid;
  input wire scrub0_ready;
  output wire [SUB_LINE_W-1:0] scrub0_line;
  output wire scrub1_valid;
  input wire scrub1_ready;
  output wire [SUB_LINE_W-1:0] scrub1_line;

  // Progress
  output wire [CH_LINE_W-1:0] scr_pos;
  output wire [PASSES_W-1:0] scr_passes;

  localparam [PATROL_IVL_W-1:0] TIMER_ONE = 1;
  localparam [PATROL_IVL_W-1:0] TIMER_MAX = {PATROL_IVL_W{1'b1}};
  localparam [PASSES_W-1:0] PASSES_MAX = {PASSES_W{1'b1}};

  // ==========================================================================
  // Interval timer
  // ==========================================================================

  // The timer holds the cycles since the last request was first
  // presented, counting that cycle as 1. It is held at 1 while the walk is
  // off, so the first enabled cycle starts an interval like a presentation.
  reg  [PATROL_IVL_W-1:0] scr_timer_q;
  reg                     scr_req_valid_q;
  reg  [   CH_LINE_W-1:0] scr_req_line_q;

  wire                    scr_taken;
  wire                    scr_slot_free;
  wire                    scr_raise;

  assign scr_taken     = (scrub0_valid && scrub0_ready) || (scrub1_valid && scrub1_ready);
  assign scr_slot_free = !scr_req_valid_q || scr_taken;
  assign scr_raise     = cfg_patrol_enable && (scr_timer_q >= cfg_patrol_interval) && scr_slot_free;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scr_timer_q <= TIMER_ONE;
    end else if (!cfg_patrol_enable || scr_raise) begin
      scr_timer_q <= TIMER_ONE;
    end else if (scr_timer_q != TIMER_MAX) begin
      scr_timer_q <= scr_timer_q + 1'b1;
    end
  end

  // ==========================================================================
  // Walk
  // ==========================================================================

  reg                  scr_restart_q;
  reg  [CH_LINE_W-1:0] scr_walk_q;
  reg  [ PASSES_W-1:0] scr_passes_q;

  // A base or limit written in cycle c is in the registers from c+1, which
  // is when the restart takes the new base.
  wire [CH_LINE_W-1:0] scr_line = scr_restart_q ? cfg_patrol_base : scr_walk_q;
  wire                 scr_wrap = (scr_line >= cfg_patrol_limit);
  wire [CH_LINE_W-1:0] scr_next = scr_wrap ? cfg_patrol_base : scr_line + 1'b1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scr_restart_q <= 1'b0;
    end else begin
      scr_restart_q <= cmd_patrol_restart;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scr_walk_q <= {CH_LINE_W{1'b0}};
    end else if (scr_raise) begin
      scr_walk_q <= scr_next;
    end else if (scr_restart_q) begin
      scr_walk_q <= cfg_patrol_base;
    end
  end

  // Pass count, cleared before the wrap of the same cycle is counted. The
  // clear comes from the register port, so it selects after the increment
  // and reaches only the last multiplexer.
  wire [PASSES_W-1:0] scr_passes_up = (scr_passes_q == PASSES_MAX) ? PASSES_MAX : scr_passes_q + 1'b1;
  wire [PASSES_W-1:0] scr_passes_one = {{(PASSES_W - 1) {1'b0}}, 1'b1};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scr_passes_q <= {PASSES_W{1'b0}};
    end else if (scr_raise && scr_wrap) begin
      scr_passes_q <= cmd_passes_clear ? scr_passes_one : scr_passes_up;
    end else if (cmd_passes_clear) begin
      scr_passes_q <= {PASSES_W{1'b0}};
    end
  end

  // ==========================================================================
  // Request
  // ==========================================================================

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scr_req_valid_q <= 1'b0;
    end else if (scr_raise) begin
      scr_req_valid_q <= 1'b1;
    end else if (scr_taken) begin
      scr_req_valid_q <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (scr_raise) begin
      scr_req_line_q <= scr_line;
    end
  end

  // Bit 0 of the channel line index is addr[6], the pipeline select
  assign scrub0_valid = scr_req_valid_q && !scr_req_line_q[0];
  assign scrub1_valid = scr_req_valid_q && scr_req_line_q[0];
  assign scrub0_line  = scr_req_line_q[CH_LINE_W-1:1];
  assign scrub1_line  = scr_req_line_q[CH_LINE_W-1:1];

  assign scr_pos      = scr_line;
  assign scr_passes   = scr_passes_q;

endmodule
