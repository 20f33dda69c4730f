// ============================================================================
// snd_vec_fp_add_cov.sv : lane cover points of the vector FP adder
// ============================================================================

module snd_vec_fp_add_cov (
    input logic         clk,
    input logic         rst_n,
    input logic         in_valid,
    input logic         in_bf16,
    input logic [511:0] in_line,
    input logic [511:0] in_operand
);

  localparam LINE_W = 512;

  // Exact sums in units of the least subnormal, 2^-149 for binary32 and
  // 2^-133 for bfloat16. The largest is below 2^278 in both formats.
  localparam SUM_W = 280;

  // ==========================================================================
  // Lane classes
  // ==========================================================================

  localparam QUIET_NAN = 0;
  localparam SIGNAL_NAN = 1;
  localparam NEGATIVE_NAN = 2;
  localparam INF_CANCEL = 3;
  localparam SUBNORMAL_IN = 4;
  localparam SUBNORMAL_OUT = 5;
  localparam SUBNORMAL_CARRY = 6;
  localparam OVERFLOW = 7;
  localparam TIE_EVEN = 8;
  localparam TIE_ODD = 9;
  localparam CLASS_W = 10;

  function automatic logic [SUM_W-1:0] magnitude(input int frac_w, input logic [7:0] exp, input logic [22:0] frac);
    logic [SUM_W-1:0] value;
    value = SUM_W'(frac);
    if (exp != 8'd0) value = (value | (SUM_W'(1) << frac_w)) << (exp - 8'd1);
    return value;
  endfunction

  function automatic logic [CLASS_W-1:0] lane_class(input logic bf16, input logic [31:0] a, input logic [31:0] b);
    logic [CLASS_W-1:0] found;
    int               frac_w;
    logic             sign_a;
    logic             sign_b;
    logic [      7:0] exp_a;
    logic [      7:0] exp_b;
    logic [     22:0] frac_a;
    logic [     22:0] frac_b;
    logic [SUM_W-1:0] units_a;
    logic [SUM_W-1:0] units_b;
    logic [SUM_W-1:0] sum;
    logic [SUM_W-1:0] below_half;
    logic [SUM_W-1:0] overflow_at;
    int               top;
    int               shift;

    found  = '0;
    frac_w = bf16 ? 7 : 23;
    sign_a = bf16 ? a[15] : a[31];
    sign_b = bf16 ? b[15] : b[31];
    exp_a  = bf16 ? a[14:7] : a[30:23];
    exp_b  = bf16 ? b[14:7] : b[30:23];
    frac_a = bf16 ? 23'(a[6:0]) : a[22:0];
    frac_b = bf16 ? 23'(b[6:0]) : b[22:0];

    // NaN operands and infinities
    for (int side = 0; side < 2; side++) begin
      logic [7:0] exp;
      logic [22:0] frac;
      exp  = side ? exp_b : exp_a;
      frac = side ? frac_b : frac_a;
      if (exp == 8'hff && frac != 23'd0) begin
        found[frac[frac_w-1] ? QUIET_NAN : SIGNAL_NAN] = 1'b1;
        if (side ? sign_b : sign_a) found[NEGATIVE_NAN] = 1'b1;
      end
      if (exp == 8'd0 && frac != 23'd0) found[SUBNORMAL_IN] = 1'b1;
    end
    if (exp_a == 8'hff && exp_b == 8'hff && frac_a == 23'd0 && frac_b == 23'd0 && sign_a != sign_b) begin
      found[INF_CANCEL] = 1'b1;
    end
    if (exp_a == 8'hff || exp_b == 8'hff) return found;

    // Exact magnitude of the sum
    units_a = magnitude(frac_w, exp_a, frac_a);
    units_b = magnitude(frac_w, exp_b, frac_b);
    if (sign_a == sign_b) sum = units_a + units_b;
    else if (units_a > units_b) sum = units_a - units_b;
    else sum = units_b - units_a;

    top = -1;
    for (int bit_index = 0; bit_index < SUM_W; bit_index++) if (sum[bit_index]) top = bit_index;

    if (top >= 0 && sum < (SUM_W'(1) << frac_w)) found[SUBNORMAL_OUT] = 1'b1;
    if (exp_a == 8'd0 && exp_b == 8'd0 && frac_a != 23'd0 && frac_b != 23'd0 && sum >= (SUM_W'(1) << frac_w)) begin
      found[SUBNORMAL_CARRY] = 1'b1;
    end

    // Largest finite value plus half an ulp, which rounds to infinity
    overflow_at = (SUM_W'(1) << (frac_w + 254)) - (SUM_W'(1) << 252);
    if (sum >= overflow_at) found[OVERFLOW] = 1'b1;

    // Exactly half an ulp below the rounding point
    shift = top + 1 - (frac_w + 1);
    if (shift > 0) begin
      below_half = (SUM_W'(1) << (shift - 1)) - SUM_W'(1);
      if (sum[shift-1] && (sum & below_half) == '0) found[sum[shift] ? TIE_ODD : TIE_EVEN] = 1'b1;
    end
    return found;
  endfunction

  logic [CLASS_W-1:0] op_class;

  always_comb begin
    op_class = '0;
    if (in_bf16) begin
      for (int lane = 0; lane < LINE_W / 16; lane++) begin
        op_class |= lane_class(1'b1, 32'(in_line[lane*16+:16]), 32'(in_operand[lane*16+:16]));
      end
    end else begin
      for (int lane = 0; lane < LINE_W / 32; lane++) begin
        op_class |= lane_class(1'b0, in_line[lane*32+:32], in_operand[lane*32+:32]);
      end
    end
  end

  // ==========================================================================
  // Cover points
  // ==========================================================================

  wire op_f32 = rst_n && in_valid && !in_bf16;
  wire op_bf16 = rst_n && in_valid && in_bf16;

  c_vfp_f32_qnan : cover property (@(posedge clk) op_f32 && op_class[QUIET_NAN]);
  c_vfp_f32_snan : cover property (@(posedge clk) op_f32 && op_class[SIGNAL_NAN]);
  c_vfp_f32_neg_nan : cover property (@(posedge clk) op_f32 && op_class[NEGATIVE_NAN]);
  c_vfp_f32_inf_cancel : cover property (@(posedge clk) op_f32 && op_class[INF_CANCEL]);
  c_vfp_f32_sub_out : cover property (@(posedge clk) op_f32 && op_class[SUBNORMAL_OUT]);
  c_vfp_f32_overflow : cover property (@(posedge clk) op_f32 && op_class[OVERFLOW]);
  c_vfp_f32_tie_even : cover property (@(posedge clk) op_f32 && op_class[TIE_EVEN]);
  c_vfp_f32_tie_odd : cover property (@(posedge clk) op_f32 && op_class[TIE_ODD]);

  c_vfp_bf16_qnan : cover property (@(posedge clk) op_bf16 && op_class[QUIET_NAN]);
  c_vfp_bf16_snan : cover property (@(posedge clk) op_bf16 && op_class[SIGNAL_NAN]);
  c_vfp_bf16_neg_nan : cover property (@(posedge clk) op_bf16 && op_class[NEGATIVE_NAN]);
  c_vfp_bf16_inf_cancel : cover property (@(posedge clk) op_bf16 && op_class[INF_CANCEL]);
  c_vfp_bf16_sub_in : cover property (@(posedge clk) op_bf16 && op_class[SUBNORMAL_IN]);
  c_vfp_bf16_sub_out : cover property (@(posedge clk) op_bf16 && op_class[SUBNORMAL_OUT]);
  c_vfp_bf16_sub_carry : cover property (@(posedge clk) op_bf16 && op_class[SUBNORMAL_CARRY]);
  c_vfp_bf16_overflow : cover property (@(posedge clk) op_bf16 && op_class[OVERFLOW]);
  c_vfp_bf16_tie_even : cover property (@(posedge clk) op_bf16 && op_class[TIE_EVEN]);
  c_vfp_bf16_tie_odd : cover property (@(posedge clk) op_bf16 && op_class[TIE_ODD]);

  // Ops back to back, and the format changed between two of them
  logic prev_valid;
  logic prev_bf16;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prev_valid <= 1'b0;
      prev_bf16  <= 1'b0;
    end else begin
      prev_valid <= in_valid;
      prev_bf16  <= in_bf16;
    end
  end

  c_vfp_back_to_back : cover property (@(posedge clk) rst_n && in_valid ##1 in_valid ##1 in_valid);
  c_vfp_format_switch : cover property (@(posedge clk) rst_n && in_valid && prev_valid && in_bf16 != prev_bf16);

endmodule
