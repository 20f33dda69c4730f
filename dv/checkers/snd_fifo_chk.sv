// ============================================================================
// snd_fifo_chk.sv : bound checks of the flop FIFO
// ============================================================================

module snd_fifo_chk #(
    parameter int WIDTH = 8,
    parameter int DEPTH = 4,
    parameter int CNT_W = 3
) (
    input logic             clk,
    input logic             rst_n,
    input logic             in_valid,
    input logic             in_ready,
    input logic [WIDTH-1:0] in_data,
    input logic             out_valid,
    input logic             out_ready,
    input logic [WIDTH-1:0] out_data,
    input logic [CNT_W-1:0] count
);

  wire push = in_valid && in_ready;
  wire pop  = out_valid && out_ready;

  // --------------------------------------------------------------------------
  // Flags and count
  // --------------------------------------------------------------------------

  a_count_bound : assert property (@(posedge clk) disable iff (!rst_n) count <= CNT_W'(DEPTH))
  else $error("snd_fifo_chk %m: count %0d above depth %0d", count, DEPTH);

  a_ready_not_full : assert property (@(posedge clk) disable iff (!rst_n) in_ready == (count != CNT_W'(DEPTH)))
  else $error("snd_fifo_chk %m: in_ready disagrees with count %0d", count);

  a_valid_not_empty : assert property (@(posedge clk) disable iff (!rst_n) out_valid == (count != '0))
  else $error("snd_fifo_chk %m: out_valid disagrees with count %0d", count);

  a_no_push_full : assert property (@(posedge clk) disable iff (!rst_n) push |-> count < CNT_W'(DEPTH))
  else $error("snd_fifo_chk %m: push into a full FIFO");

  a_no_pop_empty : assert property (@(posedge clk) disable iff (!rst_n) pop |-> count != '0)
  else $error("snd_fifo_chk %m: pop from an empty FIFO");

  // The antecedent samples the reset too. Where the reset is released on a
  // clock edge, the disable sees it high while the FIFO ignored that edge.
  a_count_step : assert property (@(posedge clk) disable iff (!rst_n)
      rst_n |=> count == $past(count) + CNT_W'($past(push)) - CNT_W'($past(pop)))
  else $error("snd_fifo_chk %m: count moved by other than pushes less pops");

  a_flags_known : assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({in_ready, out_valid, count}))
  else $error("snd_fifo_chk %m: unknown flag or count");

  // --------------------------------------------------------------------------
  // Order
  // --------------------------------------------------------------------------

  // Reference queue with its head in entry 0, as in the formal wrapper
  logic [WIDTH-1:0] ref_q[DEPTH];
  logic [CNT_W-1:0] ref_count_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_count_q <= '0;
    end else begin
      ref_count_q <= ref_count_q + CNT_W'(push) - CNT_W'(pop);
    end
  end

  always @(posedge clk) begin
    for (int i = 0; i < DEPTH; i++) begin
      if (push && (i == int'(ref_count_q) - int'(pop))) begin
        ref_q[i] <= in_data;
      end else if (pop && (i + 1 < DEPTH)) begin
        ref_q[i] <= ref_q[i+1];
      end
    end
  end

  a_ref_count : assert property (@(posedge clk) disable iff (!rst_n) count == ref_count_q)
  else $error("snd_fifo_chk %m: count %0d, %0d words pushed and not popped", count, ref_count_q);

  a_head_order : assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> out_data == ref_q[0])
  else $error("snd_fifo_chk %m: head %h, expected %h", out_data, ref_q[0]);

  // Shadow queue of pushed words, compared with the head at every pop
  logic [WIDTH-1:0] expect_q[$];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expect_q.delete();
    end else begin
      if (pop) begin
        if (expect_q.size() == 0) begin
          $error("snd_fifo_chk %m: pop with no word in the shadow queue");
        end else begin
          if (out_data !== expect_q[0]) begin
            $error("snd_fifo_chk %m: popped %h, expected %h", out_data, expect_q[0]);
          end
          void'(expect_q.pop_front());
        end
      end
      if (push) begin
        expect_q.push_back(in_data);
      end
    end
  end

endmodule
