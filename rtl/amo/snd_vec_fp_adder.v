// ============================================================================
// snd_vec_fp_adder.v : one vector lane adder, binary32 or bfloat16
// ============================================================================

module snd_vec_fp_adder (
    clk,
    in_a,
    in_b,
    in_narrow,
    out_result
);

  parameter FRAC_W = 23;
  parameter NARROW_FRAC_W = 7;

  localparam EXP_W = 8;
  localparam WORD_W = 1 + EXP_W + FRAC_W;
  localparam SIG_W = FRAC_W + 1;
  localparam GRS_W = 3;  // guard, round and sticky
  localparam EXT_W = SIG_W + GRS_W;
  localparam SUM_W = EXT_W + 1;  // carry out
  localparam SHIFT_W = $clog2(EXT_W + 1);
  localparam LZC_LEVELS = $clog2(SUM_W);
  localparam LZC_LEAVES = 1 << LZC_LEVELS;
  localparam PACK_W = WORD_W - 1;  // magnitude, below the sign
  localparam LSB = SUM_W - 1 - FRAC_W;  // result LSB in the normalized sum
  localparam NARROW_SKIP = FRAC_W - NARROW_FRAC_W;  // places the narrow LSB sits higher
  localparam NARROW_LSB = LSB + NARROW_SKIP;

  localparam [EXP_W-1:0] EXP_MAX = {EXP_W{1'b1}};
  localparam [WORD_W-1:0] QNAN = {1'b0, EXP_MAX, 1'b1, {(FRAC_W - 1) {1'b0}}};

  input wire clk;
  input wire [WORD_W-1:0] in_a;
  input wire [WORD_W-1:0] in_b;
  input wire in_narrow;
  output reg [WORD_W-1:0] out_result;

  // ==========================================================================
  // Stage 1: unpack, order by magnitude, align the smaller operand
  // ==========================================================================

  wire               add_a_sign = in_a[WORD_W-1];
  wire [  EXP_W-1:0] add_a_exp = in_a[WORD_W-2:FRAC_W];
  wire [ FRAC_W-1:0] add_a_frac = in_a[FRAC_W-1:0];
  wire               add_b_sign = in_b[WORD_W-1];
  wire [  EXP_W-1:0] add_b_exp = in_b[WORD_W-2:FRAC_W];
  wire [ FRAC_W-1:0] add_b_frac = in_b[FRAC_W-1:0];

  // Subnormals take exponent 1 and no hidden bit
  wire               add_a_exp_zero = (add_a_exp == {EXP_W{1'b0}});
  wire               add_b_exp_zero = (add_b_exp == {EXP_W{1'b0}});
  wire [  EXP_W-1:0] add_a_exp_eff = {add_a_exp[EXP_W-1:1], add_a_exp[0] | add_a_exp_zero};
  wire [  EXP_W-1:0] add_b_exp_eff = {add_b_exp[EXP_W-1:1], add_b_exp[0] | add_b_exp_zero};
  wire [  SIG_W-1:0] add_a_sig = {~add_a_exp_zero, add_a_frac};
  wire [  SIG_W-1:0] add_b_sig = {~add_b_exp_zero, add_b_frac};

  // Special operands
  wire               add_a_exp_ones = &add_a_exp;
  wire               add_b_exp_ones = &add_b_exp;
  wire               add_a_frac_zero = (add_a_frac == {FRAC_W{1'b0}});
  wire               add_b_frac_zero = (add_b_frac == {FRAC_W{1'b0}});
  wire               add_a_nan = add_a_exp_ones & ~add_a_frac_zero;
  wire               add_b_nan = add_b_exp_ones & ~add_b_frac_zero;
  wire               add_a_inf = add_a_exp_ones & add_a_frac_zero;
  wire               add_b_inf = add_b_exp_ones & add_b_frac_zero;
  wire               add_nan = add_a_nan | add_b_nan | (add_a_inf & add_b_inf & (add_a_sign ^ add_b_sign));
  wire               add_inf = (add_a_inf | add_b_inf) & ~add_nan;
  wire               add_inf_sign = add_a_inf ? add_a_sign : add_b_sign;

  // Exponent difference both ways, the borrow picks one
  wire [    EXP_W:0] add_diff_ab = {1'b0, add_a_exp_eff} - {1'b0, add_b_exp_eff};
  wire [  EXP_W-1:0] add_diff_ba = add_b_exp_eff - add_a_exp_eff;
  wire               add_b_exp_larger = add_diff_ab[EXP_W];
  wire               add_exp_equal = (add_a_exp_eff == add_b_exp_eff);
  wire [  EXP_W-1:0] add_diff = add_b_exp_larger ? add_diff_ba : add_diff_ab[EXP_W-1:0];
  wire [SHIFT_W-1:0] add_shift = (|add_diff[EXP_W-1:SHIFT_W]) ? {SHIFT_W{1'b1}} : add_diff[SHIFT_W-1:0];

  // Align the operand with the smaller exponent, bits shifted out go to sticky
  wire [  SIG_W-1:0] add_lead_sig = add_b_exp_larger ? add_b_sig : add_a_sig;
  wire [  SIG_W-1:0] add_trail_sig = add_b_exp_larger ? add_a_sig : add_b_sig;
  wire [  EXT_W-1:0] add_trail_ext = {add_trail_sig, {GRS_W{1'b0}}};
  wire [  EXT_W-1:0] add_trail_shifted = add_trail_ext >> add_shift;
  wire [  EXT_W-1:0] add_lost_mask = ~({EXT_W{1'b1}} << add_shift);
  wire               add_lost = |(add_trail_ext & add_lost_mask);
  wire [  EXT_W-1:0] add_trail_aligned = {add_trail_shifted[EXT_W-1:1], add_trail_shifted[0] | add_lost};

  // Equal exponents need no shift, so the significand compare only reorders
  wire               add_b_sig_larger = (add_b_sig > add_a_sig);
  wire               add_swap_equal = add_exp_equal & add_b_sig_larger;
  wire               add_b_is_big = add_b_exp_larger | add_swap_equal;

  wire [  SIG_W-1:0] add_big_sig = add_swap_equal ? add_b_sig : add_lead_sig;
  wire [  EXT_W-1:0] add_small_ext = add_swap_equal ? {add_a_sig, {GRS_W{1'b0}}} : add_trail_aligned;
  wire [  EXP_W-1:0] add_big_exp = add_b_exp_larger ? add_b_exp_eff : add_a_exp_eff;
  wire               add_big_sign = add_b_is_big ? add_b_sign : add_a_sign;

  // Data registers load every cycle. The valid bits of the parent mark
  // results, and enables on some 3,000 lane flops would only add area.
  reg  [  SIG_W-1:0] add_big_s1;
  reg  [  EXT_W-1:0] add_small_s1;
  reg  [  EXP_W-1:0] add_exp_s1;
  reg                add_sign_s1;
  reg                add_sub_s1;
  reg                add_nan_s1;
  reg                add_inf_s1;
  reg                add_narrow_s1;

  always @(posedge clk) begin
    add_big_s1    <= add_big_sig;
    add_small_s1  <= add_small_ext;
    add_exp_s1    <= add_big_exp;
    add_sign_s1   <= add_inf ? add_inf_sign : add_big_sign;
    add_sub_s1    <= add_a_sign ^ add_b_sign;
    add_nan_s1    <= add_nan;
    add_inf_s1    <= add_inf;
    add_narrow_s1 <= in_narrow;
  end

  // ==========================================================================
  // Stage 2: add or subtract, count leading zeros
  // ==========================================================================

  // The larger magnitude comes first, so the difference is never negative
  wire [SUM_W-1:0] add_big_ext = {1'b0, add_big_s1, {GRS_W{1'b0}}};
  wire [SUM_W-1:0] add_addend = {1'b0, add_small_s1} ^ {SUM_W{add_sub_s1}};
  wire [SUM_W-1:0] add_sum = add_big_ext + add_addend + {{(SUM_W - 1) {1'b0}}, add_sub_s1};
  wire add_zero = (add_sum == {SUM_W{1'b0}});

  // A stop bit limits the count so that the exponent stays at 1 or above.
  // The result then comes out subnormal without a separate shift clamp.
  wire [SUM_W-1:0] add_stop = (|add_exp_s1[EXP_W-1:SHIFT_W]) ? {SUM_W{1'b0}} :
                              ({1'b1, {(SUM_W - 1) {1'b0}}} >> add_exp_s1[SHIFT_W-1:0]);
  wire [LZC_LEAVES-1:0] add_lzc_in = {add_sum | add_stop, {(LZC_LEAVES - SUM_W) {1'b0}}};

  // Leading-zero tree, one level per count bit. An empty input counts
  // LZC_LEAVES - 1, which shifts every sum bit out.
  genvar level;
  genvar node;
  generate
    for (level = 1; level <= LZC_LEVELS; level = level + 1) begin : g_lzc
      localparam NODES = LZC_LEAVES >> level;
      wire [      NODES-1:0] found;
      wire [NODES*level-1:0] count;
      for (node = 0; node < NODES; node = node + 1) begin : g_node
        if (level == 1) begin : g_pair
          assign found[node] = add_lzc_in[2*node+1] | add_lzc_in[2*node];
          assign count[node] = ~add_lzc_in[2*node+1];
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

  wire [LZC_LEVELS-1:0] add_lzc = g_lzc[LZC_LEVELS].count;
  wire add_lzc_found_unused = g_lzc[LZC_LEVELS].found[0];

  // An exact zero from opposite signs is +0 under round to nearest
  wire add_sign = add_sign_s1 & ~(add_zero & add_sub_s1 & ~add_inf_s1);

  reg [SUM_W-1:0] add_sum_s2;
  reg [LZC_LEVELS-1:0] add_lzc_s2;
  reg [EXP_W-1:0] add_exp_s2;
  reg add_sign_s2;
  reg add_nan_s2;
  reg add_inf_s2;
  reg add_narrow_s2;

  always @(posedge clk) begin
    add_sum_s2    <= add_sum;
    add_lzc_s2    <= add_lzc;
    add_exp_s2    <= add_exp_s1;
    add_sign_s2   <= add_sign;
    add_nan_s2    <= add_nan_s1;
    add_inf_s2    <= add_inf_s1;
    add_narrow_s2 <= add_narrow_s1;
  end

  // ==========================================================================
  // Stage 3: normalize, round to nearest even, pack
  // ==========================================================================

  // The leading one goes to the carry position, which is the hidden bit of
  // the result. The exponent of that position is one above the stage 1
  // exponent.
  wire [SUM_W-1:0] add_norm = add_sum_s2 << add_lzc_s2;
  wire add_normal = add_norm[SUM_W-1];
  wire [EXP_W-1:0] add_norm_exp = add_exp_s2 + {{(EXP_W - 1) {1'b0}}, 1'b1} - {{(EXP_W - LZC_LEVELS) {1'b0}}, add_lzc_s2};
  wire [EXP_W-1:0] add_field = add_normal ? add_norm_exp : {EXP_W{1'b0}};
  wire add_overflow = add_normal & (add_norm_exp == EXP_MAX);

  // Round bit and sticky below it, at the full or the narrow LSB
  wire add_wide_round_up = add_norm[LSB-1] & ((|add_norm[LSB-2:0]) | add_norm[LSB]);
  wire add_round_up;
  wire [PACK_W-1:0] add_packed;
  wire [PACK_W-1:0] add_keep;

  generate
    if (NARROW_SKIP > 0) begin : g_narrow
      wire narrow_round_up = add_norm[NARROW_LSB-1] & ((|add_norm[NARROW_LSB-2:0]) | add_norm[NARROW_LSB]);
      assign add_round_up = add_narrow_s2 ? narrow_round_up : add_wide_round_up;

      // Bits below the narrow LSB are set to ones so that the increment
      // carries through them, and are cleared afterwards.
      assign add_packed = {
        add_field, add_norm[SUM_W-2:NARROW_LSB], add_norm[NARROW_LSB-1:LSB] | {NARROW_SKIP{add_narrow_s2}}
      };
      assign add_keep = {{(PACK_W - NARROW_SKIP) {1'b1}}, {NARROW_SKIP{~add_narrow_s2}}};
    end else begin : g_full
      wire add_narrow_unused = add_narrow_s2;
      assign add_round_up = add_wide_round_up;
      assign add_packed   = {add_field, add_norm[SUM_W-2:LSB]};
      assign add_keep     = {PACK_W{1'b1}};
    end
  endgenerate

  // The increment carries into the exponent field, which takes a subnormal
  // to the smallest normal and the largest finite value to infinity.
  wire [PACK_W-1:0] add_rounded = (add_packed + {{(PACK_W - 1) {1'b0}}, add_round_up}) & add_keep;

  always @(*) begin
    if (add_nan_s2) out_result = QNAN;
    else if (add_inf_s2 | add_overflow) out_result = {add_sign_s2, EXP_MAX, {FRAC_W{1'b0}}};
    else out_result = {add_sign_s2, add_rounded};
  end

endmodule
