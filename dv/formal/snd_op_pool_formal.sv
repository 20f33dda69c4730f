// ============================================================================
// snd_op_pool_formal.sv : formal wrapper of the op pool
// ============================================================================

module snd_op_pool_formal (
    clk,
    rst_n,
    enq_valid,
    enq_payload,
    link_valid,
    link_slot,
    store_take,
    mark_entry,
    mark_open,
    mark_cancel,
    mark_close,
    fetch_valid,
    fetch_slot,
    slot_free_valid,
    slot_free,
    store_free_valid,
    store_free
);

  `include "snd_params.vh"
  `include "snd_ops.vh"
  `include "snd_pipe.vh"

  input logic clk;
  input logic rst_n;
  input logic enq_valid;
  input logic [PAY_W-1:0] enq_payload;
  input logic link_valid;
  input logic [SLOT_W-1:0] link_slot;
  input logic store_take;
  input logic [ENTRY_W-1:0] mark_entry;
  input logic mark_open;
  input logic mark_cancel;
  input logic mark_close;
  input logic fetch_valid;
  input logic [SLOT_W-1:0] fetch_slot;
  input logic slot_free_valid;
  input logic [SLOT_W-1:0] slot_free;
  input logic store_free_valid;
  input logic [STORE_W-1:0] store_free;

  logic pool_slot_valid;
  logic pool_slot_next;
  logic store_next;
  logic [SLOT_W-1:0] pool_slot;
  logic store_valid;
  logic [STORE_W-1:0] store_idx;
  logic [SLOT_W-1:0] fetch_next;
  logic [PAY_W-1:0] fetch_payload;
  logic [LINE_W-1:0] st_rd_data;
  logic [STRB_W-1:0] st_rd_strb;
  logic st_rd_cancel;

  snd_op_pool u_pool (
      .clk             (clk),
      .rst_n           (rst_n),
      .pool_slot_valid (pool_slot_valid),
      .pool_slot_next  (pool_slot_next),
      .pool_slot       (pool_slot),
      .enq_valid       (enq_valid),
      .enq_payload     (enq_payload),
      .link_valid      (link_valid),
      .link_slot       (link_slot),
      .store_valid     (store_valid),
      .store_next      (store_next),
      .store_idx       (store_idx),
      .store_take      (store_take),
      .store_data      ({LINE_W{1'b0}}),
      .store_strb      ({STRB_W{1'b0}}),
      .mark_entry      (mark_entry),
      .mark_open       (mark_open),
      .mark_cancel     (mark_cancel),
      .mark_close      (mark_close),
      .fetch_valid     (fetch_valid),
      .fetch_slot      (fetch_slot),
      .fetch_next      (fetch_next),
      .fetch_payload   (fetch_payload),
      .st_rd_valid     (1'b0),
      .st_rd_idx       ({STORE_W{1'b0}}),
      .st_rd_data      (st_rd_data),
      .st_rd_strb      (st_rd_strb),
      .st_rd_cancel    (st_rd_cancel),
      .slot_free_valid (slot_free_valid),
      .slot_free       (slot_free),
      .store_free_valid(store_free_valid),
      .store_free      (store_free)
  );

  // --------------------------------------------------------------------------
  // Start in reset
  // --------------------------------------------------------------------------

  logic first_q = 1'b1;

  always @(posedge clk) first_q <= 1'b0;

  always @(*) begin
    if (first_q) assume (!rst_n);
  end

  // --------------------------------------------------------------------------
  // Slots and store entries held by the pipeline, and links made
  // --------------------------------------------------------------------------

  logic [SLOTS-1:0] held_q;
  logic [SLOTS-1:0] linked_q;
  logic [STORE_ENTRIES-1:0] store_held_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q       <= '0;
      linked_q     <= '0;
      store_held_q <= '0;
    end else begin
      for (int i = 0; i < SLOTS; i++) begin
        if (enq_valid && (pool_slot == SLOT_W'(i))) begin
          held_q[i]   <= 1'b1;
          linked_q[i] <= 1'b0;
        end else if (slot_free_valid && (slot_free == SLOT_W'(i))) begin
          held_q[i] <= 1'b0;
        end
        if (link_valid && (link_slot == SLOT_W'(i))) linked_q[i] <= 1'b1;
      end
      for (int i = 0; i < STORE_ENTRIES; i++) begin
        if (store_take && (store_idx == STORE_W'(i))) begin
          store_held_q[i] <= 1'b1;
        end else if (store_free_valid && (store_free == STORE_W'(i))) begin
          store_held_q[i] <= 1'b0;
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Obligations of the tracker and the sequencer
  // --------------------------------------------------------------------------

  // An op is queued only while a slot is offered, and linked behind the tail
  // of its line in the same cycle. A tail is linked once. Slots and store
  // entries come back once, and only held slots are walked.
  always @(*) begin
    if (rst_n && enq_valid) assume (pool_slot_valid);
    if (rst_n && link_valid) assume (enq_valid && held_q[link_slot] && !linked_q[link_slot]);
    if (rst_n && slot_free_valid) assume (held_q[slot_free]);
    if (rst_n && store_take) assume (store_valid);
    if (rst_n && store_free_valid) assume (store_held_q[store_free]);
    if (rst_n && fetch_valid) assume (held_q[fetch_slot]);
  end

  // --------------------------------------------------------------------------
  // One queued op and its successor, of any slot, fixed over the trace
  // --------------------------------------------------------------------------

  logic [SLOT_W-1:0] watch;

  always @(posedge clk) watch <= watch;

  logic watch_queued_q;
  logic [PAY_W-1:0] watch_payload_q;
  logic watch_linked_q;
  logic [SLOT_W-1:0] watch_next_q;
  logic watch_read_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      watch_queued_q <= 1'b0;
      watch_linked_q <= 1'b0;
      watch_read_q   <= 1'b0;
    end else begin
      if (enq_valid && (pool_slot == watch)) begin
        watch_queued_q  <= 1'b1;
        watch_payload_q <= enq_payload;
        watch_linked_q  <= 1'b0;
      end else if (slot_free_valid && (slot_free == watch)) begin
        watch_queued_q <= 1'b0;
        watch_linked_q <= 1'b0;
      end
      if (link_valid && (link_slot == watch)) begin
        watch_linked_q <= 1'b1;
        watch_next_q   <= pool_slot;
      end
      watch_read_q <= fetch_valid && (fetch_slot == watch) && watch_queued_q;
    end
  end

  wire watch_fetch = fetch_valid && (fetch_slot == watch);
  wire watch_link_now = link_valid && (link_slot == watch);

  // --------------------------------------------------------------------------
  // Properties
  // --------------------------------------------------------------------------

  f_pool_slot_free : assert property (@(posedge clk) !rst_n || !enq_valid || !held_q[pool_slot]);
  f_pool_store_free : assert property (@(posedge clk) !rst_n || !store_take || !store_held_q[store_idx]);

  // The walk leaves a slot for the op queued behind it, also when the link
  // is made in the cycle of the walk
  f_pool_next : assert property (@(posedge clk) !rst_n || !watch_fetch ||
      (watch_link_now ? (fetch_next == pool_slot) : (!watch_linked_q || (fetch_next == watch_next_q))));

  // A walked slot gives back the op queued in it
  f_pool_payload : assert property (@(posedge clk) !rst_n || !watch_read_q || (fetch_payload == watch_payload_q));

endmodule
