// ============================================================================
// snd_axi_read_fv_chk.sv : read order checks of the proofs
// ============================================================================

module snd_axi_read_fv_chk #(
    parameter int ID_W  = 8,
    parameter int SLOTS = 80,
    parameter int ROB_W = 7
) (
    input logic             clk,
    input logic             rst_n,
    input logic             gen_go,
    input logic [ ID_W-1:0] gen_id,
    input logic [  ROB_W:0] gen_ref,
    input logic             issue,
    input logic             issue_pipe,
    input logic [ ID_W-1:0] issue_id,
    input logic [ROB_W-1:0] issue_slot,
    input logic             fill0_valid,
    input logic [ROB_W-1:0] fill0_slot,
    input logic [SLOTS-1:0] busy0,
    input logic [SLOTS-1:0] filled0,
    input logic             fill1_valid,
    input logic [ROB_W-1:0] fill1_slot,
    input logic [SLOTS-1:0] busy1,
    input logic [SLOTS-1:0] filled1
);

  localparam int IDS = 1 << ID_W;
  localparam int SEQ_W = 16;

  // --------------------------------------------------------------------------
  // Beats of each ID given a slot and sent to the R queue
  // --------------------------------------------------------------------------

  logic [SEQ_W-1:0] gen_seq_q [IDS];
  logic [SEQ_W-1:0] out_seq_q [IDS];
  logic [SEQ_W-1:0] slot_seq_q[2*SLOTS];

  wire  [  ROB_W:0] issue_ref = {issue_pipe, issue_slot};

  function automatic int ref_index(logic [ROB_W:0] beat_ref);
    return int'(beat_ref[ROB_W]) * SLOTS + int'(beat_ref[ROB_W-1:0]);
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < IDS; i++) begin
        gen_seq_q[i] <= '0;
        out_seq_q[i] <= '0;
      end
    end else begin
      if (gen_go) gen_seq_q[gen_id] <= gen_seq_q[gen_id] + 1'b1;
      if (issue) out_seq_q[issue_id] <= out_seq_q[issue_id] + 1'b1;
    end
  end

  always @(posedge clk) begin
    if (gen_go) slot_seq_q[ref_index(gen_ref)] <= gen_seq_q[gen_id];
  end

  // --------------------------------------------------------------------------
  // Obligation of the pipelines, assumed by the proof
  // --------------------------------------------------------------------------

  a_rd_fill_open : assert property (@(posedge clk) disable iff (!rst_n)
      (!fill0_valid || (busy0[fill0_slot] && !filled0[fill0_slot])) &&
      (!fill1_valid || (busy1[fill1_slot] && !filled1[fill1_slot])))
  else $error("snd_axi_read_fv_chk %m: line filled into a slot without a beat or with a line");

  // --------------------------------------------------------------------------
  // Proved property, to the bounded depth
  // --------------------------------------------------------------------------

  a_rd_order : assert property (@(posedge clk) disable iff (!rst_n) issue |->
      slot_seq_q[ref_index(issue_ref)] == out_seq_q[issue_id])
  else $error("snd_axi_read_fv_chk %m: beat %0d of ID %0d sent as beat %0d", slot_seq_q[ref_index(issue_ref)],
      issue_id, out_seq_q[issue_id]);

endmodule
