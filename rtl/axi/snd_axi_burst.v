// ============================================================================
// snd_axi_burst.v : next beat address of an AXI4 burst
// ============================================================================

module snd_axi_burst (
    input  wire [39:0] burst_addr,
    input  wire [ 2:0] burst_size,
    input  wire [ 7:0] burst_len,
    input  wire [ 1:0] burst_type,
    output wire [39:0] burst_next
);

  `include "snd_params.vh"

  localparam BURST_FIXED = 2'd0;
  localparam BURST_WRAP = 2'd2;
  localparam SIZE_MAX = 3'd6;
  localparam STEP_W = OFFSET_W + 1;
  localparam WRAP_W = OFFSET_W + 4;

  // Sizes above the bus width are taken as one whole line
  wire [2:0] size = (burst_size > SIZE_MAX) ? SIZE_MAX : burst_size;
  wire [STEP_W-1:0] step = {{(STEP_W - 1) {1'b0}}, 1'b1} << size;
  wire [OFFSET_W-1:0] size_mask = ~({OFFSET_W{1'b1}} << size);

  // Incrementing address from the aligned start
  wire [ADDR_W-1:0] aligned = {burst_addr[ADDR_W-1:OFFSET_W], burst_addr[OFFSET_W-1:0] & ~size_mask};
  wire [ADDR_W-1:0] incr = aligned + {{(ADDR_W - STEP_W) {1'b0}}, step};

  // Wrap inside size times length bytes
  wire wrap_len_ok = (burst_len == 8'd1) || (burst_len == 8'd3) || (burst_len == 8'd7) || (burst_len == 8'd15);
  wire [WRAP_W-1:0] wrap_mask = ({{(WRAP_W - 4) {1'b0}}, burst_len[3:0]} << size) | {4'd0, size_mask};
  wire [WRAP_W-1:0] wrap_low = (burst_addr[WRAP_W-1:0] & ~wrap_mask) | (incr[WRAP_W-1:0] & wrap_mask);
  wire [ADDR_W-1:0] wrapped = {burst_addr[ADDR_W-1:WRAP_W], wrap_low};

  // A WRAP of an illegal length is treated as INCR, and so is the reserved type
  assign burst_next = (burst_type == BURST_FIXED) ? burst_addr :
      ((burst_type == BURST_WRAP) && wrap_len_ok) ? wrapped : incr;

endmodule
