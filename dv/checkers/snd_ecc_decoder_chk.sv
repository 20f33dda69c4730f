// ============================================================================
// snd_ecc_decoder_chk.sv : fixed-latency checks bound into the decoder
// ============================================================================

module snd_ecc_decoder_chk #(
    parameter META_W = 8
) (
    input wire              clk,
    input wire              rst_n,
    input wire              in_valid,
    input wire [     639:0] in_codeword,
    input wire [META_W-1:0] in_meta,
    input wire              mode_x8,
    input wire              mark_valid,
    input wire [       3:0] mark_device,
    input wire              out_valid,
    input wire [     511:0] out_line,
    input wire [       1:0] out_status,
    input wire [       3:0] out_device,
    input wire              out_marked,
    input wire              out_x8,
    input wire [META_W-1:0] out_meta
);

  // Sizes and the poison pattern of the RTL's generated table
  `include "snd_params.vh"
  `include "snd_poison.vh"

  localparam LATENCY = 3;
  localparam X8_DEVICES = 5;
  localparam CODEWORDS = 8;
  localparam BEAT_DATA_W = 32;
  localparam logic [1:0] DEC_CORRECTED = 2'd1;
  localparam logic [1:0] DEC_POISON = 2'd3;

  // ==========================================================================
  // Input history
  // ==========================================================================

  logic [LATENCY-1:0] chk_valid_q;
  logic [ META_W-1:0] chk_meta_q    [LATENCY];
  logic [      511:0] chk_raw_q     [LATENCY];
  logic               chk_marked_q  [LATENCY];
  logic [        3:0] chk_device_q  [LATENCY];
  logic               chk_x8_q      [LATENCY];

  // Raw data bits of the codeword
  logic [      511:0] chk_raw;
  always_comb begin
    for (int b = 0; b < BEATS; b++) chk_raw[BEAT_DATA_W*b+:BEAT_DATA_W] = in_codeword[BEAT_W*b+:BEAT_DATA_W];
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_valid_q <= '0;
    end else begin
      chk_valid_q <= {chk_valid_q[LATENCY-2:0], in_valid};
    end
  end

  always @(posedge clk) begin
    for (int i = LATENCY - 1; i > 0; i--) begin
      chk_meta_q[i]   <= chk_meta_q[i-1];
      chk_raw_q[i]    <= chk_raw_q[i-1];
      chk_marked_q[i] <= chk_marked_q[i-1];
      chk_device_q[i] <= chk_device_q[i-1];
      chk_x8_q[i]     <= chk_x8_q[i-1];
    end
    chk_meta_q[0]   <= in_meta;
    chk_raw_q[0]    <= chk_raw;
    chk_marked_q[0] <= mark_valid && (mark_device < DEVICES);
    chk_device_q[0] <= mark_device;
    chk_x8_q[0]     <= mode_x8;
  end

  // Nibbles of the reported device within the line, both nibbles of an
  // x8 device
  logic [511:0] chk_device_mask;
  always_comb begin
    chk_device_mask = '0;
    for (int b = 0; b < BEATS; b++) begin
      if (out_x8 && out_device < X8_DEVICES - 1) chk_device_mask[BEAT_DATA_W*b+8*out_device+:8] = 8'hff;
      if (!out_x8 && out_device < 8) chk_device_mask[BEAT_DATA_W*b+4*out_device+:4] = 4'hf;
    end
  end

  // Corrected symbol of each codeword, zero where the line is unchanged
  logic [CODEWORDS-1:0] chk_fixed_codewords;
  logic [          7:0] chk_fixed_symbol;
  always_comb begin
    logic [511:0] change;
    change = out_line ^ chk_raw_q[LATENCY-1];
    chk_fixed_codewords = '0;
    chk_fixed_symbol = 8'h00;
    for (int j = 0; j < CODEWORDS; j++) begin
      logic [7:0] symbol;
      symbol = 8'h00;
      for (int nibble = 0; nibble < 8; nibble++) begin
        symbol |= {change[BEAT_DATA_W*(2*j+1)+4*nibble+:4], change[BEAT_DATA_W*(2*j)+4*nibble+:4]};
      end
      chk_fixed_codewords[j] = symbol != 8'h00;
      chk_fixed_symbol |= symbol;
    end
  end

  // Bits q and q+4 of one DQ q
  function automatic logic single_dq(input logic [7:0] value);
    logic found;
    found = 1'b0;
    for (int dq = 0; dq < 4; dq++) found |= value != 8'h00 && (value & ~(8'h11 << dq)) == 8'h00;
    return found;
  endfunction

  // ==========================================================================
  // Latency and meta
  // ==========================================================================

  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |-> !out_valid)
  else $error("decoder out_valid in reset");

  a_fixed_latency :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid == chk_valid_q[LATENCY-1])
  else $error("decoder result not exactly %0d cycles after its codeword", LATENCY);

  a_meta_carried :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> out_meta == chk_meta_q[LATENCY-1])
  else $error("decoder meta not carried with its codeword");

  a_mode_carried :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> out_x8 == chk_x8_q[LATENCY-1])
  else $error("decoder out_x8 not the mode sampled with its codeword");

  a_outputs_known :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid |-> !$isunknown({out_line, out_status, out_device, out_marked, out_x8, out_meta}))
  else $error("decoder output unknown while valid");

  // ==========================================================================
  // Status fields
  // ==========================================================================

  a_device_range :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> out_device < (out_x8 ? X8_DEVICES : DEVICES))
  else $error("decoder device %0d out of range, x8 %0d", out_device, out_x8);

  a_fields_uncorrected :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && out_status != DEC_CORRECTED |-> out_device == 4'd0 && !out_marked)
  else $error("decoder device or marked flag set without a correction");

  a_marked_device :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && out_marked |-> chk_marked_q[LATENCY-1] &&
      out_device == (out_x8 ? chk_device_q[LATENCY-1] >> 1 : chk_device_q[LATENCY-1]))
  else $error("decoder marked correction not on the marked device");

  a_marked_only :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && out_status == DEC_CORRECTED && chk_marked_q[LATENCY-1] |-> out_marked)
  else $error("decoder corrected an unmarked device while a mark was set");

  // ==========================================================================
  // Line
  // ==========================================================================

  // Poisoned line without its data shares
  wire [511:0] chk_stored = chk_raw_q[LATENCY-1] ^ POISON_LINE;

  a_raw_line :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && out_status != DEC_CORRECTED && out_status != DEC_POISON |-> out_line == chk_raw_q[LATENCY-1])
  else $error("decoder changed the line without a correction");

  a_poison_line :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && out_status == DEC_POISON |-> out_line == chk_stored)
  else $error("decoder did not strip the poison shares of the data devices");

  a_fix_on_device :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && out_status == DEC_CORRECTED |-> ((out_line ^ chk_raw_q[LATENCY-1]) & ~chk_device_mask) == '0)
  else $error("decoder changed nibbles outside device %0d", out_device);

  // In x8 mode an unmarked correction of a single codeword must lie on one DQ.
  // A correction of a check device leaves the line unchanged, so only data
  // devices are seen here.
  a_x8_lone_single_dq :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && out_x8 && out_status == DEC_CORRECTED && !out_marked && $onehot(chk_fixed_codewords)
      |-> single_dq(chk_fixed_symbol))
  else $error("decoder corrected one codeword in x8 mode with an error value %02x off one DQ", chk_fixed_symbol);

endmodule
