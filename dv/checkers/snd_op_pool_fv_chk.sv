// ============================================================================
// snd_op_pool_fv_chk.sv : op pool checks of the proofs
// ============================================================================

module snd_op_pool_fv_chk #(
    parameter int SLOTS   = 512,
    parameter int SLOT_W  = 9,
    parameter int STORES  = 64,
    parameter int STORE_W = 6,
    parameter int PAY_W   = 288
) (
    input logic               clk,
    input logic               rst_n,
    input logic               pool_slot_valid,
    input logic [ SLOT_W-1:0] pool_slot,
    input logic               enq_valid,
    input logic [  PAY_W-1:0] enq_payload,
    input logic               link_valid,
    input logic [ SLOT_W-1:0] link_slot,
    input logic               store_valid,
    input logic [STORE_W-1:0] store_idx,
    input logic               store_take,
    input logic               fetch_valid,
    input logic [ SLOT_W-1:0] fetch_slot,
    input logic [ SLOT_W-1:0] fetch_next,
    input logic [  PAY_W-1:0] fetch_payload,
    input logic               slot_free_valid,
    input logic [ SLOT_W-1:0] slot_free,
    input logic               store_free_valid,
    input logic [STORE_W-1:0] store_free
);

  // --------------------------------------------------------------------------
  // Slots and store entries held, links and payloads
  // --------------------------------------------------------------------------

  logic [ SLOTS-1:0] held_q;
  logic [ SLOTS-1:0] linked_q;
  logic [STORES-1:0] store_held_q;
  logic [SLOT_W-1:0] next_q     [SLOTS];
  logic [ PAY_W-1:0] payload_q  [SLOTS];
  logic              read_q;
  logic [SLOT_W-1:0] read_slot_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q       <= '0;
      linked_q     <= '0;
      store_held_q <= '0;
      read_q       <= 1'b0;
    end else begin
      if (slot_free_valid) held_q[slot_free] <= 1'b0;
      if (link_valid) linked_q[link_slot] <= 1'b1;
      if (enq_valid) begin
        held_q[pool_slot]   <= 1'b1;
        linked_q[pool_slot] <= 1'b0;
      end
      if (store_free_valid) store_held_q[store_free] <= 1'b0;
      if (store_take) store_held_q[store_idx] <= 1'b1;
      read_q <= fetch_valid;
    end
  end

  always @(posedge clk) begin
    if (link_valid) next_q[link_slot] <= pool_slot;
    if (enq_valid) payload_q[pool_slot] <= enq_payload;
    read_slot_q <= fetch_slot;
  end

  // --------------------------------------------------------------------------
  // Obligations of the tracker and the sequencer, assumed by the proof
  // --------------------------------------------------------------------------

  a_pool_enq_offered : assert property (@(posedge clk) disable iff (!rst_n)
      (!enq_valid || pool_slot_valid) && (!store_take || store_valid))
  else $error("snd_op_pool_fv_chk %m: slot or store entry taken while none is offered");

  a_pool_link_tail : assert property (@(posedge clk) disable iff (!rst_n) link_valid |->
      enq_valid && held_q[link_slot] && !linked_q[link_slot])
  else $error("snd_op_pool_fv_chk %m: slot %0d linked while not a held tail", link_slot);

  a_pool_free_held : assert property (@(posedge clk) disable iff (!rst_n)
      (!slot_free_valid || held_q[slot_free]) && (!store_free_valid || store_held_q[store_free]))
  else $error("snd_op_pool_fv_chk %m: slot or store entry returned while not held");

  a_pool_fetch_held : assert property (@(posedge clk) disable iff (!rst_n) fetch_valid |-> held_q[fetch_slot])
  else $error("snd_op_pool_fv_chk %m: walk of free slot %0d", fetch_slot);

  // --------------------------------------------------------------------------
  // Proved properties
  // --------------------------------------------------------------------------

  a_pool_slot_free : assert property (@(posedge clk) disable iff (!rst_n)
      (!enq_valid || !held_q[pool_slot]) && (!store_take || !store_held_q[store_idx]))
  else $error("snd_op_pool_fv_chk %m: held slot or store entry handed out");

  a_pool_next : assert property (@(posedge clk) disable iff (!rst_n) fetch_valid |->
      ((link_valid && (link_slot == fetch_slot)) ? (fetch_next == pool_slot) :
       (!linked_q[fetch_slot] || (fetch_next == next_q[fetch_slot]))))
  else $error("snd_op_pool_fv_chk %m: slot %0d walks to %0d", fetch_slot, fetch_next);

  // Fields that an op does not use are queued unknown and compared as such
  a_pool_payload : assert property (@(posedge clk) disable iff (!rst_n) read_q && held_q[read_slot_q] |->
      fetch_payload === payload_q[read_slot_q])
  else $error("snd_op_pool_fv_chk %m: slot %0d read back another op", $sampled(read_slot_q));

endmodule
