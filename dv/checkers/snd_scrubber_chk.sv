// ============================================================================
// snd_scrubber_chk.sv : bound checks of the patrol scrubber
// ============================================================================

module snd_scrubber_chk #(
    parameter int LINE_W   = 34,
    parameter int IVL_W    = 24,
    parameter int PASSES_W = 32
) (
    input logic                clk,
    input logic                rst_n,
    input logic                cfg_patrol_enable,
    input logic [   IVL_W-1:0] cfg_patrol_interval,
    input logic [  LINE_W-1:0] cfg_patrol_base,
    input logic [  LINE_W-1:0] cfg_patrol_limit,
    input logic                cmd_patrol_restart,
    input logic                cmd_passes_clear,
    input logic                scrub0_valid,
    input logic                scrub0_ready,
    input logic [  LINE_W-2:0] scrub0_line,
    input logic                scrub1_valid,
    input logic                scrub1_ready,
    input logic [  LINE_W-2:0] scrub1_line,
    input logic [  LINE_W-1:0] scr_pos,
    input logic [PASSES_W-1:0] scr_passes
);

  wire taken0 = scrub0_valid && scrub0_ready;
  wire taken1 = scrub1_valid && scrub1_ready;

  // --------------------------------------------------------------------------
  // Handshakes
  // --------------------------------------------------------------------------

  a_one_at_a_time : assert property (@(posedge clk) disable iff (!rst_n) !(scrub0_valid && scrub1_valid))
  else $error("snd_scrubber_chk %m: requests to both pipelines at once");

  a_hold0 : assert property (@(posedge clk) disable iff (!rst_n)
      scrub0_valid && !scrub0_ready |=> scrub0_valid && $stable(scrub0_line))
  else $error("snd_scrubber_chk %m: pipeline 0 request dropped or changed before it was taken");

  a_hold1 : assert property (@(posedge clk) disable iff (!rst_n)
      scrub1_valid && !scrub1_ready |=> scrub1_valid && $stable(scrub1_line))
  else $error("snd_scrubber_chk %m: pipeline 1 request dropped or changed before it was taken");

  a_known : assert property (@(posedge clk) disable iff (!rst_n)
      !$isunknown({scrub0_valid, scrub1_valid, scr_pos, scr_passes}) &&
      (!scrub0_valid || !$isunknown(scrub0_line)) && (!scrub1_valid || !$isunknown(scrub1_line)))
  else $error("snd_scrubber_chk %m: unknown request, line or progress");

  // Checked with the clock alone, since the reset is what is under test
  a_quiet_in_reset : assert property (@(posedge clk) !rst_n |-> !scrub0_valid && !scrub1_valid)
  else $error("snd_scrubber_chk %m: scrub request in reset");

  // --------------------------------------------------------------------------
  // Pass count
  // --------------------------------------------------------------------------

  // The count moves by at most one a cycle, and a clear leaves at most one
  logic                check_q;
  logic [PASSES_W-1:0] passes_low_q;
  logic [PASSES_W-1:0] passes_high_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) check_q <= 1'b0;
    else check_q <= 1'b1;
  end

  always @(posedge clk) begin
    passes_low_q  <= cmd_passes_clear ? '0 : scr_passes;
    passes_high_q <= cmd_passes_clear ? PASSES_W'(1) : (scr_passes == '1) ? scr_passes : scr_passes + 1'b1;
  end

  a_passes_step : assert property (@(posedge clk) disable iff (!rst_n)
      check_q |-> scr_passes >= passes_low_q && scr_passes <= passes_high_q)
  else $error("snd_scrubber_chk %m: pass count %0d outside %0d to %0d", scr_passes, passes_low_q, passes_high_q);

  // --------------------------------------------------------------------------
  // Walk order and spacing
  // --------------------------------------------------------------------------

  // A new request starts where valid rises or follows a handshake at once.
  // Its line is the previous line plus one, or the base after a wrap or a
  // restart, and it comes no sooner than the smallest interval in force
  // since the previous one.
  logic              valid_q;
  logic              taken_q;
  logic              seen_q;
  logic [LINE_W-1:0] last_line_q;
  longint            last_start_q;
  longint            cycle_q;
  longint            min_ivl_q;
  logic              enabled_q;
  logic [LINE_W-1:0] base_q;

  wire               valid_now = scrub0_valid || scrub1_valid;
  wire [LINE_W-1:0]  line_now = scrub1_valid ? {scrub1_line, 1'b1} : {scrub0_line, 1'b0};
  wire               start_now = valid_now && (!valid_q || taken_q);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q      <= 1'b0;
      taken_q      <= 1'b0;
      seen_q       <= 1'b0;
      cycle_q      <= 0;
      last_start_q <= 0;
      min_ivl_q    <= 0;
      enabled_q    <= 1'b0;
    end else begin
      cycle_q   <= cycle_q + 1;
      valid_q   <= valid_now;
      taken_q   <= taken0 || taken1;
      enabled_q <= cfg_patrol_enable;
      base_q    <= cfg_patrol_base;
      if (start_now) begin
        if (!enabled_q) $error("snd_scrubber_chk %m: request raised while the walk was off");
        if (seen_q && line_now != last_line_q + 1'b1 && line_now != base_q) begin
          $error("snd_scrubber_chk %m: line %h follows %h, base %h", line_now, last_line_q, base_q);
        end
        if (seen_q && cycle_q - last_start_q < ((min_ivl_q > 1) ? min_ivl_q : 1)) begin
          $error("snd_scrubber_chk %m: requests %0d cycles apart, interval %0d", cycle_q - last_start_q, min_ivl_q);
        end
        seen_q       <= 1'b1;
        last_line_q  <= line_now;
        last_start_q <= cycle_q;
        min_ivl_q    <= longint'(cfg_patrol_interval);
      end else if (longint'(cfg_patrol_interval) < min_ivl_q) begin
        min_ivl_q <= longint'(cfg_patrol_interval);
      end
      if (!cfg_patrol_enable) begin
        min_ivl_q <= 0;
      end
    end
  end

endmodule
