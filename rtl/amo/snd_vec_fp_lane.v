// ============================================================================
// snd_vec_fp_lane.v : one 32-bit lane of the vector FP adder
// ============================================================================

module snd_vec_fp_lane (
    clk,
    in_bf16,
    in_old,
    in_operand,
    out_result
);

  localparam LANE_W = 32;
  localparam HALF_W = 16;
  localparam SP_FRAC_W = 23;
  localparam BF_FRAC_W = 7;

  input wire clk;
  input wire in_bf16;
  input wire [LANE_W-1:0] in_old;
  input wire [LANE_W-1:0] in_operand;
  output wire [LANE_W-1:0] out_result;

  // ==========================================================================
  // Operands
  // ==========================================================================

  // A bfloat16 value is a binary32 value with its low 16 bits clear. In
  // bfloat16 mode the binary32 adder takes the upper half, rounding at the
  // bfloat16 LSB, and a narrow adder takes the lower half.
  wire [HALF_W-1:0] lane_low_mask = {HALF_W{~in_bf16}};
  wire [LANE_W-1:0] lane_wide_a = {in_old[LANE_W-1:HALF_W], in_old[HALF_W-1:0] & lane_low_mask};
  wire [LANE_W-1:0] lane_wide_b = {in_operand[LANE_W-1:HALF_W], in_operand[HALF_W-1:0] & lane_low_mask};

  // ==========================================================================
  // Adders
  // ==========================================================================

  wire [LANE_W-1:0] lane_wide_result;
  wire [HALF_W-1:0] lane_narrow_result;

  snd_vec_fp_adder #(
      .FRAC_W       (SP_FRAC_W),
      .NARROW_FRAC_W(BF_FRAC_W)
  ) u_wide (
      .clk       (clk),
      .in_a      (lane_wide_a),
      .in_b      (lane_wide_b),
      .in_narrow (in_bf16),
      .out_result(lane_wide_result)
  );

  snd_vec_fp_adder #(
      .FRAC_W       (BF_FRAC_W),
      .NARROW_FRAC_W(BF_FRAC_W)
  ) u_narrow (
      .clk       (clk),
      .in_a      (in_old[HALF_W-1:0]),
      .in_b      (in_operand[HALF_W-1:0]),
      .in_narrow (1'b0),
      .out_result(lane_narrow_result)
  );

  // ==========================================================================
  // Mode pipeline and result register
  // ==========================================================================

  reg lane_bf16_s1;
  reg lane_bf16_s2;
  reg [LANE_W-1:0] lane_result_s3;

  always @(posedge clk) begin
    lane_bf16_s1 <= in_bf16;
    lane_bf16_s2 <= lane_bf16_s1;
    lane_result_s3 <= {
      lane_wide_result[LANE_W-1:HALF_W], lane_bf16_s2 ? lane_narrow_result : lane_wide_result[HALF_W-1:0]
    };
  end

  assign out_result = lane_result_s3;

endmodule
