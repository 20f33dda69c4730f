// ============================================================================
// snd_seq_context_chk.sv : bound checks of a replay context's turn
// ============================================================================

module snd_seq_context_chk #(
    parameter int TAKEN_W  = 7,
    parameter int YIELD_W  = 7,
    parameter int CTX_ST_W = 2
) (
    input logic                clk,
    input logic                rst_n,
    input logic [ YIELD_W-1:0] cfg_yield_ops,
    input logic                ready_any,
    input logic                ld_valid,
    input logic                fetch_req,
    input logic                fetch_grant,
    input logic                can_fwd,
    input logic                enq_valid,
    input logic                enq_fwd,
    input logic                exec_busy,
    input logic                more,
    input logic                end_grant,
    input logic [CTX_ST_W-1:0] state,
    input logic [ TAKEN_W-1:0] taken,
    input logic                yield,
    input logic                strict
);

  localparam logic [TAKEN_W-1:0] TAKEN_MAX = '1;
  localparam logic [CTX_ST_W-1:0] CTX_WAIT = 2'd1;
  localparam logic [CTX_ST_W-1:0] CTX_RUN = 2'd2;

  // A YIELD_OPS of 0 acts as 1
  wire [YIELD_W:0] limit = (cfg_yield_ops == '0) ? 1 : cfg_yield_ops;
  wire active = (state == CTX_WAIT) || (state == CTX_RUN);
  wire take = fetch_grant || (enq_valid && enq_fwd);

  // --------------------------------------------------------------------------
  // Yield count
  // --------------------------------------------------------------------------

  a_yield_stop : assert property (@(posedge clk) disable iff (!rst_n)
      !ld_valid && ready_any && (taken >= limit) |-> !fetch_req && !can_fwd)
  else $error("snd_seq_context_chk %m: %0d ops taken with YIELD_OPS %0d and a line waiting, but more requested",
              taken, cfg_yield_ops);

  a_yield_take : assert property (@(posedge clk) disable iff (!rst_n)
      !ld_valid && ready_any && (taken >= limit) |-> !take)
  else $error("snd_seq_context_chk %m: op taken past YIELD_OPS %0d with a line waiting", cfg_yield_ops);

  a_yield_set : assert property (@(posedge clk) disable iff (!rst_n)
      !ld_valid && active && ready_any && (taken >= limit) |=> yield)
  else $error("snd_seq_context_chk %m: turn at YIELD_OPS with a line waiting did not yield");

  a_yield_hold : assert property (@(posedge clk) disable iff (!rst_n) yield && !ld_valid |=> yield)
  else $error("snd_seq_context_chk %m: yield flag dropped inside a turn");

  a_yield_no_take : assert property (@(posedge clk) disable iff (!rst_n) yield && !ld_valid |-> !take)
  else $error("snd_seq_context_chk %m: op taken after the turn yielded");

  a_taken_step : assert property (@(posedge clk) disable iff (!rst_n)
      !ld_valid |=> (taken == $past(taken)) || ((taken == $past(taken) + 1'b1) && $past(take)))
  else $error("snd_seq_context_chk %m: taken count stepped by more than the ops taken");

  a_taken_saturates : assert property (@(posedge clk) disable iff (!rst_n)
      !ld_valid && (taken == TAKEN_MAX) |=> taken == TAKEN_MAX)
  else $error("snd_seq_context_chk %m: taken count wrapped");

  a_strict_one : assert property (@(posedge clk) disable iff (!rst_n)
      !ld_valid && strict && (taken != '0) |-> !take)
  else $error("snd_seq_context_chk %m: strict turn took a second op");

  a_known : assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({cfg_yield_ops, taken, yield}))
  else $error("snd_seq_context_chk %m: unknown yield count or flag");

  // --------------------------------------------------------------------------
  // Cover points
  // --------------------------------------------------------------------------

  c_yield_one : cover property (@(posedge clk) disable iff (!rst_n) end_grant && yield && (limit == 1));
  c_yield_zero : cover property (@(posedge clk) disable iff (!rst_n) end_grant && yield && (cfg_yield_ops == '0));
  c_yield_busy : cover property (@(posedge clk) disable iff (!rst_n) yield && exec_busy);
  c_yield_queued : cover property (@(posedge clk) disable iff (!rst_n) end_grant && yield && more);
  c_yield_past_limit : cover property (@(posedge clk) disable iff (!rst_n)
      active && ready_any && (taken > limit) && !yield);

endmodule
