// ============================================================================
// snd_free_list_formal.sv : formal wrapper of the pipeline free list
// ============================================================================

module snd_free_list_formal #(
    parameter int N = 8,
    parameter int W = 3
) (
    input logic         clk,
    input logic         rst_n,
    input logic         take,
    input logic         free_valid,
    input logic [W-1:0] free_index
);

  localparam int COUNT_W = W + 3;

  logic         out_valid;
  logic         out_next;
  logic [W-1:0] out_index;

  snd_free_list #(
      .N(N),
      .W(W)
  ) u_free_list (
      .clk       (clk),
      .rst_n     (rst_n),
      .out_valid (out_valid),
      .out_next  (out_next),
      .out_index (out_index),
      .take      (take),
      .free_valid(free_valid),
      .free_index(free_index)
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
  // Indices held by the caller
  // --------------------------------------------------------------------------

  logic [N-1:0] held_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q <= '0;
    end else begin
      for (int i = 0; i < N; i++) begin
        if (take && (out_index == W'(i))) begin
          held_q[i] <= 1'b1;
        end else if (free_valid && (free_index == W'(i))) begin
          held_q[i] <= 1'b0;
        end
      end
    end
  end

  // The caller takes only a valid index and returns only one it holds
  always @(*) begin
    if (rst_n && take) assume (out_valid);
    if (rst_n && free_valid) assume (held_q[free_index]);
  end

  // Indices inside the list: fresh ones, those in the RAM queue, the one
  // landing from the RAM and those in the prefetch queue
  wire [COUNT_W-1:0] listed = COUNT_W'(N) - COUNT_W'(u_free_list.fl_fresh_q) + COUNT_W'(u_free_list.fl_ram_cnt_q) +
      COUNT_W'(u_free_list.fl_land_q) + COUNT_W'(u_free_list.fl_pf_cnt_q);
  wire [COUNT_W-1:0] held_count = COUNT_W'($countones(held_q));

  // --------------------------------------------------------------------------
  // Properties
  // --------------------------------------------------------------------------

  f_fl_unique : assert property (@(posedge clk) !rst_n || !take || !held_q[out_index]);
  f_fl_range : assert property (@(posedge clk) !rst_n || !out_valid || int'(out_index) < N);
  f_fl_conserve : assert property (@(posedge clk) !rst_n || listed + held_count == COUNT_W'(N));

  // The next-cycle flag foretells the valid output, and the fresh flag
  // follows its count
  logic next_q;
  logic next_known_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_q       <= 1'b0;
      next_known_q <= 1'b0;
    end else begin
      next_q       <= out_next;
      next_known_q <= 1'b1;
    end
  end

  f_fl_next : assert property (@(posedge clk) !rst_n || !next_known_q || (out_valid == next_q));
  f_fl_fresh : assert property (@(posedge clk) !rst_n ||
      (u_free_list.fl_fresh_avail_q == (int'(u_free_list.fl_fresh_q) != N)));

endmodule
