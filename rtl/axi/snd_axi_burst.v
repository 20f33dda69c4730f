// ============================================================================
// snd_axi_burst.v : next beat address of an AXI4 burst
// ============================================================================

module snd_axi_burst (
    burst_addr,
    burst_size,
    burst_len,
    burst_type,
    burst_next
);

  `include "snd_params.vh"
  `include "snd_ops.vh"

  input wire [ADDR_W-1:0] burst_addr;
  input wire [AXI_SIZE_W-1:0] burst_size;
  input wire [AXI_LEN_W-1:0] burst_len;
  input wire [AXI_BURST_W-1:0] burst_type;
  output wire [ADDR_W-1:0] burst_next;

  localparam [AXI_SIZE_W-1:0] SIZE_MAX = OFFSET_W;
  localparam STEP_W = OFFSET_W + 1;
  localparam WRAP_LEN_W = 4;
  localparam WRAP_W = OFFSET_W + WRAP_LEN_W;

  // Legal WRAP lengths, AWLEN or ARLEN of 2, 4, 8 and 16 beats
  localparam [AXI_LEN_W-1:0] WRAP_2 = 1;
  localparam [AXI_LEN_W-1:0] WRAP_4 = 3;
  localparam [AXI_LEN_W-1:0] WRAP_8 = 7;
  localparam [AXI_LEN_W-1:0] WRAP_16 = 15;

  // Sizes above the bus width are taken as one whole line
  wire [AXI_SIZE_W-1:0] size = (burst_size > SIZE_MAX) ? SIZE_MAX : burst_size;
  wire [STEP_W-1:0] step = {{(STEP_W - 1) {1'b0}}, 1'b1} << size;
  wire [OFFSET_W-1:0] size_mask = ~({OFFSET_W{1'b1}} << size);

  // Incrementing address from the aligned start
  wire [ADDR_W-1:0] aligned = {burst_addr[ADDR_W-1:OFFSET_W], burst_addr[OFFSET_W-1:0] & ~size_mask};
  wire [ADDR_W-1:0] incr = aligned + {{(ADDR_W - STEP_W) {1'b0}}, step};

  // Wrap inside size times length bytes
  wire wrap_len_ok = (burst_len == WRAP_2) || (burst_len == WRAP_4) || (burst_len == WRAP_8) || (burst_len == WRAP_16);
  wire [WRAP_W-1:0] wrap_beats = {{(WRAP_W - WRAP_LEN_W) {1'b0}}, burst_len[WRAP_LEN_W-1:0]};
  wire [WRAP_W-1:0] wrap_mask = (wrap_beats << size) | {{WRAP_LEN_W{1'b0}}, size_mask};
  wire [WRAP_W-1:0] wrap_low = (burst_addr[WRAP_W-1:0] & ~wrap_mask) | (incr[WRAP_W-1:0] & wrap_mask);
  wire [ADDR_W-1:0] wrapped = {burst_addr[ADDR_W-1:WRAP_W], wrap_low};

  // A WRAP of an illegal length is treated as INCR, and so is the reserved type
  assign burst_next = (burst_type == BURST_FIXED) ? burst_addr :
      ((burst_type == BURST_WRAP) && wrap_len_ok) ? wrapped : incr;

endmodule
