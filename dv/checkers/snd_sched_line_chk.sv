// ============================================================================
// snd_sched_line_chk.sv : one DRAM operation per line at the scheduler
// ============================================================================

module snd_sched_line_chk #(
    parameter int LINE_W = 33,
    parameter int ID_W   = 7
) (
    input logic              clk,
    input logic              rst_n,
    input logic              rd_cmd_valid,
    input logic [LINE_W-1:0] rd_cmd_addr,
    input logic [  ID_W-1:0] rd_cmd_id,
    input logic              wr_cmd_valid,
    input logic [LINE_W-1:0] wr_cmd_addr,
    input logic [  ID_W-1:0] wr_cmd_id,
    input logic              rd_data_valid,
    input logic [  ID_W-1:0] rd_data_id,
    input logic              wr_done_valid,
    input logic [  ID_W-1:0] wr_done_id
);

  localparam int IDS = 1 << ID_W;

  // --------------------------------------------------------------------------
  // Shadow of the operations outstanding, by ID
  // --------------------------------------------------------------------------

  logic [IDS-1:0] rd_out_q;
  logic [IDS-1:0] wr_out_q;
  logic [LINE_W-1:0] rd_line_q[IDS];
  logic [LINE_W-1:0] wr_line_q[IDS];

  // Lines with an operation outstanding, with its count, for the reports
  int unsigned line_ops[logic [LINE_W-1:0]];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_out_q <= '0;
      wr_out_q <= '0;
      line_ops.delete();
    end else begin
      if (rd_data_valid && rd_out_q[rd_data_id]) begin
        rd_out_q[rd_data_id] <= 1'b0;
        line_drop(rd_line_q[rd_data_id]);
      end
      if (wr_done_valid && wr_out_q[wr_done_id]) begin
        wr_out_q[wr_done_id] <= 1'b0;
        line_drop(wr_line_q[wr_done_id]);
      end
      if (rd_cmd_valid) begin
        rd_out_q[rd_cmd_id]  <= 1'b1;
        rd_line_q[rd_cmd_id] <= rd_cmd_addr;
        line_add(rd_cmd_addr);
      end
      if (wr_cmd_valid) begin
        wr_out_q[wr_cmd_id]  <= 1'b1;
        wr_line_q[wr_cmd_id] <= wr_cmd_addr;
        line_add(wr_cmd_addr);
      end
    end
  end

  function automatic void line_add(logic [LINE_W-1:0] line);
    if (line_ops.exists(line)) line_ops[line]++;
    else line_ops[line] = 1;
  endfunction

  function automatic void line_drop(logic [LINE_W-1:0] line);
    if (!line_ops.exists(line)) return;
    if (line_ops[line] <= 1) line_ops.delete(line);
    else line_ops[line]--;
  endfunction

  // --------------------------------------------------------------------------
  // Line matches against the shadow, as of the start of the cycle
  // --------------------------------------------------------------------------

  // A return in this cycle still counts, because the next command for a line
  // must come in a later cycle than the return of the previous one
  logic [IDS-1:0] rd_cmd_hits_rd;
  logic [IDS-1:0] rd_cmd_hits_wr;
  logic [IDS-1:0] wr_cmd_hits_rd;
  logic [IDS-1:0] wr_cmd_hits_wr;

  for (genvar i = 0; i < IDS; i++) begin : g_match
    assign rd_cmd_hits_rd[i] = rd_out_q[i] && rd_line_q[i] == rd_cmd_addr;
    assign rd_cmd_hits_wr[i] = wr_out_q[i] && wr_line_q[i] == rd_cmd_addr;
    assign wr_cmd_hits_rd[i] = rd_out_q[i] && rd_line_q[i] == wr_cmd_addr;
    assign wr_cmd_hits_wr[i] = wr_out_q[i] && wr_line_q[i] == wr_cmd_addr;
  end

  logic same_cycle_pair;
  assign same_cycle_pair = rd_cmd_valid && wr_cmd_valid && rd_cmd_addr == wr_cmd_addr;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

  a_rd_line_free : assert property (@(posedge clk) disable iff (!rst_n)
      rd_cmd_valid |-> (rd_cmd_hits_rd | rd_cmd_hits_wr) == '0)
  else $error("snd_sched_line_chk %m: read command for line %h while an earlier %s of it is outstanding",
              rd_cmd_addr, (rd_cmd_hits_wr != '0) ? "write" : "read");

  a_wr_line_free : assert property (@(posedge clk) disable iff (!rst_n)
      wr_cmd_valid |-> (wr_cmd_hits_rd | wr_cmd_hits_wr) == '0)
  else $error("snd_sched_line_chk %m: write command for line %h while an earlier %s of it is outstanding",
              wr_cmd_addr, (wr_cmd_hits_wr != '0) ? "write" : "read");

  a_rd_wr_same_line : assert property (@(posedge clk) disable iff (!rst_n) !same_cycle_pair)
  else $error("snd_sched_line_chk %m: read and write commands for line %h in one cycle", rd_cmd_addr);

  // An ID may be given again in the cycle of its own return
  a_rd_id_unique : assert property (@(posedge clk) disable iff (!rst_n)
      rd_cmd_valid |-> !rd_out_q[rd_cmd_id] || (rd_data_valid && rd_data_id == rd_cmd_id))
  else $error("snd_sched_line_chk %m: read id %0d reused while outstanding", rd_cmd_id);

  a_wr_id_unique : assert property (@(posedge clk) disable iff (!rst_n)
      wr_cmd_valid |-> !wr_out_q[wr_cmd_id] || (wr_done_valid && wr_done_id == wr_cmd_id))
  else $error("snd_sched_line_chk %m: write id %0d reused while outstanding", wr_cmd_id);

endmodule
