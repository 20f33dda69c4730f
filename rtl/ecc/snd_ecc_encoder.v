// ============================================================================
// snd_ecc_encoder.v : RS(10,8) line encoder with poison pattern
// ============================================================================

module snd_ecc_encoder #(
    parameter META_W = 8
) (
    clk,
    rst_n,
    in_valid,
    in_line,
    in_poison,
    in_meta,
    out_valid,
    out_codeword,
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

  // Line in
  input wire in_valid;
  input wire [LINE_W-1:0] in_line;
  input wire in_poison;
  input wire [META_W-1:0] in_meta;

  // Codeword out
  output wire out_valid;
  output wire [CW_W-1:0] out_codeword;
  output wire [META_W-1:0] out_meta;

  localparam DATA_DEVICES = SYMS - 2;
  localparam BEAT_DATA_W = DATA_DEVICES * DEV_W;
  localparam CHECK8_LSB = BEAT_DATA_W;
  localparam CHECK9_LSB = BEAT_DATA_W + DEV_W;

  // Check symbols as linear maps of the data: with A the sum of the data
  // symbols and B their sum weighted by alpha^position, device 8 (x^1) is
  // (A + B) / (1 + alpha) and device 9 (x^0) is A plus device 8.
  localparam [SYM_W-1:0] INV_ONE_PLUS_ALPHA = gf_inverse(8'h03);

  wire [CW_W-1:0] enc_clean_s0;
  wire [CW_W-1:0] enc_codeword_s0;

  genvar j;
  genvar k;
  generate
    for (j = 0; j < CODEWORDS; j = j + 1) begin : g_codeword
      wire [SYM_W*DATA_DEVICES-1:0] dev8_terms;
      wire [SYM_W*DATA_DEVICES-1:0] dev9_terms;
      reg  [             SYM_W-1:0] dev8_symbol;
      reg  [             SYM_W-1:0] dev9_symbol;

      // Weighted data symbols
      for (k = 0; k < DATA_DEVICES; k = k + 1) begin : g_device
        localparam [SYM_W-1:0] WEIGHT = gf_alpha_pow(SYMS - 1 - k);
        localparam [SYM_W-1:0] DEV8_FACTOR = gf_mul(8'h01 ^ WEIGHT, INV_ONE_PLUS_ALPHA);
        localparam [SYM_W-1:0] DEV9_FACTOR = gf_mul(8'h02 ^ WEIGHT, INV_ONE_PLUS_ALPHA);

        wire [SYM_W-1:0] data_symbol;
        assign data_symbol = {in_line[BEAT_DATA_W*(2*j+1)+DEV_W*k+:DEV_W], in_line[BEAT_DATA_W*(2*j)+DEV_W*k+:DEV_W]};

        snd_gf_mul_const #(
            .FACTOR(DEV8_FACTOR)
        ) u_dev8_term (
            .in_symbol (data_symbol),
            .out_symbol(dev8_terms[SYM_W*k+:SYM_W])
        );

        snd_gf_mul_const #(
            .FACTOR(DEV9_FACTOR)
        ) u_dev9_term (
            .in_symbol (data_symbol),
            .out_symbol(dev9_terms[SYM_W*k+:SYM_W])
        );
      end

      // Check symbols
      integer term;
      always @* begin
        dev8_symbol = {SYM_W{1'b0}};
        dev9_symbol = {SYM_W{1'b0}};
        for (term = 0; term < DATA_DEVICES; term = term + 1) begin
          dev8_symbol = dev8_symbol ^ dev8_terms[SYM_W*term+:SYM_W];
          dev9_symbol = dev9_symbol ^ dev9_terms[SYM_W*term+:SYM_W];
        end
      end

      // Beats 2j and 2j+1
      assign enc_clean_s0[BEAT_W*(2*j)+:BEAT_DATA_W]        = in_line[BEAT_DATA_W*(2*j)+:BEAT_DATA_W];
      assign enc_clean_s0[BEAT_W*(2*j)+CHECK8_LSB+:DEV_W]   = dev8_symbol[DEV_W-1:0];
      assign enc_clean_s0[BEAT_W*(2*j)+CHECK9_LSB+:DEV_W]   = dev9_symbol[DEV_W-1:0];
      assign enc_clean_s0[BEAT_W*(2*j+1)+:BEAT_DATA_W]      = in_line[BEAT_DATA_W*(2*j+1)+:BEAT_DATA_W];
      assign enc_clean_s0[BEAT_W*(2*j+1)+CHECK8_LSB+:DEV_W] = dev8_symbol[SYM_W-1:DEV_W];
      assign enc_clean_s0[BEAT_W*(2*j+1)+CHECK9_LSB+:DEV_W] = dev9_symbol[SYM_W-1:DEV_W];
    end
  endgenerate

  // Poison shares on top of the clean codeword
  assign enc_codeword_s0 = enc_clean_s0 ^ ({CW_W{in_poison}} & POISON_CODEWORD);

  // Output register
  reg              enc_valid_q;
  reg [  CW_W-1:0] enc_codeword_q;
  reg [META_W-1:0] enc_meta_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enc_valid_q <= 1'b0;
    end else begin
      enc_valid_q <= in_valid;
    end
  end

  always @(posedge clk) begin
    if (in_valid) begin
      enc_codeword_q <= enc_codeword_s0;
      enc_meta_q     <= in_meta;
    end
  end

  assign out_valid    = enc_valid_q;
  assign out_codeword = enc_codeword_q;
  assign out_meta     = enc_meta_q;

endmodule
