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
  localparam LZC_W = $clog2(SUM_W);
  localparam TZ_W = $clog2(SIG_W);
  localparam LOST_W = (SHIFT_W > TZ_W ? SHIFT_W : TZ_W) + 1;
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
  // Stage 1: unpack, order by magnitude, find the alignment
  // ==========================================================================

  wire add_a_sign = in_a[WORD_W-1];
  wire [EXP_W-1:0] add_a_exp = in_a[WORD_W-2:FRAC_W];
  wire [FRAC_W-1:0] add_a_frac = in_a[FRAC_W-1:0];
  wire add_b_sign = in_b[WORD_W-1];
  wire [EXP_W-1:0] add_b_exp = in_b[WORD_W-2:FRAC_W];
  wire [FRAC_W-1:0] add_b_frac = in_b[FRAC_W-1:0];

  // Subnormals take exponent 1 and no hidden bit
  wire add_a_exp_zero = (add_a_exp == {EXP_W{1'b0}});
  wire add_b_exp_zero = (add_b_exp == {EXP_W{1'b0}});
  wire [EXP_W-1:0] add_a_exp_eff = {add_a_exp[EXP_W-1:1], add_a_exp[0] | add_a_exp_zero};
  wire [EXP_W-1:0] add_b_exp_eff = {add_b_exp[EXP_W-1:1], add_b_exp[0] | add_b_exp_zero};
  wire [SIG_W-1:0] add_a_sig = {~add_a_exp_zero, add_a_frac};
  wire [SIG_W-1:0] add_b_sig = {~add_b_exp_zero, add_b_frac};

  // Significand facts, each with the bits below the narrow LSB left out in
  // narrow mode
  wire add_a_frac_zero;
  wire add_b_frac_zero;
  wire add_b_sig_larger;
  wire [TZ_W-1:0] add_a_tz;
  wire [TZ_W-1:0] add_b_tz;
  wire add_a_nonzero;
  wire add_b_nonzero;
  wire [SIG_W-1:0] add_a_kept;
  wire [SIG_W-1:0] add_b_kept;

  generate
    if (NARROW_SKIP > 0) begin : g_split
      localparam HIGH_W = SIG_W - NARROW_SKIP;
      localparam HIGH_TZ_W = $clog2(HIGH_W);
      localparam LOW_TZ_W = $clog2(NARROW_SKIP);

      // The mode gates each fact last, because in_narrow reaches every lane
      // and arrives behind a deep buffer tree
      wire [HIGH_W-1:0] a_high = add_a_sig[SIG_W-1:NARROW_SKIP];
      wire [HIGH_W-1:0] b_high = add_b_sig[SIG_W-1:NARROW_SKIP];
      wire [NARROW_SKIP-1:0] a_low = add_a_sig[NARROW_SKIP-1:0];
      wire [NARROW_SKIP-1:0] b_low = add_b_sig[NARROW_SKIP-1:0];
      wire low_used = ~in_narrow;

      assign add_a_frac_zero  = (add_a_frac[FRAC_W-1:NARROW_SKIP] == {(HIGH_W - 1) {1'b0}}) & ~(low_used & (|a_low));
      assign add_b_frac_zero  = (add_b_frac[FRAC_W-1:NARROW_SKIP] == {(HIGH_W - 1) {1'b0}}) & ~(low_used & (|b_low));
      assign add_b_sig_larger = (b_high > a_high) | ((b_high == a_high) & low_used & (b_low > a_low));
      assign add_a_kept       = {a_high, a_low & {NARROW_SKIP{low_used}}};
      assign add_b_kept       = {b_high, b_low & {NARROW_SKIP{low_used}}};

      // Trailing zeros of each half, the low half first where it is used
      wire [HIGH_W-1:0] a_high_reversed;
      wire [HIGH_W-1:0] b_high_reversed;
      wire [NARROW_SKIP-1:0] a_low_reversed;
      wire [NARROW_SKIP-1:0] b_low_reversed;
      genvar position;
      for (position = 0; position < HIGH_W; position = position + 1) begin : g_high
        assign a_high_reversed[position] = a_high[HIGH_W-1-position];
        assign b_high_reversed[position] = b_high[HIGH_W-1-position];
      end
      for (position = 0; position < NARROW_SKIP; position = position + 1) begin : g_low
        assign a_low_reversed[position] = a_low[NARROW_SKIP-1-position];
        assign b_low_reversed[position] = b_low[NARROW_SKIP-1-position];
      end

      wire [HIGH_TZ_W-1:0] a_high_tz;
      wire [HIGH_TZ_W-1:0] b_high_tz;
      wire [ LOW_TZ_W-1:0] a_low_tz;
      wire [ LOW_TZ_W-1:0] b_low_tz;
      wire                 a_high_nonzero;
      wire                 b_high_nonzero;
      wire                 a_low_nonzero;
      wire                 b_low_nonzero;

      snd_vec_fp_lzc #(
          .WIDTH(HIGH_W)
      ) u_a_high_tz (
          .in_bits  (a_high_reversed),
          .out_count(a_high_tz),
          .out_found(a_high_nonzero)
      );

      snd_vec_fp_lzc #(
          .WIDTH(HIGH_W)
      ) u_b_high_tz (
          .in_bits  (b_high_reversed),
          .out_count(b_high_tz),
          .out_found(b_high_nonzero)
      );

      snd_vec_fp_lzc #(
          .WIDTH(NARROW_SKIP)
      ) u_a_low_tz (
          .in_bits  (a_low_reversed),
          .out_count(a_low_tz),
          .out_found(a_low_nonzero)
      );

      snd_vec_fp_lzc #(
          .WIDTH(NARROW_SKIP)
      ) u_b_low_tz (
          .in_bits  (b_low_reversed),
          .out_count(b_low_tz),
          .out_found(b_low_nonzero)
      );

      wire a_low_counts = a_low_nonzero & low_used;
      wire b_low_counts = b_low_nonzero & low_used;
      assign add_a_tz = a_low_counts ? {{(TZ_W - LOW_TZ_W) {1'b0}}, a_low_tz} :
          NARROW_SKIP[TZ_W-1:0] + {{(TZ_W - HIGH_TZ_W) {1'b0}}, a_high_tz};
      assign add_b_tz = b_low_counts ? {{(TZ_W - LOW_TZ_W) {1'b0}}, b_low_tz} :
          NARROW_SKIP[TZ_W-1:0] + {{(TZ_W - HIGH_TZ_W) {1'b0}}, b_high_tz};
      assign add_a_nonzero = a_high_nonzero | a_low_counts;
      assign add_b_nonzero = b_high_nonzero | b_low_counts;
    end else begin : g_whole
      wire narrow_unused = in_narrow;
      wire [SIG_W-1:0] a_reversed;
      wire [SIG_W-1:0] b_reversed;
      genvar position;
      for (position = 0; position < SIG_W; position = position + 1) begin : g_bit
        assign a_reversed[position] = add_a_sig[SIG_W-1-position];
        assign b_reversed[position] = add_b_sig[SIG_W-1-position];
      end

      assign add_a_frac_zero  = (add_a_frac == {FRAC_W{1'b0}});
      assign add_b_frac_zero  = (add_b_frac == {FRAC_W{1'b0}});
      assign add_b_sig_larger = (add_b_sig > add_a_sig);
      assign add_a_kept       = add_a_sig;
      assign add_b_kept       = add_b_sig;

      snd_vec_fp_lzc #(
          .WIDTH(SIG_W)
      ) u_a_tz (
          .in_bits  (a_reversed),
          .out_count(add_a_tz),
          .out_found(add_a_nonzero)
      );

      snd_vec_fp_lzc #(
          .WIDTH(SIG_W)
      ) u_b_tz (
          .in_bits  (b_reversed),
          .out_count(add_b_tz),
          .out_found(add_b_nonzero)
      );
    end
  endgenerate

  // Special operands
  wire add_a_exp_ones = &add_a_exp;
  wire add_b_exp_ones = &add_b_exp;
  wire add_a_nan = add_a_exp_ones & ~add_a_frac_zero;
  wire add_b_nan = add_b_exp_ones & ~add_b_frac_zero;
  wire add_a_inf = add_a_exp_ones & add_a_frac_zero;
  wire add_b_inf = add_b_exp_ones & add_b_frac_zero;
  wire add_nan = add_a_nan | add_b_nan | (add_a_inf & add_b_inf & (add_a_sign ^ add_b_sign));
  wire add_inf = (add_a_inf | add_b_inf) & ~add_nan;
  wire add_inf_sign = add_a_inf ? add_a_sign : add_b_sign;

  // Exponent difference both ways, the borrow picks one
  wire [EXP_W:0] add_diff_ab = {1'b0, add_a_exp_eff} - {1'b0, add_b_exp_eff};
  wire [EXP_W-1:0] add_diff_ba = add_b_exp_eff - add_a_exp_eff;
  wire add_b_exp_larger = add_diff_ab[EXP_W];
  wire add_exp_equal = (add_a_exp_eff == add_b_exp_eff);
  wire [EXP_W-1:0] add_diff = add_b_exp_larger ? add_diff_ba : add_diff_ab[EXP_W-1:0];
  wire [SHIFT_W-1:0] add_shift = (|add_diff[EXP_W-1:SHIFT_W]) ? {SHIFT_W{1'b1}} : add_diff[SHIFT_W-1:0];

  // Order by magnitude. Equal exponents need no shift, so there the
  // significand compare only reorders.
  wire add_b_is_big = add_b_exp_larger | (add_exp_equal & add_b_sig_larger);
  wire [SIG_W-1:0] add_big_sig = add_b_is_big ? add_b_kept : add_a_kept;
  wire [SIG_W-1:0] add_small_sig = add_b_is_big ? add_a_kept : add_b_kept;
  wire [EXP_W-1:0] add_big_exp = add_b_exp_larger ? add_b_exp_eff : add_a_exp_eff;
  wire add_big_sign = add_b_is_big ? add_b_sign : add_a_sign;

  // The alignment of stage 2 loses a one exactly when it shifts past the
  // trailing zeros and the guard, round and sticky places. The sticky bit is
  // found here from the counts, which keeps the shifter out of stage 1, whose
  // inputs arrive late. Only unequal exponents shift, so the exponent
  // compare alone picks the operand.
  wire [LOST_W-1:0] add_shift_wide = {{(LOST_W - SHIFT_W) {1'b0}}, add_shift};
  wire [LOST_W-1:0] add_a_kept_places = {{(LOST_W - TZ_W) {1'b0}}, add_a_tz} + GRS_W[LOST_W-1:0];
  wire [LOST_W-1:0] add_b_kept_places = {{(LOST_W - TZ_W) {1'b0}}, add_b_tz} + GRS_W[LOST_W-1:0];
  wire add_a_lost = add_a_nonzero & (add_shift_wide > add_a_kept_places);
  wire add_b_lost = add_b_nonzero & (add_shift_wide > add_b_kept_places);
  wire add_lost = add_b_exp_larger ? add_a_lost : add_b_lost;

  // Data registers load every cycle. The valid bits of the parent mark
  // results, and enables on some 3,000 lane flops would only add area.
  reg [SIG_W-1:0] add_big_s1;
  reg [SIG_W-1:0] add_small_s1;
  reg [SHIFT_W-1:0] add_shift_s1;
  reg add_lost_s1;
  reg [EXP_W-1:0] add_exp_s1;
  reg add_sign_s1;
  reg add_sub_s1;
  reg add_nan_s1;
  reg add_inf_s1;
  reg add_narrow_s1;

  always @(posedge clk) begin
    add_big_s1    <= add_big_sig;
    add_small_s1  <= add_small_sig;
    add_shift_s1  <= add_shift;
    add_lost_s1   <= add_lost;
    add_exp_s1    <= add_big_exp;
    add_sign_s1   <= add_inf ? add_inf_sign : add_big_sign;
    add_sub_s1    <= add_a_sign ^ add_b_sign;
    add_nan_s1    <= add_nan;
    add_inf_s1    <= add_inf;
    add_narrow_s1 <= in_narrow;
  end

  // ==========================================================================
  // Stage 2: align, add or subtract, count leading zeros
  // ==========================================================================

  wire [EXT_W-1:0] add_small_shifted = {add_small_s1, {GRS_W{1'b0}}} >> add_shift_s1;
  wire [EXT_W-1:0] add_small_ext = {add_small_shifted[EXT_W-1:1], add_small_shifted[0] | add_lost_s1};

  // The larger magnitude comes first, so the difference is never negative
  wire [SUM_W-1:0] add_big_ext = {1'b0, add_big_s1, {GRS_W{1'b0}}};
  wire [SUM_W-1:0] add_addend = {1'b0, add_small_ext} ^ {SUM_W{add_sub_s1}};
  wire [SUM_W-1:0] add_sum = add_big_ext + add_addend + {{(SUM_W - 1) {1'b0}}, add_sub_s1};
  wire add_zero = (add_sum == {SUM_W{1'b0}});

  // A stop bit limits the count so that the exponent stays at 1 or above.
  // The result then comes out subnormal without a separate shift clamp. An
  // empty input counts all ones, which shifts every sum bit out.
  wire [SUM_W-1:0] add_stop = (|add_exp_s1[EXP_W-1:SHIFT_W]) ? {SUM_W{1'b0}} :
                              ({1'b1, {(SUM_W - 1) {1'b0}}} >> add_exp_s1[SHIFT_W-1:0]);
  wire [LZC_W-1:0] add_lzc;
  wire add_lzc_found_unused;

  snd_vec_fp_lzc #(
      .WIDTH(SUM_W)
  ) u_lzc (
      .in_bits  (add_sum | add_stop),
      .out_count(add_lzc),
      .out_found(add_lzc_found_unused)
  );

  // An exact zero from opposite signs is +0 under round to nearest
  wire add_sign = add_sign_s1 & ~(add_zero & add_sub_s1 & ~add_inf_s1);

  reg [SUM_W-1:0] add_sum_s2;
  reg [LZC_W-1:0] add_lzc_s2;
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
  wire [EXP_W-1:0] add_norm_exp = add_exp_s2 + {{(EXP_W - 1) {1'b0}}, 1'b1} - {{(EXP_W - LZC_W) {1'b0}}, add_lzc_s2};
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
