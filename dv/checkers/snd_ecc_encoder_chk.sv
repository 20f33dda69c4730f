// ============================================================================
// snd_ecc_encoder_chk.sv : latency and codeword checks bound into the encoder
// ============================================================================

module snd_ecc_encoder_chk #(
    parameter META_W = 8
) (
    input wire              clk,
    input wire              rst_n,
    input wire              in_valid,
    input wire [     511:0] in_line,
    input wire              in_poison,
    input wire [META_W-1:0] in_meta,
    input wire              out_valid,
    input wire [     639:0] out_codeword,
    input wire [META_W-1:0] out_meta
);

  // Sizes and the poison pattern of the RTL's generated table
  `include "snd_params.vh"
  `include "snd_poison.vh"

  localparam CODEWORDS = 8;
  localparam BEAT_DATA_W = 32;

  // Field arithmetic of the code, written apart from the RTL helpers
  function automatic logic [7:0] times_alpha(input logic [7:0] value, input int power);
    logic [7:0] result;
    result = value;
    for (int i = 0; i < power; i++) result = {result[6:0], 1'b0} ^ (result[7] ? 8'h1d : 8'h00);
    return result;
  endfunction

  function automatic logic [7:0] symbol(input logic [639:0] codeword, input int j, input int device);
    return {codeword[BEAT_W*(2*j+1)+4*device+:4], codeword[BEAT_W*(2*j)+4*device+:4]};
  endfunction

  // Every codeword clean, or every codeword with the poison signature
  // S0 = alpha^j + alpha^(j+1) and S1 = 0
  function automatic logic [1:0] classify(input logic [639:0] codeword);
    logic clean;
    logic poison;
    clean  = 1'b1;
    poison = 1'b1;
    for (int j = 0; j < CODEWORDS; j++) begin
      logic [7:0] s0;
      logic [7:0] s1;
      s0 = 8'h00;
      s1 = 8'h00;
      for (int k = 0; k < DEVICES; k++) begin
        s0 = s0 ^ symbol(codeword, j, k);
        s1 = s1 ^ times_alpha(symbol(codeword, j, k), DEVICES - 1 - k);
      end
      clean  = clean && s0 == 8'h00 && s1 == 8'h00;
      poison = poison && s0 == (times_alpha(8'h01, j) ^ times_alpha(8'h01, j + 1)) && s1 == 8'h00;
    end
    return {poison, clean};
  endfunction

  // ==========================================================================
  // Input history
  // ==========================================================================

  logic              chk_valid_q;
  logic [META_W-1:0] chk_meta_q;
  logic [     511:0] chk_line_q;
  logic              chk_poison_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_valid_q <= 1'b0;
    end else begin
      chk_valid_q <= in_valid;
    end
  end

  always @(posedge clk) begin
    chk_meta_q   <= in_meta;
    chk_line_q   <= in_line;
    chk_poison_q <= in_poison;
  end

  // Data devices of the codeword, and the line as the encoder must place it
  logic [511:0] chk_data;
  logic [511:0] chk_placed;
  always_comb begin
    for (int b = 0; b < BEATS; b++) chk_data[BEAT_DATA_W*b+:BEAT_DATA_W] = out_codeword[BEAT_W*b+:BEAT_DATA_W];
    chk_placed = chk_poison_q ? chk_line_q ^ POISON_LINE : chk_line_q;
  end

  wire [1:0] chk_class = classify(out_codeword);

  // ==========================================================================
  // Assertions
  // ==========================================================================

  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |-> !out_valid)
  else $error("encoder out_valid in reset");

  a_fixed_latency :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid == chk_valid_q)
  else $error("encoder codeword not exactly one cycle after its line");

  a_outputs_known :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> !$isunknown({out_codeword, out_meta}))
  else $error("encoder output unknown while valid");

  a_meta_carried :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> out_meta == chk_meta_q)
  else $error("encoder meta not carried with its line");

  a_data_in_place :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> chk_data == chk_placed)
  else $error("encoder data devices do not carry the line and its poison shares");

  // Written codewords decode clean, or are written poisoned
  a_clean_codeword :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid && !chk_poison_q |-> chk_class == 2'b01)
  else $error("encoder wrote a clean line that does not decode clean");

  a_poison_codeword :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid && chk_poison_q |-> chk_class == 2'b10)
  else $error("encoder wrote a poisoned line without the poison signature");

endmodule
