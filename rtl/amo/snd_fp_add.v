// ============================================================================
// snd_fp_add.v : three-stage FP32 and FP64 adder
// ============================================================================

module snd_fp_add #(
    parameter META_W = 16
) (
    input  wire              clk,
    input  wire              rst_n,
    input  wire              in_valid,
    input  wire              in_double,
    input  wire [      63:0] in_a,
    input  wire [      63:0] in_b,
    input  wire [META_W-1:0] in_meta,
    output wire              out_valid,
    output wire [      63:0] out_result,
    output wire [META_W-1:0] out_meta
);

  // Both formats share one datapath. A single operand keeps its own biased
  // exponent and has its significand placed at the top of the double field,
  // so only the rounding position and the overflow limit differ.
  localparam EXP_W = 11;
  localparam FRAC_W = 52;
  localparam SIG_W = FRAC_W + 1;
  localparam EXT_W = SIG_W + 3;  // guard, round and sticky
  localparam SUM_W = EXT_W + 1;  // carry out
  localparam SHIFT_W = 6;
  localparam SP_EXP_W = 8;
  localparam SP_FRAC_W = 23;
  localparam SP_PAD_W = FRAC_W - SP_FRAC_W;
  localparam SP_LSB = SP_PAD_W + 4;  // single LSB in the normalized sum
  localparam LZC_LEAVES = 64;
  localparam LZC_LEVELS = 6;

  localparam [EXP_W-1:0] DP_EXP_MAX = {EXP_W{1'b1}};
  localparam [SP_EXP_W-1:0] SP_EXP_MAX = {SP_EXP_W{1'b1}};
  localparam [63:0] DP_QNAN = 64'h7ff8_0000_0000_0000;
  localparam [31:0] SP_QNAN = 32'h7fc0_0000;

  // ==========================================================================
  // Stage 1: unpack, order by magnitude, align the smaller operand
  // ==========================================================================

  wire               fpa_a_sign = in_double ? in_a[63] : in_a[31];
  wire [  EXP_W-1:0] fpa_a_exp = in_double ? in_a[62:52] : {{(EXP_W - SP_EXP_W) {1'b0}}, in_a[30:23]};
  wire [ FRAC_W-1:0] fpa_a_frac = in_double ? in_a[51:0] : {in_a[22:0], {SP_PAD_W{1'b0}}};
  wire               fpa_a_exp_ones = in_double ? (&in_a[62:52]) : (&in_a[30:23]);

  wire               fpa_b_sign = in_double ? in_b[63] : in_b[31];
  wire [  EXP_W-1:0] fpa_b_exp = in_double ? in_b[62:52] : {{(EXP_W - SP_EXP_W) {1'b0}}, in_b[30:23]};
  wire [ FRAC_W-1:0] fpa_b_frac = in_double ? in_b[51:0] : {in_b[22:0], {SP_PAD_W{1'b0}}};
  wire               fpa_b_exp_ones = in_double ? (&in_b[62:52]) : (&in_b[30:23]);

  // Subnormals take exponent 1 and no hidden bit
  wire               fpa_a_exp_zero = (fpa_a_exp == {EXP_W{1'b0}});
  wire               fpa_b_exp_zero = (fpa_b_exp == {EXP_W{1'b0}});
  wire [  EXP_W-1:0] fpa_a_exp_eff = {fpa_a_exp[EXP_W-1:1], fpa_a_exp[0] | fpa_a_exp_zero};
  wire [  EXP_W-1:0] fpa_b_exp_eff = {fpa_b_exp[EXP_W-1:1], fpa_b_exp[0] | fpa_b_exp_zero};
  wire [  SIG_W-1:0] fpa_a_sig = {~fpa_a_exp_zero, fpa_a_frac};
  wire [  SIG_W-1:0] fpa_b_sig = {~fpa_b_exp_zero, fpa_b_frac};

  // Special operands
  wire               fpa_a_frac_zero = (fpa_a_frac == {FRAC_W{1'b0}});
  wire               fpa_b_frac_zero = (fpa_b_frac == {FRAC_W{1'b0}});
  wire               fpa_a_nan = fpa_a_exp_ones & ~fpa_a_frac_zero;
  wire               fpa_b_nan = fpa_b_exp_ones & ~fpa_b_frac_zero;
  wire               fpa_a_inf = fpa_a_exp_ones & fpa_a_frac_zero;
  wire               fpa_b_inf = fpa_b_exp_ones & fpa_b_frac_zero;
  wire               fpa_nan = fpa_a_nan | fpa_b_nan | (fpa_a_inf & fpa_b_inf & (fpa_a_sign ^ fpa_b_sign));
  wire               fpa_inf = (fpa_a_inf | fpa_b_inf) & ~fpa_nan;
  wire               fpa_inf_sign = fpa_a_inf ? fpa_a_sign : fpa_b_sign;

  // Exponent difference, its borrow tells which exponent is larger
  wire [    EXP_W:0] fpa_diff_ab = {1'b0, fpa_a_exp_eff} - {1'b0, fpa_b_exp_eff};
  wire [  EXP_W-1:0] fpa_diff_ba = fpa_b_exp_eff - fpa_a_exp_eff;
  wire               fpa_b_exp_larger = fpa_diff_ab[EXP_W];
  wire               fpa_exp_equal = (fpa_diff_ab == {(EXP_W + 1) {1'b0}});
  wire [  EXP_W-1:0] fpa_diff = fpa_b_exp_larger ? fpa_diff_ba : fpa_diff_ab[EXP_W-1:0];
  wire [SHIFT_W-1:0] fpa_shift = (|fpa_diff[EXP_W-1:SHIFT_W]) ? {SHIFT_W{1'b1}} : fpa_diff[SHIFT_W-1:0];

  // Align the operand with the smaller exponent, bits shifted out go to sticky
  wire [  SIG_W-1:0] fpa_lead_sig = fpa_b_exp_larger ? fpa_b_sig : fpa_a_sig;
  wire [  SIG_W-1:0] fpa_trail_sig = fpa_b_exp_larger ? fpa_a_sig : fpa_b_sig;
  wire [  EXT_W-1:0] fpa_trail_ext = {fpa_trail_sig, 3'b000};
  wire [  EXT_W-1:0] fpa_trail_shifted = fpa_trail_ext >> fpa_shift;
  wire [  EXT_W-1:0] fpa_lost_mask = ~({EXT_W{1'b1}} << fpa_shift);
  wire               fpa_lost = |(fpa_trail_ext & fpa_lost_mask);
  wire [  EXT_W-1:0] fpa_trail_aligned = {fpa_trail_shifted[EXT_W-1:1], fpa_trail_shifted[0] | fpa_lost};

  // Equal exponents need no shift, so the significand compare only reorders
  wire               fpa_b_sig_larger = (fpa_b_sig > fpa_a_sig);
  wire               fpa_swap_equal = fpa_exp_equal & fpa_b_sig_larger;
  wire               fpa_b_is_big = fpa_b_exp_larger | fpa_swap_equal;

  wire [  SIG_W-1:0] fpa_big_sig = fpa_swap_equal ? fpa_b_sig : fpa_lead_sig;
  wire [  EXT_W-1:0] fpa_small_ext = fpa_swap_equal ? {fpa_a_sig, 3'b000} : fpa_trail_aligned;
  wire [  EXP_W-1:0] fpa_big_exp = fpa_b_exp_larger ? fpa_b_exp_eff : fpa_a_exp_eff;
  wire               fpa_big_sign = fpa_b_is_big ? fpa_b_sign : fpa_a_sign;

  reg                fpa_valid_s1;
  reg                fpa_double_s1;
  reg  [ META_W-1:0] fpa_meta_s1;
  reg  [  SIG_W-1:0] fpa_big_s1;
  reg  [  EXT_W-1:0] fpa_small_s1;
  reg  [  EXP_W-1:0] fpa_exp_s1;
  reg                fpa_sign_s1;
  reg                fpa_sub_s1;
  reg                fpa_nan_s1;
  reg                fpa_inf_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fpa_valid_s1 <= 1'b0;
    end else begin
      fpa_valid_s1 <= in_valid;
    end
  end

  always @(posedge clk) begin
    if (in_valid) begin
      fpa_double_s1 <= in_double;
      fpa_meta_s1   <= in_meta;
      fpa_big_s1    <= fpa_big_sig;
      fpa_small_s1  <= fpa_small_ext;
      fpa_exp_s1    <= fpa_big_exp;
      fpa_sign_s1   <= fpa_inf ? fpa_inf_sign : fpa_big_sign;
      fpa_sub_s1    <= fpa_a_sign ^ fpa_b_sign;
      fpa_nan_s1    <= fpa_nan;
      fpa_inf_s1    <= fpa_inf;
    end
  end

  // ==========================================================================
  // Stage 2: add or subtract, count leading zeros
  // ==========================================================================

  // The larger magnitude comes first, so the difference is never negative
  wire [SUM_W-1:0] fpa_big_ext = {1'b0, fpa_big_s1, 3'b000};
  wire [SUM_W-1:0] fpa_addend = {1'b0, fpa_small_s1} ^ {SUM_W{fpa_sub_s1}};
  wire [SUM_W-1:0] fpa_sum = fpa_big_ext + fpa_addend + {{(SUM_W - 1) {1'b0}}, fpa_sub_s1};

  // A stop bit limits the count so that the exponent stays at 1 or above.
  // The result then comes out subnormal without a separate shift clamp.
  wire [SUM_W-1:0] fpa_stop = (|fpa_exp_s1[EXP_W-1:SHIFT_W]) ? {SUM_W{1'b0}} :
                              ({1'b1, {(SUM_W - 1) {1'b0}}} >> fpa_exp_s1[SHIFT_W-1:0]);
  wire [LZC_LEAVES-1:0] fpa_lzc_in = {fpa_sum | fpa_stop, {(LZC_LEAVES - SUM_W) {1'b0}}};

  // Leading-zero tree, one level per count bit
  genvar level;
  genvar node;
  generate
    for (level = 1; level < LZC_LEVELS; level = level + 1) begin : g_lzc
      localparam NODES = LZC_LEAVES >> level;
      wire [      NODES-1:0] found;
      wire [NODES*level-1:0] count;
      for (node = 0; node < NODES; node = node + 1) begin : g_node
        if (level == 1) begin : g_pair
          assign found[node] = fpa_lzc_in[2*node+1] | fpa_lzc_in[2*node];
          assign count[node] = ~fpa_lzc_in[2*node+1];
        end else begin : g_merge
          wire             upper_found = g_lzc[level-1].found[2*node+1];
          wire [level-2:0] upper_count = g_lzc[level-1].count[(2*node+1)*(level-1)+:(level-1)];
          wire [level-2:0] lower_count = g_lzc[level-1].count[(2*node)*(level-1)+:(level-1)];
          assign found[node]              = upper_found | g_lzc[level-1].found[2*node];
          assign count[node*level+:level] = upper_found ? {1'b0, upper_count} : {1'b1, lower_count};
        end
      end
    end
  endgenerate

  localparam HALF_W = LZC_LEVELS - 1;
  wire fpa_upper_found = g_lzc[LZC_LEVELS-1].found[1];
  wire [HALF_W-1:0] fpa_upper_count = g_lzc[LZC_LEVELS-1].count[HALF_W+:HALF_W];
  wire [HALF_W-1:0] fpa_lower_count = g_lzc[LZC_LEVELS-1].count[0+:HALF_W];
  wire fpa_lower_found = g_lzc[LZC_LEVELS-1].found[0];
  wire [SHIFT_W-1:0] fpa_lzc = fpa_upper_found ? {1'b0, fpa_upper_count} :
                               fpa_lower_found ? {1'b1, fpa_lower_count} : SUM_W[SHIFT_W-1:0];

  reg fpa_valid_s2;
  reg fpa_double_s2;
  reg [META_W-1:0] fpa_meta_s2;
  reg [SUM_W-1:0] fpa_sum_s2;
  reg [SHIFT_W-1:0] fpa_lzc_s2;
  reg [EXP_W-1:0] fpa_exp_s2;
  reg fpa_sign_s2;
  reg fpa_sub_s2;
  reg fpa_nan_s2;
  reg fpa_inf_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fpa_valid_s2 <= 1'b0;
    end else begin
      fpa_valid_s2 <= fpa_valid_s1;
    end
  end

  always @(posedge clk) begin
    if (fpa_valid_s1) begin
      fpa_double_s2 <= fpa_double_s1;
      fpa_meta_s2   <= fpa_meta_s1;
      fpa_sum_s2    <= fpa_sum;
      fpa_lzc_s2    <= fpa_lzc;
      fpa_exp_s2    <= fpa_exp_s1;
      fpa_sign_s2   <= fpa_sign_s1;
      fpa_sub_s2    <= fpa_sub_s1;
      fpa_nan_s2    <= fpa_nan_s1;
      fpa_inf_s2    <= fpa_inf_s1;
    end
  end

  // ==========================================================================
  // Stage 3: normalize, round to nearest even, pack
  // ==========================================================================

  // After the shift the leading one, if any, sits in the carry position
  wire [SUM_W-1:0] fpa_norm = fpa_sum_s2 << fpa_lzc_s2;
  wire [EXP_W-1:0] fpa_norm_exp = fpa_exp_s2 + {{(EXP_W - 1) {1'b0}}, 1'b1} - {{(EXP_W - SHIFT_W) {1'b0}}, fpa_lzc_s2};
  wire             fpa_normal = fpa_norm[SUM_W-1];
  wire             fpa_zero = (fpa_sum_s2 == {SUM_W{1'b0}});
  wire [EXP_W-1:0] fpa_exp_field = fpa_normal ? fpa_norm_exp : {EXP_W{1'b0}};

  // Double: LSB at bit 4, then round bit and sticky
  wire [     62:0] fpa_dp_packed = {fpa_exp_field, fpa_norm[SUM_W-2:4]};
  wire             fpa_dp_round_up = fpa_norm[3] & ((|fpa_norm[2:0]) | fpa_norm[4]);
  wire             fpa_dp_overflow = fpa_normal & (fpa_norm_exp == DP_EXP_MAX);

  // Single: LSB further up, everything below the round bit is sticky
  wire [     30:0] fpa_sp_packed = {fpa_exp_field[SP_EXP_W-1:0], fpa_norm[SUM_W-2:SP_LSB]};
  wire             fpa_sp_round_up = fpa_norm[SP_LSB-1] & ((|fpa_norm[SP_LSB-2:0]) | fpa_norm[SP_LSB]);
  wire             fpa_sp_overflow = fpa_normal & (fpa_norm_exp[SP_EXP_W-1:0] == SP_EXP_MAX);

  // The increment carries into the exponent field, which takes a subnormal
  // to the smallest normal and the largest finite value to infinity.
  wire [     62:0] fpa_packed = fpa_double_s2 ? fpa_dp_packed : {32'b0, fpa_sp_packed};
  wire             fpa_round_up = fpa_double_s2 ? fpa_dp_round_up : fpa_sp_round_up;
  wire             fpa_overflow = fpa_double_s2 ? fpa_dp_overflow : fpa_sp_overflow;
  wire [     62:0] fpa_rounded = fpa_packed + {62'b0, fpa_round_up};

  // An exact zero from opposite signs is +0 under round to nearest
  wire             fpa_sign = fpa_sign_s2 & ~(fpa_zero & fpa_sub_s2);

  reg  [     63:0] fpa_result;

  always @(*) begin
    if (fpa_double_s2) begin
      if (fpa_nan_s2) fpa_result = DP_QNAN;
      else if (fpa_inf_s2 | fpa_overflow) fpa_result = {fpa_sign, DP_EXP_MAX, {FRAC_W{1'b0}}};
      else fpa_result = {fpa_sign, fpa_rounded};
    end else begin
      if (fpa_nan_s2) fpa_result = {32'b0, SP_QNAN};
      else if (fpa_inf_s2 | fpa_overflow) fpa_result = {32'b0, fpa_sign, SP_EXP_MAX, {SP_FRAC_W{1'b0}}};
      else fpa_result = {32'b0, fpa_sign, fpa_rounded[30:0]};
    end
  end

  reg              fpa_valid_s3;
  reg [META_W-1:0] fpa_meta_s3;
  reg [      63:0] fpa_result_s3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fpa_valid_s3 <= 1'b0;
    end else begin
      fpa_valid_s3 <= fpa_valid_s2;
    end
  end

  always @(posedge clk) begin
    if (fpa_valid_s2) begin
      fpa_meta_s3   <= fpa_meta_s2;
      fpa_result_s3 <= fpa_result;
    end
  end

  // Outputs come straight from flops so that a result can be forwarded to
  // the next dependent add in the same cycle.
  assign out_valid  = fpa_valid_s3;
  assign out_result = fpa_result_s3;
  assign out_meta   = fpa_meta_s3;

endmodule
