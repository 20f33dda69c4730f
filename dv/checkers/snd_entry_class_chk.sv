// ============================================================================
// snd_entry_class_chk.sv : class entry counts against allocations
// ============================================================================

module snd_entry_class_chk #(
    parameter int ENTRIES = 128,
    parameter int ENTRY_W = 7,
    parameter int QLEN_W  = 10,
    parameter int CLASSES = 4,
    parameter int CLASS_W = 2,
    parameter int CNT_W   = 8
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     acc_go,
    input logic                     hit,
    input logic [      ENTRY_W-1:0] hit_entry,
    input logic [              2:0] hit_state,
    input logic [       QLEN_W-1:0] hit_len,
    input logic [      ENTRY_W-1:0] acc_entry,
    input logic                     acc_amo,
    input logic [      CLASS_W-1:0] acc_class,
    input logic                     acc_wp,
    input logic                     acc_read,
    input logic                     acc_fwrite,
    input logic                     acc_enq,
    input logic                     fill_load,
    input logic [      ENTRY_W-1:0] fill_id,
    input logic                     dec_valid,
    input logic [      ENTRY_W-1:0] dec_entry,
    input logic                     ready_load,
    input logic [      ENTRY_W-1:0] ready_entry,
    input logic                     end_valid,
    input logic [      ENTRY_W-1:0] end_entry,
    input logic [              2:0] end_state,
    input logic [       QLEN_W-1:0] end_len,
    input logic                     reread_go,
    input logic [      ENTRY_W-1:0] reread_id,
    input logic [      ENTRIES-1:0] done_hit,
    input logic [              2:0] ent_state  [0:ENTRIES-1],
    input logic [       QLEN_W-1:0] ent_len    [0:ENTRIES-1],
    input logic [      ENTRIES-1:0] ent_lone,
    input logic [      ENTRIES-1:0] ent_classed,
    input logic [CLASSES*CNT_W-1:0] class_count
);

  localparam logic [2:0] ENT_FREE = 3'd0;
  localparam logic [2:0] ENT_FILL = 3'd1;
  localparam logic [2:0] ENT_READY = 3'd2;
  localparam logic [2:0] ENT_RUN = 3'd3;
  localparam logic [2:0] ENT_IDLE = 3'd4;
  localparam logic [2:0] ENT_WB_WAIT = 3'd5;
  localparam logic [2:0] ENT_REREAD = 3'd6;

  // --------------------------------------------------------------------------
  // Class of each entry, recorded at its allocation
  // --------------------------------------------------------------------------

  // The record is kept apart from the table's own class flags, so that a
  // count and a flag lowered together on a wrong path still differ from it.
  // It is cleared once the entry reads FREE, which is what ends the class.
  logic [ENTRIES-1:0] own_classed_q;
  logic [CLASS_W-1:0] own_class_q   [0:ENTRIES-1];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      own_classed_q <= '0;
    end else begin
      for (int e = 0; e < ENTRIES; e++) begin
        if (acc_go && !hit && (acc_entry == e[ENTRY_W-1:0])) begin
          own_classed_q[e] <= acc_amo;
          own_class_q[e]   <= acc_class;
        end else if (ent_state[e] == ENT_FREE) begin
          own_classed_q[e] <= 1'b0;
        end
      end
    end
  end

  int held[CLASSES];
  always_comb begin
    foreach (held[c]) held[c] = 0;
    for (int e = 0; e < ENTRIES; e++) begin
      if (own_classed_q[e] && (ent_state[e] != ENT_FREE)) held[own_class_q[e]]++;
    end
  end

  for (genvar g = 0; g < CLASSES; g++) begin : g_class
    a_class_held : assert property (@(posedge clk) disable iff (!rst_n)
        int'(class_count[g*CNT_W+:CNT_W]) == held[g])
    else $error("snd_entry_class_chk %m: class %0d counts %0d entries, %0d allocated by its atomics are held", g,
                $sampled(class_count[g*CNT_W+:CNT_W]), $sampled(held[g]));
  end

  // --------------------------------------------------------------------------
  // Queue of a classed entry
  // --------------------------------------------------------------------------

  // A classed entry is never a lone read, and outside FREE and IDLE its queue
  // is never empty. No classed entry is therefore freed by its fill or at
  // its write completion. The equivalence proofs of the class count lines
  // take this from the facts below, which they assume at the table's inputs.
  logic [ENTRIES-1:0] classed_bad_v;
  logic [ENTRIES-1:0] wait_empty_v;
  always_comb begin
    for (int e = 0; e < ENTRIES; e++) begin
      classed_bad_v[e] = ent_classed[e] && (ent_lone[e] ||
          ((ent_state[e] != ENT_FREE) && (ent_state[e] != ENT_IDLE) && (ent_len[e] == '0)));
      wait_empty_v[e]  = (ent_state[e] == ENT_WB_WAIT) && (ent_len[e] == '0);
    end
  end

  a_classed_queued : assert property (@(posedge clk) disable iff (!rst_n) classed_bad_v == '0)
  else $error("snd_entry_class_chk %m: classed entries %h lone or with an empty queue", $sampled(classed_bad_v));

  a_wait_queued : assert property (@(posedge clk) disable iff (!rst_n) wait_empty_v == '0)
  else $error("snd_entry_class_chk %m: entries %h wait for a write with an empty queue", $sampled(wait_empty_v));

  // --------------------------------------------------------------------------
  // Inputs from the tracker
  // --------------------------------------------------------------------------

  a_amo_queued : assert property (@(posedge clk) disable iff (!rst_n)
      acc_go && !hit && acc_amo |-> acc_enq && !acc_read && !acc_fwrite)
  else $error("snd_entry_class_chk %m: atomic allocates entry %0d without its op queued", $sampled(acc_entry));

  a_alloc_free : assert property (@(posedge clk) disable iff (!rst_n)
      acc_go && !hit |-> ent_state[acc_entry] == ENT_FREE)
  else $error("snd_entry_class_chk %m: miss allocates entry %0d in state %0d", $sampled(acc_entry),
              $sampled(ent_state[acc_entry]));

  a_hit_target : assert property (@(posedge clk) disable iff (!rst_n) acc_go && hit |-> acc_entry == hit_entry)
  else $error("snd_entry_class_chk %m: accepted hit on entry %0d targets entry %0d", $sampled(hit_entry),
              $sampled(acc_entry));

  a_len_room : assert property (@(posedge clk) disable iff (!rst_n)
      acc_go && hit && acc_enq && (hit_state != ENT_RUN) |-> hit_len != '1)
  else $error("snd_entry_class_chk %m: queue length of entry %0d wraps", $sampled(hit_entry));

  a_fill_load_fill : assert property (@(posedge clk) disable iff (!rst_n)
      fill_load |-> ent_state[fill_id] == ENT_FILL)
  else $error("snd_entry_class_chk %m: fill loads entry %0d in state %0d", $sampled(fill_id),
              $sampled(ent_state[fill_id]));

  a_dec_fill : assert property (@(posedge clk) disable iff (!rst_n)
      dec_valid |-> (ent_state[dec_entry] == ENT_FILL) || (ent_state[dec_entry] == ENT_RUN))
  else $error("snd_entry_class_chk %m: decoded fill for entry %0d in state %0d", $sampled(dec_entry),
              $sampled(ent_state[dec_entry]));

  a_ready_load_ready : assert property (@(posedge clk) disable iff (!rst_n)
      ready_load |-> ent_state[ready_entry] == ENT_READY)
  else $error("snd_entry_class_chk %m: READY load of entry %0d in state %0d", $sampled(ready_entry),
              $sampled(ent_state[ready_entry]));

  a_reread_reread : assert property (@(posedge clk) disable iff (!rst_n)
      reread_go |-> ent_state[reread_id] == ENT_REREAD)
  else $error("snd_entry_class_chk %m: re-read of entry %0d in state %0d", $sampled(reread_id),
              $sampled(ent_state[reread_id]));

  a_end_run : assert property (@(posedge clk) disable iff (!rst_n) end_valid |-> ent_state[end_entry] == ENT_RUN)
  else $error("snd_entry_class_chk %m: context end of entry %0d in state %0d", $sampled(end_entry),
              $sampled(ent_state[end_entry]));

  a_end_queued : assert property (@(posedge clk) disable iff (!rst_n)
      end_valid && (end_state != ENT_FREE) && (end_state != ENT_IDLE) |-> end_len != '0)
  else $error("snd_entry_class_chk %m: context end to state %0d with an empty queue", $sampled(end_state));

  // --------------------------------------------------------------------------
  // Paths of a classed entry
  // --------------------------------------------------------------------------

  // Write completion of a classed entry, which keeps its class into the
  // re-read, and the same for an entry of no class
  c_classed_done : cover property (@(posedge clk) disable iff (!rst_n) (done_hit & ent_classed) != '0);
  c_unclassed_done : cover property (@(posedge clk) disable iff (!rst_n) (done_hit & ~ent_classed) != '0);

  // Classed entry allocated to wait for a write-pending line
  c_classed_wait : cover property (@(posedge clk) disable iff (!rst_n) acc_go && !hit && acc_amo && acc_wp);

endmodule
