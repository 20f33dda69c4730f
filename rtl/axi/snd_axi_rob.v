// ============================================================================
// snd_axi_rob.v : read reorder buffer bank of one pipeline
// ============================================================================

module snd_axi_rob (
    clk,
    rst_n,
    rob_free_valid,
    rob_free_slot,
    rob_alloc,
    rob_alloc_id,
    rob_alloc_last,
    rob_alloc_head,
    rob_tail_id,
    rob_tail_hit,
    rob_tail_leaving,
    rob_link_wr,
    rob_link_next,
    rob_head_set,
    rob_head_slot,
    rob_fill_valid,
    rob_fill_slot,
    rob_fill_data,
    rob_fill_poison,
    rob_fill_error,
    rob_fill_keep,
    rob_back_valid,
    rob_back_slot,
    rob_back_data,
    rob_issue_valid,
    rob_issue_go,
    rob_issue_id,
    rob_issue_last,
    rob_issue_poison,
    rob_issue_error,
    rob_issue_linked,
    rob_issue_next,
    rob_rd_data
);

  `include "snd_params.vh"

  input wire clk;
  input wire rst_n;

  // Slot allocation
  output wire rob_free_valid;
  output wire [ROB_W-1:0] rob_free_slot;
  input wire rob_alloc;
  input wire [AXI_ID_W-1:0] rob_alloc_id;
  input wire rob_alloc_last;
  input wire rob_alloc_head;

  // Youngest beat of an ID and its link to a newer beat
  input wire [AXI_ID_W-1:0] rob_tail_id;
  output wire rob_tail_hit;
  output wire rob_tail_leaving;
  input wire rob_link_wr;
  input wire [ROB_REF_W-1:0] rob_link_next;

  // Head hand-off from the beat before
  input wire rob_head_set;
  input wire [ROB_W-1:0] rob_head_slot;

  // Line fill from the pipeline
  input wire rob_fill_valid;
  input wire [ROB_W-1:0] rob_fill_slot;
  input wire [LINE_W-1:0] rob_fill_data;
  input wire rob_fill_poison;
  input wire rob_fill_error;
  input wire rob_fill_keep;

  // Read-back of a kept line
  input wire rob_back_valid;
  input wire [ROB_W-1:0] rob_back_slot;
  output wire [LINE_W-1:0] rob_back_data;

  // R issue
  output wire rob_issue_valid;
  input wire rob_issue_go;
  output wire [AXI_ID_W-1:0] rob_issue_id;
  output wire rob_issue_last;
  output wire rob_issue_poison;
  output wire rob_issue_error;
  output wire rob_issue_linked;
  output wire [ROB_REF_W-1:0] rob_issue_next;
  output wire [LINE_W-1:0] rob_rd_data;


  integer                 i;

  // Slot state. A head slot holds the oldest beat of its ID that is not yet
  // on R, and a tail slot the youngest. A kept slot holds a line that its
  // pipeline has still to read back.
  reg     [ROB_SLOTS-1:0] rob_busy_q;
  reg     [ROB_SLOTS-1:0] rob_filled_q;
  reg     [ROB_SLOTS-1:0] rob_head_q;
  reg     [ROB_SLOTS-1:0] rob_tail_q;
  reg     [ROB_SLOTS-1:0] rob_last_q;
  reg     [ROB_SLOTS-1:0] rob_poison_q;
  reg     [ROB_SLOTS-1:0] rob_error_q;
  reg     [ROB_SLOTS-1:0] rob_kept_q;
  reg     [ AXI_ID_W-1:0] rob_id_q       [0:ROB_SLOTS-1];
  reg     [ROB_REF_W-1:0] rob_link_q     [0:ROB_SLOTS-1];

  wire    [ROB_SLOTS-1:0] rob_alloc_hot;
  wire    [ROB_SLOTS-1:0] rob_fill_hot;
  wire    [ROB_SLOTS-1:0] rob_head_hot;
  wire    [ROB_SLOTS-1:0] rob_head_now;
  reg     [ROB_SLOTS-1:0] rob_hand_q;
  wire    [ROB_SLOTS-1:0] rob_tail_match;
  wire    [ROB_SLOTS-1:0] rob_link_hot;
  wire    [ROB_SLOTS-1:0] rob_grant;
  wire    [ROB_SLOTS-1:0] rob_rd_hot;
  wire    [ROB_SLOTS-1:0] rob_keep_hot;
  wire    [ROB_SLOTS-1:0] rob_back_hot;

  // ==========================================================================
  // Free slot
  // ==========================================================================

  // Lowest free slot, one-hot from a prefix OR of log depth over the free
  // flags, so that an allocation needs no decode of the slot number
  localparam PREFIX_LEVELS = $clog2(ROB_SLOTS);

  genvar level;
  generate
    for (level = 0; level <= PREFIX_LEVELS; level = level + 1) begin : g_free
      wire [ROB_SLOTS-1:0] upto;
      if (level == 0) begin : g_leaf
        assign upto = ~(rob_busy_q | rob_kept_q);
      end else begin : g_node
        localparam SPAN = 1 << (level - 1);
        assign upto = g_free[level-1].upto | (g_free[level-1].upto << SPAN);
      end
    end
  endgenerate

  wire [ROB_SLOTS-1:0] rob_free_upto = g_free[PREFIX_LEVELS].upto;
  wire [ROB_SLOTS-1:0] rob_free_hot = ~(rob_busy_q | rob_kept_q) & ~{rob_free_upto[ROB_SLOTS-2:0], 1'b0};
  reg  [    ROB_W-1:0] rob_first_free;

  always @(*) begin
    rob_first_free = {ROB_W{1'b0}};
    for (i = 0; i < ROB_SLOTS; i = i + 1) begin
      rob_first_free = rob_first_free | (rob_free_hot[i] ? i[ROB_W-1:0] : {ROB_W{1'b0}});
    end
  end

  assign rob_free_valid = rob_free_upto[ROB_SLOTS-1];
  assign rob_free_slot  = rob_first_free;

  // ==========================================================================
  // R issue
  // ==========================================================================

  // A hand-off is decoded and registered, and counts as a head in the next
  // cycle. The grant and link read in front of it then end at these flops,
  // not at the head flags of every slot.
  assign rob_head_now   = rob_head_q | rob_hand_q;

  wire [ROB_SLOTS-1:0] rob_eligible = rob_busy_q & rob_filled_q & rob_head_now;
  wire                 rob_rd_en = rob_issue_go && rob_issue_valid;
  reg  [    ROB_W-1:0] rob_rd_slot;
  reg  [ AXI_ID_W-1:0] rob_grant_id;
  reg  [ROB_REF_W-1:0] rob_grant_next;

  assign rob_rd_hot = rob_rd_en ? rob_grant : {ROB_SLOTS{1'b0}};

  // Round-robin grant: the lowest eligible slot above the last grant, else
  // the lowest eligible slot. Both searches are prefix ORs of log depth, so
  // the grant does not wait on a borrow through every slot.
  reg  [ROB_SLOTS-1:0] rob_above_q;
  wire [ROB_SLOTS-1:0] rob_upper_req = rob_eligible & rob_above_q;

  generate
    for (level = 0; level <= PREFIX_LEVELS; level = level + 1) begin : g_prefix
      wire [ROB_SLOTS-1:0] upper;
      wire [ROB_SLOTS-1:0] any;
      if (level == 0) begin : g_leaf
        assign upper = rob_upper_req;
        assign any   = rob_eligible;
      end else begin : g_node
        localparam SPAN = 1 << (level - 1);
        assign upper = g_prefix[level-1].upper | (g_prefix[level-1].upper << SPAN);
        assign any   = g_prefix[level-1].any | (g_prefix[level-1].any << SPAN);
      end
    end
  endgenerate

  wire [ROB_SLOTS-1:0] rob_upper_upto = g_prefix[PREFIX_LEVELS].upper;
  wire [ROB_SLOTS-1:0] rob_any_upto = g_prefix[PREFIX_LEVELS].any;
  wire [ROB_SLOTS-1:0] rob_upper_before = {rob_upper_upto[ROB_SLOTS-2:0], 1'b0};
  wire [ROB_SLOTS-1:0] rob_any_before = {rob_any_upto[ROB_SLOTS-2:0], 1'b0};
  wire                 rob_upper_found = rob_upper_upto[ROB_SLOTS-1];

  // No beat is offered in a read-back cycle, because the read-back holds the
  // RAM read port. The R selection then takes the other bank's beat.
  assign rob_issue_valid = rob_any_upto[ROB_SLOTS-1] && !rob_back_valid;
  assign rob_grant       = rob_upper_found ? (rob_upper_req & ~rob_upper_before) : (rob_eligible & ~rob_any_before);

  // Slots above the grant, where the next search starts
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rob_above_q <= {ROB_SLOTS{1'b0}};
    end else if (rob_rd_en) begin
      rob_above_q <= rob_upper_found ? rob_upper_before : rob_any_before;
    end
  end

  // Granted slot, read out as an AND-OR over the one-hot grant
  always @(*) begin
    rob_rd_slot    = {ROB_W{1'b0}};
    rob_grant_id   = {AXI_ID_W{1'b0}};
    rob_grant_next = {ROB_REF_W{1'b0}};
    for (i = 0; i < ROB_SLOTS; i = i + 1) begin
      rob_rd_slot    = rob_rd_slot | (rob_grant[i] ? i[ROB_W-1:0] : {ROB_W{1'b0}});
      rob_grant_id   = rob_grant_id | ({AXI_ID_W{rob_grant[i]}} & rob_id_q[i]);
      rob_grant_next = rob_grant_next | ({ROB_REF_W{rob_grant[i]}} & rob_link_q[i]);
    end
  end

  assign rob_issue_id     = rob_grant_id;
  assign rob_issue_last   = |(rob_grant & rob_last_q);
  assign rob_issue_poison = |(rob_grant & rob_poison_q);
  assign rob_issue_error  = |(rob_grant & rob_error_q);
  assign rob_issue_linked = |(rob_grant & ~rob_tail_q);
  assign rob_issue_next   = rob_grant_next;

  // ==========================================================================
  // Tail search
  // ==========================================================================

  // A tail that goes out on R in this cycle is reported, so that the new
  // beat of its ID takes the head from it.
  assign rob_tail_hit     = |rob_tail_match;
  assign rob_tail_leaving = |(rob_tail_match & rob_rd_hot);

  // ==========================================================================
  // Slot state
  // ==========================================================================

  genvar s;
  generate
    for (s = 0; s < ROB_SLOTS; s = s + 1) begin : g_slot
      assign rob_alloc_hot[s]  = rob_alloc && rob_free_hot[s];
      assign rob_fill_hot[s]   = rob_fill_valid && (rob_fill_slot == s);
      assign rob_head_hot[s]   = rob_head_set && (rob_head_slot == s);
      assign rob_tail_match[s] = rob_busy_q[s] && rob_tail_q[s] && (rob_id_q[s] == rob_tail_id);
      assign rob_link_hot[s]   = rob_link_wr && rob_tail_match[s];
      assign rob_keep_hot[s]   = rob_fill_hot[s] && rob_fill_keep;
      assign rob_back_hot[s]   = rob_back_valid && (rob_back_slot == s);

      // Beat fields
      always @(posedge clk) begin
        if (rob_alloc_hot[s]) begin
          rob_id_q[s]   <= rob_alloc_id;
          rob_last_q[s] <= rob_alloc_last;
        end
        if (rob_link_hot[s]) begin
          rob_link_q[s] <= rob_link_next;
        end
        if (rob_fill_hot[s]) begin
          rob_poison_q[s] <= rob_fill_poison;
          rob_error_q[s]  <= rob_fill_error;
        end
      end
    end
  endgenerate

  // A slot is released when its line is read out, so it can be allocated
  // again while the beat still waits in the R output queue. A kept line holds
  // the slot on its own until it is read back, and the slot is free once the
  // beat and the kept line have both left, in either order.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rob_busy_q   <= {ROB_SLOTS{1'b0}};
      rob_filled_q <= {ROB_SLOTS{1'b0}};
      rob_head_q   <= {ROB_SLOTS{1'b0}};
      rob_tail_q   <= {ROB_SLOTS{1'b0}};
      rob_hand_q   <= {ROB_SLOTS{1'b0}};
      rob_kept_q   <= {ROB_SLOTS{1'b0}};
    end else begin
      rob_busy_q   <= (rob_busy_q | rob_alloc_hot) & ~rob_rd_hot;
      rob_filled_q <= (rob_filled_q | rob_fill_hot) & ~rob_rd_hot;
      rob_head_q   <= (rob_head_now & ~rob_rd_hot) | (rob_alloc_head ? rob_alloc_hot : {ROB_SLOTS{1'b0}});
      rob_tail_q   <= (rob_tail_q & ~rob_rd_hot & ~rob_link_hot) | rob_alloc_hot;
      rob_hand_q   <= rob_head_hot;
      rob_kept_q   <= (rob_kept_q | rob_keep_hot) & ~rob_back_hot;
    end
  end

  // ==========================================================================
  // Line data
  // ==========================================================================

  // RAM read port, read-back first
  wire             rob_ram_rd_en = rob_rd_en || rob_back_valid;
  wire [ROB_W-1:0] rob_ram_rd_slot = rob_back_valid ? rob_back_slot : rob_rd_slot;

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
      .rd_en  (rob_ram_rd_en),
      .rd_addr(rob_ram_rd_slot),
      .rd_data(rob_rd_data)
  );

  // Read-back line, registered so that it leaves the bank from a flop
  reg              rob_back_fly_q;
  reg [LINE_W-1:0] rob_back_data_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rob_back_fly_q <= 1'b0;
    end else begin
      rob_back_fly_q <= rob_back_valid;
    end
  end

  always @(posedge clk) begin
    if (rob_back_fly_q) begin
      rob_back_data_q <= rob_rd_data;
    end
  end

  assign rob_back_data = rob_back_data_q;

endmodule
