// ============================================================================
// snd_entry_table_fv_chk.sv : entry and write table checks of the proofs
// ============================================================================

module snd_entry_table_fv_chk #(
    parameter int ENTRIES  = 128,
    parameter int ENTRY_W  = 7,
    parameter int WP_SLOTS = 128,
    parameter int WP_W     = 7,
    parameter int LINE_W   = 33
) (
    input logic                clk,
    input logic                rst_n,
    input logic [ LINE_W-1:0]  req_line,
    input logic [ENTRIES-1:0]  tk_hit_v,
    input logic                hit,
    input logic [ENTRY_W-1:0]  hit_entry,
    input logic [        2:0]  hit_state,
    input logic [   WP_W-1:0]  hit_wp_slot,
    input logic                acc_go,
    input logic [ENTRY_W-1:0]  acc_entry,
    input logic [        2:0]  acc_state,
    input logic                acc_wp,
    input logic                acc_pre,
    input logic                hit_lone,
    input logic                acc_enq,
    input logic                acc_load,
    input logic                fill_load,
    input logic [        2:0]  fill_state,
    input logic                fill_rd_pend,
    input logic                fill_held,
    input logic                dec_valid,
    input logic [        2:0]  dec_state,
    input logic                dec_rd_pend,
    input logic                to_ctx_s3,
    input logic                ready_load,
    input logic [        2:0]  ready_state,
    input logic                reread_go,
    input logic [        2:0]  reread_state,
    input logic                wb_go,
    input logic [        2:0]  wb_state,
    input logic                end_valid,
    input logic [        2:0]  end_old_state,
    input logic [        2:0]  end_state,
    input logic [ LINE_W-1:0]  end_line,
    input logic [ENTRIES-1:0]  ready_v,
    input logic                ready_valid,
    input logic [ENTRY_W-1:0]  ready_entry,
    input logic                rd_valid,
    input logic [        2:0]  rd_state,
    input logic                wp_hit,
    input logic [   WP_W-1:0]  wp_hit_index,
    input logic                wp_a_take,
    input logic [ LINE_W-1:0]  wp_a_line,
    input logic                done_valid,
    input logic [   WP_W-1:0]  done_id,
    input logic [ENTRY_W-1:0]  fill_id,
    input logic [ENTRY_W-1:0]  dec_entry,
    input logic                hit_fill,
    input logic                hit_dec
);

  localparam logic [2:0] ENT_FREE = 3'd0;
  localparam logic [2:0] ENT_FILL = 3'd1;
  localparam logic [2:0] ENT_READY = 3'd2;
  localparam logic [2:0] ENT_RUN = 3'd3;
  localparam logic [2:0] ENT_IDLE = 3'd4;
  localparam logic [2:0] ENT_WB_WAIT = 3'd5;
  localparam logic [2:0] ENT_REREAD = 3'd6;

  // --------------------------------------------------------------------------
  // Obligations of the decisions around the table, assumed by the proof
  // --------------------------------------------------------------------------

  a_et_new_free : assert property (@(posedge clk) disable iff (!rst_n) acc_go && !hit |-> acc_state == ENT_FREE)
  else $error("snd_entry_table_fv_chk %m: new line given entry %0d in state %0d", acc_entry, acc_state);

  a_et_new_wait : assert property (@(posedge clk) disable iff (!rst_n) acc_go && !hit |->
      (acc_wp == wp_hit) && !(wp_hit && done_valid && (done_id == wp_hit_index)))
  else $error("snd_entry_table_fv_chk %m: new line with a write in flight not held in WB_WAIT");

  a_et_join_hit : assert property (@(posedge clk) disable iff (!rst_n) acc_go && hit |-> acc_entry == hit_entry)
  else $error("snd_entry_table_fv_chk %m: request for entry %0d's line given entry %0d", hit_entry, acc_entry);

  a_et_pre_lone : assert property (@(posedge clk) disable iff (!rst_n) acc_go && hit && acc_pre |->
      (hit_state == ENT_FILL) && hit_lone)
  else $error("snd_entry_table_fv_chk %m: buffer added to entry %0d in state %0d", hit_entry, hit_state);

  a_et_load_buffered : assert property (@(posedge clk) disable iff (!rst_n) acc_load |->
      acc_go && acc_enq && hit && ((hit_state == ENT_READY) || (hit_state == ENT_IDLE)))
  else $error("snd_entry_table_fv_chk %m: context loaded at the accept from state %0d", hit_state);

  a_et_event_state : assert property (@(posedge clk) disable iff (!rst_n)
      (!fill_load || ((fill_state == ENT_FILL) && !fill_rd_pend && !fill_held)) &&
      (!dec_valid || (((dec_state == ENT_FILL) || (dec_state == ENT_RUN)) && !dec_rd_pend &&
      (to_ctx_s3 || (dec_state == ENT_FILL)))) &&
      (!ready_load || (ready_valid && (ready_state == ENT_READY))) && (!reread_go || (reread_state == ENT_REREAD)) &&
      (!wb_go || (wb_state == ENT_IDLE)) && (!end_valid || (end_old_state == ENT_RUN)))
  else $error("snd_entry_table_fv_chk %m: event on an entry in the wrong state");

  a_et_end_write : assert property (@(posedge clk) disable iff (!rst_n)
      (!(end_valid && (end_state == ENT_WB_WAIT)) || wp_a_take) &&
      (!wp_a_take || (end_valid && ((end_state == ENT_WB_WAIT) || (end_state == ENT_FREE)) && (wp_a_line == end_line))))
  else $error("snd_entry_table_fv_chk %m: write-back of a context end not matched to its entry");

  // --------------------------------------------------------------------------
  // Proved properties, for the presented line
  // --------------------------------------------------------------------------

  a_et_unique : assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(req_line) |-> $onehot0(tk_hit_v))
  else $error("snd_entry_table_fv_chk %m: two entries hold line %h", req_line);

  a_et_wait : assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(req_line) && hit && wp_hit |->
      (hit_state == ENT_WB_WAIT) && (hit_wp_slot == wp_hit_index))
  else $error("snd_entry_table_fv_chk %m: entry %0d in state %0d while its line has a write in flight", hit_entry,
      hit_state);

  a_et_one_op : assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(req_line) && hit &&
      (hit_state == ENT_FILL) |-> !wp_hit)
  else $error("snd_entry_table_fv_chk %m: read and write of line %h in flight", req_line);

  // Collisions of the presented line with a fill and a decoder output
  a_et_hit_fill : assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({req_line, fill_id}) |->
      hit_fill == (hit && (fill_id == hit_entry)))
  else $error("snd_entry_table_fv_chk %m: fill collision %b with hit %b on entry %0d, fill entry %0d", hit_fill, hit,
      hit_entry, fill_id);

  a_et_hit_dec : assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({req_line, dec_entry}) |->
      hit_dec == (hit && dec_valid && (dec_entry == hit_entry)))
  else $error("snd_entry_table_fv_chk %m: decoder collision %b with hit %b on entry %0d, decoder entry %0d", hit_dec,
      hit, hit_entry, dec_entry);

  // The READY candidate is a READY entry, and it stays the candidate until
  // its READY load or a hit load takes it
  wire ready_used = ready_valid && (ready_load || (acc_load && tk_hit_v[ready_entry]));

  a_et_ready_candidate : assert property (@(posedge clk) disable iff (!rst_n) ready_valid |-> ready_v[ready_entry])
  else $error("snd_entry_table_fv_chk %m: READY candidate %0d is not READY", ready_entry);

  a_et_ready_hold : assert property (@(posedge clk) disable iff (!rst_n) ready_valid && !ready_used |=>
      ready_valid && (ready_entry == $past(ready_entry)))
  else $error("snd_entry_table_fv_chk %m: READY candidate %0d replaced before its load", $past(ready_entry));

  // READY loads of other entries while each entry waits in READY. The
  // pointer reaches every other entry at most once before it, so at most
  // ENTRIES - 1 of them go ahead.
  localparam int WAIT_W = ENTRY_W + 2;

  logic [WAIT_W-1:0] ready_wait_q[ENTRIES];
  logic              ready_late;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < ENTRIES; i++) ready_wait_q[i] <= '0;
    end else begin
      for (int i = 0; i < ENTRIES; i++) begin
        if (!ready_v[i]) begin
          ready_wait_q[i] <= '0;
        end else if (ready_load && (ready_entry != ENTRY_W'(i)) && (ready_wait_q[i] != '1)) begin
          ready_wait_q[i] <= ready_wait_q[i] + 1'b1;
        end
      end
    end
  end

  always_comb begin
    ready_late = 1'b0;
    for (int i = 0; i < ENTRIES; i++) ready_late |= (ready_wait_q[i] > WAIT_W'(ENTRIES - 1));
  end

  a_et_ready_turn : assert property (@(posedge clk) disable iff (!rst_n) !ready_late)
  else $error("snd_entry_table_fv_chk %m: READY entry passed over by %0d READY loads", ENTRIES);

  a_et_read_fill : assert property (@(posedge clk) disable iff (!rst_n) rd_valid |-> rd_state == ENT_FILL)
  else $error("snd_entry_table_fv_chk %m: read command for an entry in state %0d", rd_state);

endmodule
