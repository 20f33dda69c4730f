// ============================================================================
// snd_free_list_chk.sv : bound checks of the pipeline free lists
// ============================================================================

module snd_free_list_chk #(
    parameter int N = 512,
    parameter int W = 9
) (
    input logic         clk,
    input logic         rst_n,
    input logic         out_valid,
    input logic         out_next,
    input logic [W-1:0] out_index,
    input logic         take,
    input logic         free_valid,
    input logic [W-1:0] free_index,
    input logic [  W:0] fresh,
    input logic         fresh_avail,
    input logic [  W:0] ram_count,
    input logic         landing,
    input logic [  1:0] prefetch_count
);

  localparam int COUNT_W = W + 3;

  // --------------------------------------------------------------------------
  // Indices held by the caller
  // --------------------------------------------------------------------------

  logic [N-1:0] held_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q <= '0;
    end else begin
      if (free_valid) held_q[free_index] <= 1'b0;
      if (take) held_q[out_index] <= 1'b1;
    end
  end

  a_take_valid : assert property (@(posedge clk) disable iff (!rst_n) take |-> out_valid)
  else $error("snd_free_list_chk %m: index taken while none is offered");

  a_free_held : assert property (@(posedge clk) disable iff (!rst_n) free_valid |-> held_q[free_index])
  else $error("snd_free_list_chk %m: index %0d returned while not held", free_index);

  // --------------------------------------------------------------------------
  // Nothing handed out twice, nothing lost
  // --------------------------------------------------------------------------

  a_take_unique : assert property (@(posedge clk) disable iff (!rst_n) take |-> !held_q[out_index])
  else $error("snd_free_list_chk %m: index %0d handed out while held", out_index);

  a_index_range : assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> int'(out_index) < N)
  else $error("snd_free_list_chk %m: index %0d out of range", out_index);

  a_out_next : assert property (@(posedge clk) disable iff (!rst_n) out_next |=> out_valid)
  else $error("snd_free_list_chk %m: next-cycle flag set, no index the cycle after");

  a_out_none : assert property (@(posedge clk) disable iff (!rst_n) !out_next |=> !out_valid)
  else $error("snd_free_list_chk %m: next-cycle flag clear, index the cycle after");

  a_fresh_flag : assert property (@(posedge clk) disable iff (!rst_n) fresh_avail == (int'(fresh) != N))
  else $error("snd_free_list_chk %m: fresh flag %0d with %0d of %0d handed out", fresh_avail, fresh, N);

  // Fresh indices, the RAM queue, the word landing from it and the prefetch
  // queue hold every index that the caller does not
  wire [COUNT_W-1:0] listed = COUNT_W'(N) - COUNT_W'(fresh) + COUNT_W'(ram_count) + COUNT_W'(landing) +
      COUNT_W'(prefetch_count);

  a_conserve : assert property (@(posedge clk) disable iff (!rst_n) listed + COUNT_W'($countones(held_q)) == COUNT_W'(N))
  else $error("snd_free_list_chk %m: %0d indices listed and %0d held, of %0d", listed, $countones(held_q), N);

endmodule
