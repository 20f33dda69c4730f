// ============================================================================
// snd_merge.v : lane extract, lane and strobe merge into a line
// ============================================================================

module snd_merge (
    line,
    offset,
    size,
    enable,
    result,
    write_sel,
    write_data,
    write_strb,
    old_value,
    lane_mask,
    new_line
);

  `include "snd_params.vh"
  `include "snd_ops.vh"

  input wire [LINE_W-1:0] line;
  input wire [OFFSET_W-1:0] offset;
  input wire [SIZE_W-1:0] size;
  input wire enable;

  // Atomic result, right-aligned
  input wire [OPND_W-1:0] result;

  // Write data and strobes, used instead of the result when write_sel is set
  input wire write_sel;
  input wire [LINE_W-1:0] write_data;
  input wire [STRB_W-1:0] write_strb;

  output wire [OPND_W-1:0] old_value;
  output wire [STRB_W-1:0] lane_mask;
  output wire [LINE_W-1:0] new_line;

  localparam LANES = LINE_BYTES / LANE_BYTES;
  localparam LANE_W = 8 * LANE_BYTES;
  localparam LANE_SEL_W = 2;
  localparam BYTE_SEL_W = 4;

  wire [LANE_SEL_W-1:0] mg_lane = offset[OFFSET_W-1:BYTE_SEL_W];
  wire [BYTE_SEL_W-1:0] mg_byte = offset[BYTE_SEL_W-1:0];

  // ==========================================================================
  // Byte mask within the lane
  // ==========================================================================

  // Size and the low address bits pick the bytes. Offsets are aligned to the
  // size, so the mask never leaves its lane.
  wire [LANE_BYTES-1:0] mg_within = (size == SIZE_4)  ? 16'h000f << {mg_byte[3:2], 2'b00} :
                                    (size == SIZE_8)  ? 16'h00ff << {mg_byte[3], 3'b000} :
                                    (size == SIZE_16) ? 16'hffff : {LANE_BYTES{1'b0}};

  wire [LANES-1:0] mg_lane_hot = {{(LANES - 1) {1'b0}}, 1'b1} << mg_lane;

  genvar l;
  generate
    for (l = 0; l < LANES; l = l + 1) begin : g_lane_mask
      assign lane_mask[l*LANE_BYTES+:LANE_BYTES] = mg_lane_hot[l] ? mg_within : {LANE_BYTES{1'b0}};
    end
  endgenerate

  // ==========================================================================
  // Old value, right-aligned
  // ==========================================================================

  wire [LANE_W-1:0] mg_lane_data = line[mg_lane*LANE_W+:LANE_W];
  wire [LANE_W-1:0] mg_shifted = mg_lane_data >> {mg_byte, 3'b000};

  assign old_value = (size == SIZE_4) ? {{(LANE_W - 32) {1'b0}}, mg_shifted[31:0]} :
                     (size == SIZE_8) ? {{(LANE_W - 64) {1'b0}}, mg_shifted[63:0]} : mg_shifted;

  // ==========================================================================
  // Result replicated across the lane, then across the line
  // ==========================================================================

  wire [LANE_W-1:0] mg_rep = (size == SIZE_4) ? {4{result[31:0]}} : (size == SIZE_8) ? {2{result[63:0]}} : result;

  // ==========================================================================
  // Byte merge
  // ==========================================================================

  wire [LINE_W-1:0] mg_data = write_sel ? write_data : {LANES{mg_rep}};
  wire [STRB_W-1:0] mg_mask = enable ? (write_sel ? write_strb : lane_mask) : {STRB_W{1'b0}};

  genvar n;
  generate
    for (n = 0; n < STRB_W; n = n + 1) begin : g_byte
      assign new_line[8*n+:8] = mg_mask[n] ? mg_data[8*n+:8] : line[8*n+:8];
    end
  endgenerate

endmodule
