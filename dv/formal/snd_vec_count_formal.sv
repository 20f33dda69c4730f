// ============================================================================
// snd_vec_count_formal.sv : formal wrapper of the vector store count
// ============================================================================

module snd_vec_count_formal #(
    parameter int N     = 8,
    parameter int W     = 3,
    parameter int LIMIT = 6,
    parameter int CNT_W = 3
) (
    input logic         clk,
    input logic         rst_n,
    input logic         take,
    input logic         take_vec,
    input logic [W-1:0] take_index,
    input logic         free_valid,
    input logic [W-1:0] free_index
);

  // The store entries come from a free list proved on its own, so a take
  // here is any entry not held. The tracker takes a vector op's entry only
  // with room below the limit, and the sequencer returns only entries held.
  logic [N-1:0] held_q;
  logic [N-1:0] vec_held_q;
  logic         room;
  logic         room_next_unused;

  wire          vec_take = take && take_vec;
  wire          vec_retire = free_valid && vec_held_q[free_index];

  snd_vec_count #(
      .LIMIT(LIMIT),
      .W    (CNT_W)
  ) u_vec_count (
      .clk      (clk),
      .rst_n    (rst_n),
      .take     (vec_take),
      .retire   (vec_retire),
      .room     (room),
      .room_next(room_next_unused)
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
  // Entries held, and those held by vector ops
  // --------------------------------------------------------------------------

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q     <= '0;
      vec_held_q <= '0;
    end else begin
      for (int i = 0; i < N; i++) begin
        if (take && (take_index == W'(i))) begin
          held_q[i]     <= 1'b1;
          vec_held_q[i] <= take_vec;
        end else if (free_valid && (free_index == W'(i))) begin
          held_q[i]     <= 1'b0;
          vec_held_q[i] <= 1'b0;
        end
      end
    end
  end

  always @(*) begin
    if (rst_n && take) assume (!held_q[take_index]);
    if (rst_n && take && take_vec) assume (room);
    if (rst_n && free_valid) assume (held_q[free_index]);
  end

  wire [CNT_W:0] vec_held_count = (CNT_W + 1)'($countones(vec_held_q));

  // --------------------------------------------------------------------------
  // Properties
  // --------------------------------------------------------------------------

  f_vec_count : assert property (@(posedge clk) !rst_n || ({1'b0, u_vec_count.vc_count_q} == vec_held_count));
  f_vec_limit : assert property (@(posedge clk) !rst_n || (int'(u_vec_count.vc_count_q) <= LIMIT));
  f_vec_room : assert property (@(posedge clk) !rst_n || (room == (int'(u_vec_count.vc_count_q) < LIMIT)));

endmodule
