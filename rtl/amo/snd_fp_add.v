// ============================================================================
// snd_fp_add.v : three-stage FP32 and FP64 adder
// ============================================================================

module snd_fp_add (
    clk,
    rst_n,
    in_valid,
    in_double,
    in_a,
    in_b,
    in_meta,
    out_valid,
    out_result,
    out_meta
);

  parameter META_W = 16;

  `include "snd_params.vh"

  input wire clk;
  input wire rst_n;
  input wire in_valid;
  input wire in_double;
  input wire [FP_W-1:0] in_a;
  input wire [FP_W-1:0] in_b;
  input wire [META_W-1:0] in_meta;
  output wire out_valid;
  output wire [FP_W-1:0] out_result;
  output wire [META_W-1:0] out_meta;

  // Both formats share one datapath. A single operand keeps its own biased
  // exponent and has its significand placed at the top of the double field,
  // so only the rounding position and the overflow limit differ.
  localparam EXP_W = 11;
  localparam FRAC_W = 52;
  localparam SIG_W = FRAC_W + 1;
  localparam GRS_W = 3;  // guard, round and sticky
  localparam EXT_W = SIG_W + GRS_W;
  localparam SUM_W = EXT_W + 1;  // carry out
  localparam SUM_LOW_W = 29;  // lower half of the carry-select add
  localparam SUM_HIGH_W = SUM_W - SUM_LOW_W;
  localparam SHIFT_W = 6;
  localparam SP_W = 32;
  localparam SP_EXP_W = 8;
  localparam SP_FRAC_W = 23;
  localparam SP_PAD_W = FRAC_W - SP_FRAC_W;
  localparam DP_LSB = SUM_W - 1 - FRAC_W;  // double LSB in the normalized sum
  localparam SP_LSB = DP_LSB + SP_PAD_W;
  localparam LZC_LEAVES = 64;
  localparam LZC_LEVELS = 6;
  localparam PACK_W = FP_W - 1;  // packed magnitude, below the sign
  localparam RUN_W = PACK_W - 1;  // runs that carry into the bit above
  localparam RUN_LEVELS = $clog2(RUN_W);
  localparam SHORT_W = 3;  // shifts of 0 to 2, the only ones that round

  localparam [EXP_W-1:0] DP_EXP_MAX = {EXP_W{1'b1}};
  localparam [SP_EXP_W-1:0] SP_EXP_MAX = {SP_EXP_W{1'b1}};
  localparam [FP_W-1:0] DP_QNAN = 64'h7ff8_0000_0000_0000;
  localparam [SP_W-1:0] SP_QNAN = 32'h7fc0_0000;

  // ==========================================================================
  // Stage 1: unpack, order by magnitude, align the smaller operand
  // ==========================================================================

  wire               fpa_a_sign = in_double ? in_a[FP_W-1] : in_a[SP_W-1];
  wire [  EXP_W-1:0] fpa_a_sp_exp = {{(EXP_W - SP_EXP_W) {1'b0}}, in_a[SP_W-2:SP_FRAC_W]};
  wire [  EXP_W-1:0] fpa_a_exp = in_double ? in_a[FP_W-2:FRAC_W] : fpa_a_sp_exp;
  wire [ FRAC_W-1:0] fpa_a_frac = in_double ? in_a[FRAC_W-1:0] : {in_a[SP_FRAC_W-1:0], {SP_PAD_W{1'b0}}};
  wire               fpa_a_exp_ones = in_double ? (&in_a[FP_W-2:FRAC_W]) : (&in_a[SP_W-2:SP_FRAC_W]);

  wire               fpa_b_sign = in_double ? in_b[FP_W-1] : in_b[SP_W-1];
  wire [  EXP_W-1:0] fpa_b_sp_exp = {{(EXP_W - SP_EXP_W) {1'b0}}, in_b[SP_W-2:SP_FRAC_W]};
  wire [  EXP_W-1:0] fpa_b_exp = in_double ? in_b[FP_W-2:FRAC_W] : fpa_b_sp_exp;
  wire [ FRAC_W-1:0] fpa_b_frac = in_double ? in_b[FRAC_W-1:0] : {in_b[SP_FRAC_W-1:0], {SP_PAD_W{1'b0}}};
  wire               fpa_b_exp_ones = in_double ? (&in_b[FP_W-2:FRAC_W]) : (&in_b[SP_W-2:SP_FRAC_W]);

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
  wire [  EXT_W-1:0] fpa_trail_ext = {fpa_trail_sig, {GRS_W{1'b0}}};
  wire [  EXT_W-1:0] fpa_trail_shifted = fpa_trail_ext >> fpa_shift;
  wire [  EXT_W-1:0] fpa_lost_mask = ~({EXT_W{1'b1}} << fpa_shift);
  wire               fpa_lost = |(fpa_trail_ext & fpa_lost_mask);
  wire [  EXT_W-1:0] fpa_trail_aligned = {fpa_trail_shifted[EXT_W-1:1], fpa_trail_shifted[0] | fpa_lost};

  // Equal exponents need no shift, so the significand compare only reorders
  wire               fpa_b_sig_larger = (fpa_b_sig > fpa_a_sig);
  wire               fpa_swap_equal = fpa_exp_equal & fpa_b_sig_larger;
  wire               fpa_b_is_big = fpa_b_exp_larger | fpa_swap_equal;

  wire [  SIG_W-1:0] fpa_big_sig = fpa_swap_equal ? fpa_b_sig : fpa_lead_sig;
  wire [  EXT_W-1:0] fpa_small_ext = fpa_swap_equal ? {fpa_a_sig, {GRS_W{1'b0}}} : fpa_trail_aligned;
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
  // Stage 2: add or subtract, anticipate leading zeros
  // ==========================================================================

  // The larger magnitude comes first, so the difference is never negative
  wire [SUM_W-1:0] fpa_big_ext = {1'b0, fpa_big_s1, {GRS_W{1'b0}}};
  wire [SUM_W-1:0] fpa_small_sum = {1'b0, fpa_small_s1};
  wire [SUM_W-1:0] fpa_addend = fpa_small_sum ^ {SUM_W{fpa_sub_s1}};

  // The add is split in halves, and the upper half is summed for either
  // carry out of the lower one. The carry selects in stage 3, because a
  // single 57-bit add was built as a ripple carry that missed the clock in
  // the whole engine.
  wire [SUM_LOW_W:0] fpa_low_sum = {1'b0, fpa_big_ext[SUM_LOW_W-1:0]} + {1'b0, fpa_addend[SUM_LOW_W-1:0]} +
      {{SUM_LOW_W{1'b0}}, fpa_sub_s1};
  wire [SUM_HIGH_W-1:0] fpa_high_sum = fpa_big_ext[SUM_W-1:SUM_LOW_W] + fpa_addend[SUM_W-1:SUM_LOW_W];
  wire [SUM_HIGH_W-1:0] fpa_high_sum_up = fpa_big_ext[SUM_W-1:SUM_LOW_W] + fpa_addend[SUM_W-1:SUM_LOW_W] +
      {{(SUM_HIGH_W - 1) {1'b0}}, 1'b1};

  // Leading-one anticipation from the operands, in parallel with the add.
  // A difference has its leading one where the run of equal digits, one
  // greater digit and smaller digits ends, or one place below. A sum has it at
  // the leading one of the larger operand or one place above, so that pattern
  // is moved up one place. The count is then exact or one short.
  wire [SUM_W-1:0] fpa_digit_diff = fpa_big_ext ^ fpa_small_sum;
  wire [SUM_W-2:0] fpa_digit_less = ~fpa_big_ext[SUM_W-2:0] & fpa_small_sum[SUM_W-2:0];
  wire [SUM_W-1:0] fpa_sub_lead = fpa_digit_diff & ~{fpa_digit_less, 1'b0};
  wire [SUM_W-1:0] fpa_add_lead = {fpa_big_ext[SUM_W-2:0] | fpa_small_sum[SUM_W-2:0], 1'b0};
  wire [SUM_W-1:0] fpa_lead = fpa_sub_s1 ? fpa_sub_lead : fpa_add_lead;

  // A stop bit limits the count so that the exponent stays at 1 or above.
  // The result then comes out subnormal without a separate shift clamp.
  wire [SUM_W-1:0] fpa_stop = (|fpa_exp_s1[EXP_W-1:SHIFT_W]) ? {SUM_W{1'b0}} :
                              ({1'b1, {(SUM_W - 1) {1'b0}}} >> fpa_exp_s1[SHIFT_W-1:0]);
  wire [LZC_LEAVES-1:0] fpa_lzc_in = {fpa_lead | fpa_stop, {(LZC_LEAVES - SUM_W) {1'b0}}};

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

  // Setup of the short shifts of stage 3 (0 to 2 places). A count of k is
  // fixed where the stop bit set it, and otherwise open: one place more is
  // shifted when the sum bit it points at is clear.
  wire [SHORT_W-1:0] fpa_lead_top = fpa_lzc_in[LZC_LEAVES-1-:SHORT_W];
  reg [SHORT_W-1:0] fpa_count_fixed;
  reg [SHORT_W-1:0] fpa_count_open;
  reg fpa_count_is;
  integer shift;

  always @(*) begin
    for (shift = 0; shift < SHORT_W; shift = shift + 1) begin
      fpa_count_is           = ((fpa_lead_top >> (SHORT_W - 1 - shift)) == {{(SHORT_W - 1) {1'b0}}, 1'b1});
      fpa_count_fixed[shift] = fpa_count_is && (fpa_exp_s1 == shift[EXP_W-1:0]);
      fpa_count_open[shift]  = fpa_count_is && (fpa_exp_s1 != shift[EXP_W-1:0]);
    end
  end

  // The larger operand is zero below its guard bit, so below the round bit
  // of each short shift the sum is zero exactly where the smaller operand
  // is. The sticky bits are therefore taken here, beside the add.
  reg [SHORT_W-1:0] fpa_sticky;

  always @(*) begin
    for (shift = 0; shift < SHORT_W; shift = shift + 1) begin
      if (fpa_double_s1) fpa_sticky[shift] = |(fpa_small_s1 & ~({EXT_W{1'b1}} << (DP_LSB - 1 - shift)));
      else fpa_sticky[shift] = |(fpa_small_s1 & ~({EXT_W{1'b1}} << (SP_LSB - 1 - shift)));
    end
  end

  reg                  fpa_valid_s2;
  reg                  fpa_double_s2;
  reg [    META_W-1:0] fpa_meta_s2;
  reg [ SUM_LOW_W-1:0] fpa_low_s2;
  reg                  fpa_carry_s2;
  reg [SUM_HIGH_W-1:0] fpa_high_s2;
  reg [SUM_HIGH_W-1:0] fpa_high_up_s2;
  reg [   SHIFT_W-1:0] fpa_lzc_s2;
  reg [     EXP_W-1:0] fpa_exp_s2;
  reg                  fpa_sign_s2;
  reg                  fpa_sub_s2;
  reg                  fpa_nan_s2;
  reg                  fpa_inf_s2;
  reg [   SHORT_W-1:0] fpa_fixed_s2;
  reg [   SHORT_W-1:0] fpa_open_s2;
  reg [   SHORT_W-1:0] fpa_sticky_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fpa_valid_s2 <= 1'b0;
    end else begin
      fpa_valid_s2 <= fpa_valid_s1;
    end
  end

  always @(posedge clk) begin
    if (fpa_valid_s1) begin
      fpa_double_s2  <= fpa_double_s1;
      fpa_meta_s2    <= fpa_meta_s1;
      fpa_low_s2     <= fpa_low_sum[SUM_LOW_W-1:0];
      fpa_carry_s2   <= fpa_low_sum[SUM_LOW_W];
      fpa_high_s2    <= fpa_high_sum;
      fpa_high_up_s2 <= fpa_high_sum_up;
      fpa_lzc_s2     <= fpa_lzc;
      fpa_exp_s2     <= fpa_exp_s1;
      fpa_sign_s2    <= fpa_sign_s1;
      fpa_sub_s2     <= fpa_sub_s1;
      fpa_nan_s2     <= fpa_nan_s1;
      fpa_inf_s2     <= fpa_inf_s1;
      fpa_fixed_s2   <= fpa_count_fixed;
      fpa_open_s2    <= fpa_count_open;
      fpa_sticky_s2  <= fpa_sticky;
    end
  end

  // ==========================================================================
  // Stage 3: normalize, round to nearest even, pack
  // ==========================================================================

  // Stage 3 takes one of two paths. A total shift of 0 to 2 places covers
  // every sum that can round: a larger one happens only for a difference of
  // operands whose exponents differ by at most 1, which is exact, or for a
  // zero. The short path selects one of three fixed shifts from the setup of
  // stage 2 and rounds. The long path runs the full shift and does not round.

  // Carry select of the upper half
  wire [  SUM_W-1:0] fpa_total = {fpa_carry_s2 ? fpa_high_up_s2 : fpa_high_s2, fpa_low_s2};

  // Short path: shift
  wire [SHORT_W-1:0] fpa_short;
  assign fpa_short[0] = fpa_fixed_s2[0] | (fpa_open_s2[0] & fpa_total[SUM_W-1]);
  assign fpa_short[1] = fpa_fixed_s2[1] | (fpa_open_s2[1] & fpa_total[SUM_W-2]) | (fpa_open_s2[0] & ~fpa_total[SUM_W-1]);
  assign fpa_short[2] = fpa_fixed_s2[2] | (fpa_open_s2[2] & fpa_total[SUM_W-3]) | (fpa_open_s2[1] & ~fpa_total[SUM_W-2]);
  wire fpa_long = ~|fpa_short;

  wire [SUM_W-1:0] fpa_short_norm = ({SUM_W{fpa_short[0]}} & fpa_total) |
                                    ({SUM_W{fpa_short[1]}} & {fpa_total[SUM_W-2:0], 1'b0}) |
                                    ({SUM_W{fpa_short[2]}} & {fpa_total[SUM_W-3:0], 2'b00});
  wire [EXP_W-1:0] fpa_exp_up = fpa_exp_s2 + {{(EXP_W - 1) {1'b0}}, 1'b1};
  wire [EXP_W-1:0] fpa_exp_down = fpa_exp_s2 - {{(EXP_W - 1) {1'b0}}, 1'b1};
  wire [EXP_W-1:0] fpa_short_exp = ({EXP_W{fpa_short[0]}} & fpa_exp_up) | ({EXP_W{fpa_short[1]}} & fpa_exp_s2) |
                                   ({EXP_W{fpa_short[2]}} & fpa_exp_down);
  wire fpa_short_normal = fpa_short_norm[SUM_W-1];
  wire [EXP_W-1:0] fpa_short_field = fpa_short_normal ? fpa_short_exp : {EXP_W{1'b0}};
  wire fpa_short_sticky = |(fpa_sticky_s2 & fpa_short);

  // Double: round bit below the LSB, then sticky
  wire [FP_W-2:0] fpa_dp_packed = {fpa_short_field, fpa_short_norm[SUM_W-2:DP_LSB]};
  wire fpa_dp_round_up = fpa_short_norm[DP_LSB-1] & (fpa_short_sticky | fpa_short_norm[DP_LSB]);
  wire fpa_dp_overflow = fpa_short_normal & (fpa_short_exp == DP_EXP_MAX);

  // Single: LSB further up, everything below the round bit is sticky
  wire [SP_W-2:0] fpa_sp_packed = {fpa_short_field[SP_EXP_W-1:0], fpa_short_norm[SUM_W-2:SP_LSB]};
  wire fpa_sp_round_up = fpa_short_norm[SP_LSB-1] & (fpa_short_sticky | fpa_short_norm[SP_LSB]);
  wire fpa_sp_overflow = fpa_short_normal & (fpa_short_exp[SP_EXP_W-1:0] == SP_EXP_MAX);

  // The increment carries into the exponent field, which takes a subnormal
  // to the smallest normal and the largest finite value to infinity.
  wire [FP_W-2:0] fpa_packed = fpa_double_s2 ? fpa_dp_packed : {{(FP_W - SP_W) {1'b0}}, fpa_sp_packed};
  wire fpa_round_up = fpa_double_s2 ? fpa_dp_round_up : fpa_sp_round_up;
  wire fpa_overflow = ~fpa_long & (fpa_double_s2 ? fpa_dp_overflow : fpa_sp_overflow);

  // The increment flips every bit above a run of ones from bit 0. The runs
  // come from a prefix AND of log depth, so the carry does not ripple.
  generate
    for (level = 0; level <= RUN_LEVELS; level = level + 1) begin : g_carry
      wire [RUN_W-1:0] ones;
      if (level == 0) begin : g_leaf
        assign ones = fpa_packed[RUN_W-1:0];
      end else begin : g_node
        localparam SPAN = 1 << (level - 1);
        assign ones = g_carry[level-1].ones & {g_carry[level-1].ones[RUN_W-1-SPAN:0], {SPAN{1'b1}}};
      end
    end
  endgenerate

  wire [RUN_W-1:0] fpa_ones_upto = g_carry[RUN_LEVELS].ones;
  wire [PACK_W-1:0] fpa_carry = {fpa_ones_upto, 1'b1} & {PACK_W{fpa_round_up}};
  wire [PACK_W-1:0] fpa_rounded = fpa_packed ^ fpa_carry;

  // Long path: the anticipated count is exact or one short. One short leaves
  // a zero in the carry position after the shift, and one more place is
  // shifted, except where the stop bit set the count and the result is
  // subnormal.
  wire [SUM_W-1:0] fpa_coarse = fpa_total << fpa_lzc_s2;
  wire fpa_stopped = (fpa_exp_s2 == {{(EXP_W - SHIFT_W) {1'b0}}, fpa_lzc_s2});
  wire fpa_fine = ~fpa_coarse[SUM_W-1] & ~fpa_stopped;
  wire [SUM_W-1:0] fpa_long_norm = fpa_fine ? {fpa_coarse[SUM_W-2:0], 1'b0} : fpa_coarse;
  wire [EXP_W-1:0] fpa_exp_less = fpa_exp_s2 - {{(EXP_W - SHIFT_W) {1'b0}}, fpa_lzc_s2};
  wire [EXP_W-1:0] fpa_long_exp = fpa_fine ? fpa_exp_less : fpa_exp_less + {{(EXP_W - 1) {1'b0}}, 1'b1};
  wire [EXP_W-1:0] fpa_long_field = fpa_long_norm[SUM_W-1] ? fpa_long_exp : {EXP_W{1'b0}};
  wire [PACK_W-1:0] fpa_long_packed = fpa_double_s2 ? {fpa_long_field, fpa_long_norm[SUM_W-2:DP_LSB]} :
      {{(FP_W - SP_W) {1'b0}}, fpa_long_field[SP_EXP_W-1:0], fpa_long_norm[SUM_W-2:SP_LSB]};

  wire [PACK_W-1:0] fpa_magnitude = fpa_long ? fpa_long_packed : fpa_rounded;
  wire fpa_zero = (fpa_total == {SUM_W{1'b0}});

  // An exact zero from opposite signs is +0 under round to nearest
  wire fpa_sign = fpa_sign_s2 & ~(fpa_zero & fpa_sub_s2);

  reg [FP_W-1:0] fpa_result;

  always @(*) begin
    if (fpa_double_s2) begin
      if (fpa_nan_s2) fpa_result = DP_QNAN;
      else if (fpa_inf_s2 | fpa_overflow) fpa_result = {fpa_sign, DP_EXP_MAX, {FRAC_W{1'b0}}};
      else fpa_result = {fpa_sign, fpa_magnitude};
    end else begin
      if (fpa_nan_s2) fpa_result = {{(FP_W - SP_W) {1'b0}}, SP_QNAN};
      else if (fpa_inf_s2 | fpa_overflow)
        fpa_result = {{(FP_W - SP_W) {1'b0}}, fpa_sign, SP_EXP_MAX, {SP_FRAC_W{1'b0}}};
      else fpa_result = {{(FP_W - SP_W) {1'b0}}, fpa_sign, fpa_magnitude[SP_W-2:0]};
    end
  end

  reg              fpa_valid_s3;
  reg [META_W-1:0] fpa_meta_s3;
  reg [  FP_W-1:0] fpa_result_s3;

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
