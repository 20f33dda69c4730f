// ============================================================================
// snd_fp_add_chk.sv : fixed-latency checks bound into the FP adder
// ============================================================================

module snd_fp_add_chk #(
    parameter META_W = 16
) (
    input wire              clk,
    input wire              rst_n,
    input wire              in_valid,
    input wire              in_double,
    input wire [      63:0] in_a,
    input wire [      63:0] in_b,
    input wire [META_W-1:0] in_meta,
    input wire              out_valid,
    input wire [      63:0] out_result,
    input wire [META_W-1:0] out_meta
);

  localparam LATENCY = 3;
  localparam [63:0] DP_QNAN = 64'h7ff8_0000_0000_0000;
  localparam [31:0] SP_QNAN = 32'h7fc0_0000;

  // ==========================================================================
  // Operand history
  // ==========================================================================

  // Counts edges out of reset, so that no check looks back into reset
  logic [        1:0] chk_settled_q;
  logic [LATENCY-1:0] chk_double_q;
  logic [LATENCY-1:0] chk_known_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_settled_q <= 2'd0;
    end else if (chk_settled_q != 2'd3) begin
      chk_settled_q <= chk_settled_q + 2'd1;
    end
  end

  always @(posedge clk) begin
    chk_double_q <= {chk_double_q[LATENCY-2:0], in_double};
    chk_known_q  <= {chk_known_q[LATENCY-2:0], !$isunknown({in_double, in_a, in_b})};
  end

  wire chk_out = (chk_settled_q == 2'd3) && out_valid;
  wire chk_out_double = chk_out && chk_double_q[LATENCY-1];
  wire chk_out_single = chk_out && !chk_double_q[LATENCY-1];
  wire chk_nan_dp = (&out_result[62:52]) && (|out_result[51:0]);
  wire chk_nan_sp = (&out_result[30:23]) && (|out_result[22:0]);

  // ==========================================================================
  // Latency and meta
  // ==========================================================================

  a_fixed_latency :
  assert property (@(posedge clk) disable iff (!rst_n) chk_settled_q == 2'd3 |-> out_valid == $past(in_valid, LATENCY))
  else $error("FP adder result not exactly %0d cycles after its op", LATENCY);

  a_meta_carried :
  assert property (@(posedge clk) disable iff (!rst_n) chk_out |-> out_meta == $past(in_meta, LATENCY))
  else $error("FP adder meta changed in flight");

  // From the second edge in reset, so that a reset held from time zero
  // without a falling edge is not flagged
  a_quiet_in_reset :
  assert property (@(posedge clk) !rst_n && $past(!rst_n) |-> !out_valid)
  else $error("FP adder output valid in reset");

  a_valid_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(out_valid))
  else $error("FP adder out_valid unknown");

  // ==========================================================================
  // Result form
  // ==========================================================================

  a_result_known :
  assert property (@(posedge clk) disable iff (!rst_n) chk_out && chk_known_q[LATENCY-1] |-> !$isunknown(out_result))
  else $error("FP adder result unknown for known operands");

  a_single_upper_zero :
  assert property (@(posedge clk) disable iff (!rst_n) chk_out_single |-> out_result[63:32] == 32'd0)
  else $error("FP32 result has upper bits set");

  a_canonical_nan_dp :
  assert property (@(posedge clk) disable iff (!rst_n) chk_out_double && chk_nan_dp |-> out_result == DP_QNAN)
  else $error("FP64 NaN result is not the canonical NaN");

  a_canonical_nan_sp :
  assert property (@(posedge clk) disable iff (!rst_n) chk_out_single && chk_nan_sp |-> out_result[31:0] == SP_QNAN)
  else $error("FP32 NaN result is not the canonical NaN");

  // ==========================================================================
  // Coverage
  // ==========================================================================

  c_back_to_back :
  cover property (@(posedge clk) disable iff (!rst_n) in_valid ##1 in_valid ##1 in_valid);

  c_forwarded :
  cover property (@(posedge clk) disable iff (!rst_n) out_valid && in_valid && in_a == out_result);

endmodule

bind snd_fp_add snd_fp_add_chk #(
    .META_W(META_W)
) u_fp_add_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .in_valid  (in_valid),
    .in_double (in_double),
    .in_a      (in_a),
    .in_b      (in_b),
    .in_meta   (in_meta),
    .out_valid (out_valid),
    .out_result(out_result),
    .out_meta  (out_meta)
);
