// ============================================================================
// snd_entry_table_chk.sv : bound checks of read picks, held lines and classes
// ============================================================================

module snd_entry_table_chk #(
    parameter int ENTRIES = 128,
    parameter int ENTRY_W = 7,
    parameter int LINE_W  = 33,
    parameter int CLASSES = 4,
    parameter int CLASS_W = 2,
    parameter int CNT_W   = 8
) (
    input logic               clk,
    input logic               rst_n,
    input logic [        2:0] ent_state  [0:ENTRIES-1],
    input logic [ LINE_W-1:0] ent_line   [0:ENTRIES-1],
    input logic [ENTRIES-1:0] ent_patrol,
    input logic [ENTRIES-1:0] ent_rd_pend,
    input logic [ENTRIES-1:0] ent_lone,
    input logic [ENTRIES-1:0] ent_has_buf,
    input logic [ENTRIES-1:0] ent_held,
    input logic               rd_valid,
    input logic               rd_ready,
    input logic [ENTRY_W-1:0] rd_id,
    input logic [ LINE_W-1:0] rd_line,
    input logic               rd_patrol,
    input logic               rd_held,
    input logic               dec_valid,
    input logic [ENTRY_W-1:0] dec_entry,
    input logic [ENTRIES-1:0] ent_classed,
    input logic [CLASS_W-1:0] ent_class  [0:ENTRIES-1],
    input logic [CLASSES*CNT_W-1:0] class_count
);

  localparam logic [2:0] ENT_FILL = 3'd1;
  localparam logic [2:0] ENT_REREAD = 3'd6;

  wire                rd_take = rd_valid && rd_ready;
  wire  [ENTRIES-1:0] rd_taken_v = rd_take ? (ENTRIES'(1) << rd_id) : '0;

  // --------------------------------------------------------------------------
  // Command offered
  // --------------------------------------------------------------------------

  // The command names an entry that still wants its read, with the entry's
  // own line, patrol flag and held flag, although all were registered a
  // cycle earlier
  a_rd_wanted : assert property (@(posedge clk) disable iff (!rst_n)
      rd_valid |-> ent_rd_pend[rd_id] && (ent_state[rd_id] == ENT_FILL) && (rd_line == ent_line[rd_id]) &&
      (rd_patrol == ent_patrol[rd_id]) && (rd_held == ent_held[rd_id]))
  else $error("snd_entry_table_chk %m: read command for entry %0d, pending %b, state %0d, line or flags stale",
              $sampled(rd_id), $sampled(ent_rd_pend[rd_id]), $sampled(ent_state[rd_id]));

  // A command is offered in every cycle with a read pending, so the pick a
  // cycle ahead costs no cycle of read issue
  a_rd_offered : assert property (@(posedge clk) disable iff (!rst_n) rd_valid == (ent_rd_pend != '0))
  else $error("snd_entry_table_chk %m: read command valid %b with pending reads %h", $sampled(rd_valid),
              $sampled(ent_rd_pend));

  // --------------------------------------------------------------------------
  // Lines and their homes
  // --------------------------------------------------------------------------

  // A fill always has somewhere to go: a read in FILL is either lone, with
  // its reorder slot, or has a buffer, never both
  logic [ENTRIES-1:0] fill_v;
  logic [ENTRIES-1:0] reread_v;

  always_comb begin
    for (int e = 0; e < ENTRIES; e++) begin
      fill_v[e]   = (ent_state[e] == ENT_FILL);
      reread_v[e] = (ent_state[e] == ENT_REREAD);
    end
  end

  a_fill_home : assert property (@(posedge clk) disable iff (!rst_n) (fill_v & ~(ent_lone ^ ent_has_buf)) == '0)
  else $error("snd_entry_table_chk %m: entries %h in FILL both lone and buffered, or neither",
              $sampled(fill_v & ~(ent_lone ^ ent_has_buf)));

  // A line held in its reorder slot belongs to an entry that waits in
  // REREAD or reads it back in FILL, and that entry is no longer lone
  a_held_state : assert property (@(posedge clk) disable iff (!rst_n) (ent_held & ~(fill_v | reread_v)) == '0)
  else $error("snd_entry_table_chk %m: held entries %h outside REREAD and FILL",
              $sampled(ent_held & ~(fill_v | reread_v)));

  a_held_not_lone : assert property (@(posedge clk) disable iff (!rst_n) (ent_held & ent_lone) == '0)
  else $error("snd_entry_table_chk %m: held entries %h still lone", $sampled(ent_held & ent_lone));

  // --------------------------------------------------------------------------
  // Nothing lost, nothing sent twice
  // --------------------------------------------------------------------------

  // Pending flags and takes of the cycle before, kept with the design's
  // asynchronous reset because $past would see them from before a reset edge
  logic [ENTRIES-1:0] rd_pend_d;
  logic [ENTRIES-1:0] rd_taken_d;
  logic [ENTRIES-1:0] rd_out_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_pend_d  <= '0;
      rd_taken_d <= '0;
    end else begin
      rd_pend_d  <= ent_rd_pend;
      rd_taken_d <= rd_taken_v;
    end
  end

  // A pending read leaves only by its command being taken
  a_rd_kept : assert property (@(posedge clk) disable iff (!rst_n) (rd_pend_d & ~rd_taken_d & ~ent_rd_pend) == '0)
  else $error("snd_entry_table_chk %m: pending read of entries %h dropped without its command",
              $sampled(rd_pend_d & ~rd_taken_d & ~ent_rd_pend));

  // Reads taken whose fill has not yet left the decoder
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_out_q <= '0;
    end else begin
      rd_out_q <= (rd_out_q & ~(dec_valid ? (ENTRIES'(1) << dec_entry) : '0)) | rd_taken_v;
    end
  end

  // --------------------------------------------------------------------------
  // Entries of each class
  // --------------------------------------------------------------------------

  // Only a live entry carries a class, and every class count equals the
  // live entries of the class in every cycle, so no path to ENT_FREE is
  // missed by the count
  logic [ENTRIES-1:0] classed_free_v;
  int                 class_held[CLASSES];

  always_comb begin
    foreach (class_held[c]) class_held[c] = 0;
    for (int e = 0; e < ENTRIES; e++) begin
      classed_free_v[e] = ent_classed[e] && (ent_state[e] == 3'd0);
      if (ent_classed[e] && (ent_state[e] != 3'd0)) class_held[ent_class[e]]++;
    end
  end

  a_classed_live : assert property (@(posedge clk) disable iff (!rst_n) classed_free_v == '0)
  else $error("snd_entry_table_chk %m: free entries %h still carry a class", $sampled(classed_free_v));

  for (genvar g = 0; g < CLASSES; g++) begin : g_class_count
    a_class_count : assert property (@(posedge clk) disable iff (!rst_n)
        int'(class_count[g*CNT_W+:CNT_W]) == class_held[g])
    else $error("snd_entry_table_chk %m: class %0d counts %0d entries and holds %0d", g,
                $sampled(class_count[g*CNT_W+:CNT_W]), $sampled(class_held[g]));
  end

  a_rd_once : assert property (@(posedge clk) disable iff (!rst_n) rd_take |-> !rd_out_q[rd_id])
  else $error("snd_entry_table_chk %m: second read command for entry %0d before its fill", $sampled(rd_id));

endmodule
