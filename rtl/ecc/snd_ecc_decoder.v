// ============================================================================
// snd_ecc_decoder.v : fixed-latency chipkill line decoder
// ============================================================================

module snd_ecc_decoder #(
    parameter META_W = 8
) (
    clk,
    rst_n,
    in_valid,
    in_codeword,
    in_meta,
    mode_x8,
    mark_valid,
    mark_device,
    out_valid,
    out_line,
    out_status,
    out_device,
    out_marked,
    out_x8,
    out_meta
);

  // The shared include files hold more constants than this module uses
  /* verilator lint_off UNUSEDPARAM */
  `include "snd_params.vh"
  `include "snd_ecc.vh"
  `include "snd_gf.vh"
  `include "snd_poison.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;

  // Codeword in
  input wire in_valid;
  input wire [CW_W-1:0] in_codeword;
  input wire [META_W-1:0] in_meta;
  input wire mode_x8;

  // Device mark
  input wire mark_valid;
  input wire [DEV_W-1:0] mark_device;

  // Line out
  output wire out_valid;
  output wire [LINE_W-1:0] out_line;
  output wire [DEC_W-1:0] out_status;
  output wire [DEV_W-1:0] out_device;
  output wire out_marked;
  output wire out_x8;
  output wire [META_W-1:0] out_meta;

  localparam DATA_DEVICES = SYMS - 2;
  localparam BEAT_DATA_W = DATA_DEVICES * DEV_W;
  localparam SYND_W = SYM_W * CODEWORDS;

  // ==========================================================================
  // Stage 0: syndromes
  // ==========================================================================

  wire [LINE_W-1:0] dec_line_s0;
  wire [SYND_W-1:0] dec_syndrome0_s0;
  wire [SYND_W-1:0] dec_syndrome1_s0;
  wire [  SYMS-1:0] dec_mark_onehot_s0;

  genvar j;
  genvar k;
  generate
    for (j = 0; j < CODEWORDS; j = j + 1) begin : g_syndrome
      wire [SYM_W*SYMS-1:0] symbols;
      wire [SYM_W*SYMS-1:0] weighted;
      reg  [     SYM_W-1:0] sum;
      reg  [     SYM_W-1:0] weighted_sum;

      // Symbol j of device k, beat 2j+1 in the upper nibble
      for (k = 0; k < SYMS; k = k + 1) begin : g_device
        assign symbols[SYM_W*k+:SYM_W] = {
          in_codeword[BEAT_W*(2*j+1)+DEV_W*k+:DEV_W], in_codeword[BEAT_W*(2*j)+DEV_W*k+:DEV_W]
        };

        snd_gf_mul_const #(
            .FACTOR(gf_alpha_pow(SYMS - 1 - k))
        ) u_weight (
            .in_symbol (symbols[SYM_W*k+:SYM_W]),
            .out_symbol(weighted[SYM_W*k+:SYM_W])
        );
      end

      integer term;
      always @* begin
        sum          = {SYM_W{1'b0}};
        weighted_sum = {SYM_W{1'b0}};
        for (term = 0; term < SYMS; term = term + 1) begin
          sum          = sum ^ symbols[SYM_W*term+:SYM_W];
          weighted_sum = weighted_sum ^ weighted[SYM_W*term+:SYM_W];
        end
      end

      assign dec_syndrome0_s0[SYM_W*j+:SYM_W]              = sum;
      assign dec_syndrome1_s0[SYM_W*j+:SYM_W]              = weighted_sum;

      // Data devices sit in the low bits of each beat
      assign dec_line_s0[BEAT_DATA_W*(2*j)+:BEAT_DATA_W]   = in_codeword[BEAT_W*(2*j)+:BEAT_DATA_W];
      assign dec_line_s0[BEAT_DATA_W*(2*j+1)+:BEAT_DATA_W] = in_codeword[BEAT_W*(2*j+1)+:BEAT_DATA_W];
    end
  endgenerate

  // A mark above device 9 sets no bit, so it is no mark
  generate
    for (k = 0; k < SYMS; k = k + 1) begin : g_mark
      assign dec_mark_onehot_s0[k] = mark_valid && (mark_device == k);
    end
  endgenerate

  reg              dec_valid_s1;
  reg [META_W-1:0] dec_meta_s1;
  reg [LINE_W-1:0] dec_line_s1;
  reg [SYND_W-1:0] dec_syndrome0_s1;
  reg [SYND_W-1:0] dec_syndrome1_s1;
  reg [  SYMS-1:0] dec_mark_onehot_s1;
  reg              dec_x8_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dec_valid_s1 <= 1'b0;
    end else begin
      dec_valid_s1 <= in_valid;
    end
  end

  always @(posedge clk) begin
    if (in_valid) begin
      dec_meta_s1        <= in_meta;
      dec_line_s1        <= dec_line_s0;
      dec_syndrome0_s1   <= dec_syndrome0_s0;
      dec_syndrome1_s1   <= dec_syndrome1_s0;
      dec_mark_onehot_s1 <= dec_mark_onehot_s0;
      dec_x8_s1          <= mode_x8;
    end
  end

  // ==========================================================================
  // Stage 1: per-codeword location and the cross-check
  // ==========================================================================

  // Per codeword: match[k] when S1 = S0 * alpha^(9-k), zero when both
  // syndromes are zero, poison when the plain signature matches, and
  // marked_poison when S1 + S0 * alpha^pm = K_j * alpha^pm for the mark.
  wire [CODEWORDS*SYMS-1:0] dec_match_s1;
  wire [     CODEWORDS-1:0] dec_zero_s1;
  wire [     CODEWORDS-1:0] dec_poison_s1;
  wire [     CODEWORDS-1:0] dec_marked_poison_s1;
  wire [     CODEWORDS-1:0] dec_single_dq_s1;

  generate
    for (j = 0; j < CODEWORDS; j = j + 1) begin : g_locate
      wire [SYM_W-1:0] syndrome0 = dec_syndrome0_s1[SYM_W*j+:SYM_W];
      wire [SYM_W-1:0] syndrome1 = dec_syndrome1_s1[SYM_W*j+:SYM_W];
      wire [SYM_W*SYMS-1:0] scaled;
      wire [SYM_W*SYMS-1:0] signatures;
      reg [SYM_W-1:0] marked_scaled;
      reg [SYM_W-1:0] marked_signature;

      for (k = 0; k < SYMS; k = k + 1) begin : g_device
        localparam [SYM_W-1:0] SIGNATURE = gf_mul(POISON_S0[SYM_W*j+:SYM_W], gf_alpha_pow(SYMS - 1 - k));

        snd_gf_mul_const #(
            .FACTOR(gf_alpha_pow(SYMS - 1 - k))
        ) u_scale (
            .in_symbol (syndrome0),
            .out_symbol(scaled[SYM_W*k+:SYM_W])
        );

        assign signatures[SYM_W*k+:SYM_W] = SIGNATURE;
        assign dec_match_s1[SYMS*j+k]     = (syndrome1 == scaled[SYM_W*k+:SYM_W]);
      end

      // Mark selects one scaled S0 and one signature constant
      integer device;
      always @* begin
        marked_scaled    = {SYM_W{1'b0}};
        marked_signature = {SYM_W{1'b0}};
        for (device = 0; device < SYMS; device = device + 1) begin
          marked_scaled = marked_scaled | ({SYM_W{dec_mark_onehot_s1[device]}} & scaled[SYM_W*device+:SYM_W]);
          marked_signature = marked_signature | ({SYM_W{dec_mark_onehot_s1[device]}} & signatures[SYM_W*device+:SYM_W]);
        end
      end

      // Error value confined to one DQ
      reg single_dq;
      integer dq;
      always @* begin
        single_dq = 1'b0;
        for (dq = 0; dq < DQS_PER_NIBBLE; dq = dq + 1) begin
          single_dq = single_dq | ((syndrome0 & ~(DQ_BITS << dq)) == {SYM_W{1'b0}});
        end
      end

      assign dec_single_dq_s1[j]     = single_dq && (syndrome0 != {SYM_W{1'b0}});
      assign dec_zero_s1[j]          = (syndrome0 == {SYM_W{1'b0}}) && (syndrome1 == {SYM_W{1'b0}});
      assign dec_poison_s1[j]        = (syndrome0 == POISON_S0[SYM_W*j+:SYM_W]) && (syndrome1 == {SYM_W{1'b0}});
      assign dec_marked_poison_s1[j] = ((syndrome1 ^ marked_scaled) == marked_signature);
    end
  endgenerate

  // Cross-check: a device is agreed on when every codeword matches it.
  // A zero codeword matches every device, and a codeword with S0 = 0 and
  // S1 != 0 matches none.
  reg     [SYMS-1:0] dec_agree_s1;
  integer            codeword;
  integer            candidate;
  always @* begin
    dec_agree_s1 = {SYMS{1'b1}};
    for (codeword = 0; codeword < CODEWORDS; codeword = codeword + 1) begin
      for (candidate = 0; candidate < SYMS; candidate = candidate + 1) begin
        dec_agree_s1[candidate] = dec_agree_s1[candidate] & dec_match_s1[SYMS*codeword+candidate];
      end
    end
  end

  // Exactly one codeword is not clean, and its error lies on one DQ
  wire [CODEWORDS-1:0] dec_dirty_s1;
  wire dec_lone_s1;
  wire dec_lone_dq_s1;

  assign dec_dirty_s1 = ~dec_zero_s1;
  assign dec_lone_s1 = (dec_dirty_s1 != {CODEWORDS{1'b0}}) && ((dec_dirty_s1 & (dec_dirty_s1 - 1'b1)) == {CODEWORDS{1'b0}});
  assign dec_lone_dq_s1 = |(dec_dirty_s1 & dec_single_dq_s1);

  reg              dec_valid_s2;
  reg [META_W-1:0] dec_meta_s2;
  reg [LINE_W-1:0] dec_line_s2;
  reg [SYND_W-1:0] dec_error_s2;
  reg [  SYMS-1:0] dec_mark_onehot_s2;
  reg [  SYMS-1:0] dec_agree_s2;
  reg              dec_clean_s2;
  reg              dec_poison_s2;
  reg              dec_marked_poison_s2;
  reg              dec_x8_s2;
  reg              dec_lone_s2;
  reg              dec_lone_dq_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dec_valid_s2 <= 1'b0;
    end else begin
      dec_valid_s2 <= dec_valid_s1;
    end
  end

  always @(posedge clk) begin
    if (dec_valid_s1) begin
      dec_meta_s2          <= dec_meta_s1;
      dec_line_s2          <= dec_line_s1;
      dec_error_s2         <= dec_syndrome0_s1;
      dec_mark_onehot_s2   <= dec_mark_onehot_s1;
      dec_agree_s2         <= dec_agree_s1;
      dec_clean_s2         <= &dec_zero_s1;
      dec_poison_s2        <= &dec_poison_s1;
      dec_marked_poison_s2 <= &dec_marked_poison_s1;
      dec_x8_s2            <= dec_x8_s1;
      dec_lone_s2          <= dec_lone_s1;
      dec_lone_dq_s2       <= dec_lone_dq_s1;
    end
  end

  // ==========================================================================
  // Stage 2: status and correction
  // ==========================================================================

  wire dec_marked_s2 = |dec_mark_onehot_s2;
  wire dec_mark_pass_s2 = |(dec_agree_s2 & dec_mark_onehot_s2);

  // In x8 mode a lone bad codeword is corrected only for a single-DQ error
  wire dec_lone_refused_s2 = dec_x8_s2 && dec_lone_s2 && !dec_lone_dq_s2;

  reg [DEC_W-1:0] dec_status_s2;
  always @* begin
    if (dec_clean_s2) begin
      dec_status_s2 = DEC_CLEAN;
    end else if (dec_marked_s2) begin
      if (dec_mark_pass_s2) begin
        dec_status_s2 = DEC_CORRECTED;
      end else if (dec_marked_poison_s2) begin
        dec_status_s2 = DEC_POISON;
      end else begin
        dec_status_s2 = DEC_UE;
      end
    end else if (dec_poison_s2) begin
      dec_status_s2 = DEC_POISON;
    end else if (|dec_agree_s2 && !dec_lone_refused_s2) begin
      dec_status_s2 = DEC_CORRECTED;
    end else begin
      dec_status_s2 = DEC_UE;
    end
  end

  // The agreed device is unique unless the line is clean
  wire                dec_correct_s2 = (dec_status_s2 == DEC_CORRECTED);
  wire    [ SYMS-1:0] dec_fix_s2 = {SYMS{dec_correct_s2}} & (dec_marked_s2 ? dec_mark_onehot_s2 : dec_agree_s2);

  reg     [DEV_W-1:0] dec_nibble_s2;
  integer             index;
  always @* begin
    dec_nibble_s2 = {DEV_W{1'b0}};
    for (index = 0; index < SYMS; index = index + 1) begin
      dec_nibble_s2 = dec_nibble_s2 | ({DEV_W{dec_fix_s2[index]}} & index[DEV_W-1:0]);
    end
  end

  // x8 device of a nibble
  wire [DEV_W-1:0] dec_device_s2 = dec_x8_s2 ? (dec_nibble_s2 >> 1) : dec_nibble_s2;

  // A poisoned line leaves without its data shares, as it was stored
  wire dec_strip_s2 = (dec_status_s2 == DEC_POISON);

  // Error value S0 of codeword j into the nibbles of the fixed data device
  wire [LINE_W-1:0] dec_fixed_line_s2;
  generate
    for (j = 0; j < CODEWORDS; j = j + 1) begin : g_correct
      for (k = 0; k < DATA_DEVICES; k = k + 1) begin : g_device
        localparam [SYM_W-1:0] SHARE = {
          POISON_LINE[BEAT_DATA_W*(2*j+1)+DEV_W*k+:DEV_W], POISON_LINE[BEAT_DATA_W*(2*j)+DEV_W*k+:DEV_W]
        };

        wire [SYM_W-1:0] error = ({SYM_W{dec_fix_s2[k]}} & dec_error_s2[SYM_W*j+:SYM_W]) |
                                 ({SYM_W{dec_strip_s2}} & SHARE);

        assign dec_fixed_line_s2[BEAT_DATA_W*(2*j)+DEV_W*k+:DEV_W] =
            dec_line_s2[BEAT_DATA_W*(2*j)+DEV_W*k+:DEV_W] ^ error[DEV_W-1:0];
        assign dec_fixed_line_s2[BEAT_DATA_W*(2*j+1)+DEV_W*k+:DEV_W] =
            dec_line_s2[BEAT_DATA_W*(2*j+1)+DEV_W*k+:DEV_W] ^ error[SYM_W-1:DEV_W];
      end
    end
  endgenerate

  reg              dec_valid_s3;
  reg [META_W-1:0] dec_meta_s3;
  reg [LINE_W-1:0] dec_line_s3;
  reg [ DEC_W-1:0] dec_status_s3;
  reg [ DEV_W-1:0] dec_device_s3;
  reg              dec_marked_s3;
  reg              dec_x8_s3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dec_valid_s3 <= 1'b0;
    end else begin
      dec_valid_s3 <= dec_valid_s2;
    end
  end

  always @(posedge clk) begin
    if (dec_valid_s2) begin
      dec_meta_s3   <= dec_meta_s2;
      dec_line_s3   <= dec_fixed_line_s2;
      dec_status_s3 <= dec_status_s2;
      dec_device_s3 <= dec_device_s2;
      dec_marked_s3 <= dec_correct_s2 && dec_marked_s2;
      dec_x8_s3     <= dec_x8_s2;
    end
  end

  assign out_valid  = dec_valid_s3;
  assign out_line   = dec_line_s3;
  assign out_status = dec_status_s3;
  assign out_device = dec_device_s3;
  assign out_marked = dec_marked_s3;
  assign out_x8     = dec_x8_s3;
  assign out_meta   = dec_meta_s3;

endmodule
