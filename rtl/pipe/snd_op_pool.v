// ============================================================================
// snd_op_pool.v : op slots, queue links and write data store
// ============================================================================

module snd_op_pool (
    clk,
    rst_n,
    pool_slot_valid,
    pool_slot_next,
    pool_slot,
    enq_valid,
    enq_payload,
    link_valid,
    link_slot,
    store_valid,
    store_next,
    store_idx,
    store_take,
    store_data,
    store_strb,
    mark_entry,
    mark_open,
    mark_cancel,
    mark_close,
    fetch_valid,
    fetch_slot,
    fetch_next,
    fetch_payload,
    st_rd_valid,
    st_rd_idx,
    st_rd_data,
    st_rd_strb,
    st_rd_cancel,
    slot_free_valid,
    slot_free,
    store_free_valid,
    store_free
);

  `include "snd_params.vh"
  `include "snd_ops.vh"
  `include "snd_pipe.vh"

  input wire clk;
  input wire rst_n;

  // Slot allocation and enqueue
  output wire pool_slot_valid;
  output wire pool_slot_next;
  output wire [SLOT_W-1:0] pool_slot;
  input wire enq_valid;
  input wire [PAY_W-1:0] enq_payload;
  input wire link_valid;
  input wire [SLOT_W-1:0] link_slot;

  // Write data store allocation
  output wire store_valid;
  output wire store_next;
  output wire [STORE_W-1:0] store_idx;
  input wire store_take;
  input wire [LINE_W-1:0] store_data;
  input wire [STRB_W-1:0] store_strb;

  // Cancel marks of partial-write runs
  input wire [ENTRY_W-1:0] mark_entry;
  input wire mark_open;
  input wire mark_cancel;
  input wire mark_close;

  // Queue walk
  input wire fetch_valid;
  input wire [SLOT_W-1:0] fetch_slot;
  output wire [SLOT_W-1:0] fetch_next;
  output wire [PAY_W-1:0] fetch_payload;

  // Store read
  input wire st_rd_valid;
  input wire [STORE_W-1:0] st_rd_idx;
  output wire [LINE_W-1:0] st_rd_data;
  output wire [STRB_W-1:0] st_rd_strb;
  output wire st_rd_cancel;

  // Returns
  input wire slot_free_valid;
  input wire [SLOT_W-1:0] slot_free;
  input wire store_free_valid;
  input wire [STORE_W-1:0] store_free;

  // ==========================================================================
  // Free lists
  // ==========================================================================

  snd_free_list #(
      .N(SLOTS),
      .W(SLOT_W)
  ) u_slot_free (
      .clk       (clk),
      .rst_n     (rst_n),
      .out_valid (pool_slot_valid),
      .out_next  (pool_slot_next),
      .out_index (pool_slot),
      .take      (enq_valid),
      .free_valid(slot_free_valid),
      .free_index(slot_free)
  );

  snd_free_list #(
      .N(STORE_ENTRIES),
      .W(STORE_W)
  ) u_store_free (
      .clk       (clk),
      .rst_n     (rst_n),
      .out_valid (store_valid),
      .out_next  (store_next),
      .out_index (store_idx),
      .take      (store_take),
      .free_valid(store_free_valid),
      .free_index(store_free)
  );

  // ==========================================================================
  // Payload
  // ==========================================================================

  snd_ram_1r1w #(
      .DEPTH (SLOTS),
      .WIDTH (PAY_W),
      .MASK_W(1)
  ) u_payload (
      .clk    (clk),
      .wr_en  (enq_valid),
      .wr_addr(pool_slot),
      .wr_data(enq_payload),
      .wr_mask(1'b1),
      .rd_en  (fetch_valid),
      .rd_addr(fetch_slot),
      .rd_data(fetch_payload)
  );

  // ==========================================================================
  // Next pointers
  // ==========================================================================

  // One register per slot, so that a queue is walked at one slot per cycle
  // without a RAM read address coming from a RAM output. A link written in
  // the cycle its slot is walked is passed straight through.
  wire [SLOTS*SLOT_W-1:0] pool_next_all;

  genvar n;
  generate
    for (n = 0; n < SLOTS; n = n + 1) begin : g_next
      reg [SLOT_W-1:0] pool_next_q;

      always @(posedge clk) begin
        if (link_valid && (link_slot == n)) begin
          pool_next_q <= pool_slot;
        end
      end

      assign pool_next_all[n*SLOT_W+:SLOT_W] = pool_next_q;
    end
  endgenerate

  assign fetch_next = (link_valid && (link_slot == fetch_slot)) ? pool_slot : pool_next_all[fetch_slot*SLOT_W+:SLOT_W];

  // ==========================================================================
  // Write data store
  // ==========================================================================

  wire [STW_W-1:0] pool_st_rd_word;

  snd_ram_1r1w #(
      .DEPTH (STORE_ENTRIES),
      .WIDTH (STW_W),
      .MASK_W(1)
  ) u_store (
      .clk    (clk),
      .wr_en  (store_take),
      .wr_addr(store_idx),
      .wr_data({store_strb, store_data}),
      .wr_mask(1'b1),
      .rd_en  (st_rd_valid),
      .rd_addr(st_rd_idx),
      .rd_data(pool_st_rd_word)
  );

  assign st_rd_data = pool_st_rd_word[STW_DATA_LSB+:LINE_W];
  assign st_rd_strb = pool_st_rd_word[STW_STRB_LSB+:STRB_W];

  // ==========================================================================
  // Cancel marks
  // ==========================================================================

  // Each queued partial write records its entry and stays open until a read,
  // atomic or scrub joins that queue. A full write cancels every open one of
  // its entry. The marks live with store entries, which are only recycled
  // once their op has been replayed.
  reg     [      ENTRY_W-1:0] pool_owner_q     [0:STORE_ENTRIES-1];
  reg     [STORE_ENTRIES-1:0] pool_open_q;
  reg     [STORE_ENTRIES-1:0] pool_cancel_q;
  reg                         pool_rd_cancel_q;

  integer                     s;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pool_open_q   <= {STORE_ENTRIES{1'b0}};
      pool_cancel_q <= {STORE_ENTRIES{1'b0}};
    end else begin
      for (s = 0; s < STORE_ENTRIES; s = s + 1) begin
        if (pool_owner_q[s] == mark_entry) begin
          if (mark_cancel && pool_open_q[s]) begin
            pool_cancel_q[s] <= 1'b1;
          end
          if (mark_close) begin
            pool_open_q[s] <= 1'b0;
          end
        end
        if (store_take && (store_idx == s[STORE_W-1:0])) begin
          pool_open_q[s]   <= mark_open;
          pool_cancel_q[s] <= 1'b0;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (store_take) begin
      pool_owner_q[store_idx] <= mark_entry;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pool_rd_cancel_q <= 1'b0;
    end else if (st_rd_valid) begin
      pool_rd_cancel_q <= pool_cancel_q[st_rd_idx];
    end
  end

  assign st_rd_cancel = pool_rd_cancel_q;

endmodule
