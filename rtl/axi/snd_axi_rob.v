// ============================================================================
// snd_axi_rob.v : read reorder buffer bank of one pipeline
// ============================================================================

module snd_axi_rob (
    input wire clk,
    input wire rst_n,

    // Slot allocation
    output wire       rob_free_valid,
    output wire [6:0] rob_free_slot,
    input  wire       rob_alloc,

    // Next beat links
    input  wire       rob_link_wr,
    input  wire [6:0] rob_link_wr_slot,
    input  wire [7:0] rob_link_wr_next,
    input  wire [6:0] rob_link_rd_slot,
    output wire [7:0] rob_link_rd_next,

    // Line fill from the pipeline
    input wire         rob_fill_valid,
    input wire [  6:0] rob_fill_slot,
    input wire [511:0] rob_fill_data,
    input wire         rob_fill_poison,
    input wire         rob_fill_error,

    // Fill state of one slot
    input  wire [6:0] rob_look_slot,
    output wire       rob_look_filled,

    // Read out and release
    input  wire         rob_rd_en,
    input  wire [  6:0] rob_rd_slot,
    output wire         rob_rd_poison,
    output wire         rob_rd_error,
    output wire [511:0] rob_rd_data
);

  `include "snd_params.vh"

  localparam REF_W = ROB_W + 1;

  reg     [ROB_SLOTS-1:0] rob_busy_q;
  reg     [ROB_SLOTS-1:0] rob_filled_q;
  reg     [ROB_SLOTS-1:0] rob_poison_q;
  reg     [ROB_SLOTS-1:0] rob_error_q;
  reg     [    REF_W-1:0] rob_link_q     [0:ROB_SLOTS-1];

  wire    [ROB_SLOTS-1:0] rob_alloc_hot;
  wire    [ROB_SLOTS-1:0] rob_fill_hot;
  wire    [ROB_SLOTS-1:0] rob_rd_hot;

  // ==========================================================================
  // Free slot
  // ==========================================================================

  reg     [    ROB_W-1:0] rob_first_free;
  integer                 i;

  always @(*) begin
    rob_first_free = {ROB_W{1'b0}};
    for (i = ROB_SLOTS - 1; i >= 0; i = i - 1) begin
      if (!rob_busy_q[i]) begin
        rob_first_free = i[ROB_W-1:0];
      end
    end
  end

  assign rob_free_valid = ~&rob_busy_q;
  assign rob_free_slot  = rob_first_free;

  // ==========================================================================
  // Slot state
  // ==========================================================================

  genvar s;
  generate
    for (s = 0; s < ROB_SLOTS; s = s + 1) begin : g_slot
      assign rob_alloc_hot[s] = rob_alloc && (rob_first_free == s);
      assign rob_fill_hot[s]  = rob_fill_valid && (rob_fill_slot == s);
      assign rob_rd_hot[s]    = rob_rd_en && (rob_rd_slot == s);
    end
  endgenerate

  // A slot is released when its line is read out, so it can be allocated
  // again while the beat still waits in the R output queue.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rob_busy_q   <= {ROB_SLOTS{1'b0}};
      rob_filled_q <= {ROB_SLOTS{1'b0}};
    end else begin
      rob_busy_q   <= (rob_busy_q | rob_alloc_hot) & ~rob_rd_hot;
      rob_filled_q <= (rob_filled_q | rob_fill_hot) & ~rob_rd_hot;
    end
  end

  // Response flags
  always @(posedge clk) begin
    if (rob_fill_valid) begin
      rob_poison_q[rob_fill_slot] <= rob_fill_poison;
      rob_error_q[rob_fill_slot]  <= rob_fill_error;
    end
  end

  // Links
  always @(posedge clk) begin
    if (rob_link_wr) begin
      rob_link_q[rob_link_wr_slot] <= rob_link_wr_next;
    end
  end

  // ==========================================================================
  // Lookups
  // ==========================================================================

  // Views padded to the whole slot index range, so that no read can pass the
  // end of an array. Slots from ROB_SLOTS up are never allocated.
  localparam SLOT_SPACE = 1 << ROB_W;

  wire [SLOT_SPACE-1:0] rob_filled_view = {{(SLOT_SPACE - ROB_SLOTS) {1'b0}}, rob_filled_q};
  wire [SLOT_SPACE-1:0] rob_poison_view = {{(SLOT_SPACE - ROB_SLOTS) {1'b0}}, rob_poison_q};
  wire [SLOT_SPACE-1:0] rob_error_view = {{(SLOT_SPACE - ROB_SLOTS) {1'b0}}, rob_error_q};
  wire [     REF_W-1:0] rob_link_view                                                       [0:SLOT_SPACE-1];

  genvar v;
  generate
    for (v = 0; v < SLOT_SPACE; v = v + 1) begin : g_view
      if (v < ROB_SLOTS) begin : g_used
        assign rob_link_view[v] = rob_link_q[v];
      end else begin : g_pad
        assign rob_link_view[v] = {REF_W{1'b0}};
      end
    end
  endgenerate

  assign rob_link_rd_next = rob_link_view[rob_link_rd_slot];

  // A fill in this cycle counts, because the burst may advance onto it now
  assign rob_look_filled  = rob_filled_view[rob_look_slot] || (rob_fill_valid && (rob_fill_slot == rob_look_slot));

  assign rob_rd_poison    = rob_poison_view[rob_rd_slot];
  assign rob_rd_error     = rob_error_view[rob_rd_slot];

  // ==========================================================================
  // Line data
  // ==========================================================================

  snd_ram_1r1w #(
      .DEPTH (ROB_SLOTS),
      .WIDTH (LINE_W),
      .MASK_W(1),
      .ADDR_W(ROB_W)
  ) u_data (
      .clk    (clk),
      .wr_en  (rob_fill_valid),
      .wr_addr(rob_fill_slot),
      .wr_data(rob_fill_data),
      .wr_mask(1'b1),
      .rd_en  (rob_rd_en),
      .rd_addr(rob_rd_slot),
      .rd_data(rob_rd_data)
  );

endmodule
