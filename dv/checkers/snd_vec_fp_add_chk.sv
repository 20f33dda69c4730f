// ============================================================================
// snd_vec_fp_add_chk.sv : latency checks bound into the vector FP adder
// ============================================================================

module snd_vec_fp_add_chk #(
    parameter META_W = 2
) (
    input wire              clk,
    input wire              rst_n,
    input wire              in_valid,
    input wire              in_bf16,
    input wire [     511:0] in_line,
    input wire [     511:0] in_operand,
    input wire [META_W-1:0] in_meta,
    input wire              out_valid,
    input wire [     511:0] out_line,
    input wire [META_W-1:0] out_meta
);

  localparam LATENCY = 3;

  // ==========================================================================
  // Input history
  // ==========================================================================

  // Counts edges out of reset, so that no check looks back into reset
  logic [        1:0] chk_settled_q;
  logic [LATENCY-1:0] chk_known_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_settled_q <= 2'd0;
    end else if (chk_settled_q != 2'd3) begin
      chk_settled_q <= chk_settled_q + 2'd1;
    end
  end

  always @(posedge clk) begin
    chk_known_q <= {chk_known_q[LATENCY-2:0], !$isunknown({in_bf16, in_line, in_operand})};
  end

  wire chk_out = (chk_settled_q == 2'd3) && out_valid;

  // ==========================================================================
  // Latency and meta
  // ==========================================================================

  a_fixed_latency :
  assert property (@(posedge clk) disable iff (!rst_n) chk_settled_q == 2'd3 |-> out_valid == $past(in_valid, LATENCY))
  else $error("vector FP adder line not exactly %0d cycles after its op", LATENCY);

  a_meta_carried :
  assert property (@(posedge clk) disable iff (!rst_n) chk_out |-> out_meta == $past(in_meta, LATENCY))
  else $error("vector FP adder meta changed in flight");

  // From the second edge in reset, so that a reset held from time zero
  // without a falling edge is not flagged
  a_quiet_in_reset :
  assert property (@(posedge clk) !rst_n && $past(!rst_n) |-> !out_valid)
  else $error("vector FP adder output valid in reset");

  a_valid_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(out_valid))
  else $error("vector FP adder out_valid unknown");

  // ==========================================================================
  // Line form
  // ==========================================================================

  a_line_known :
  assert property (@(posedge clk) disable iff (!rst_n) chk_out && chk_known_q[LATENCY-1] |-> !$isunknown(out_line))
  else $error("vector FP adder line unknown for known operands");

  a_meta_known :
  assert property (@(posedge clk) disable iff (!rst_n) chk_out |-> !$isunknown(out_meta))
  else $error("vector FP adder meta unknown while valid");

  // ==========================================================================
  // Coverage
  // ==========================================================================

  c_back_to_back :
  cover property (@(posedge clk) disable iff (!rst_n) in_valid ##1 in_valid ##1 in_valid);

  c_mode_change :
  cover property (@(posedge clk) disable iff (!rst_n) in_valid && in_bf16 ##1 in_valid && !in_bf16);

endmodule
