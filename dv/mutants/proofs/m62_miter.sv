// ============================================================================
// m62_miter.sv : vector store count against its M62 copy, room reset value
// ============================================================================

module m62_miter (
    input logic clk,
    input logic rst_n,
    input logic take,
    input logic retire,
    input logic read
);

  // --------------------------------------------------------------------------
  // Both copies on the same inputs
  // --------------------------------------------------------------------------

  logic room[2];
  logic room_next[2];

  snd_vec_count u_rtl (
      .clk      (clk),
      .rst_n    (rst_n),
      .take     (take),
      .retire   (retire),
      .room     (room[0]),
      .room_next(room_next[0])
  );

  snd_vec_count_mut u_mut (
      .clk      (clk),
      .rst_n    (rst_n),
      .take     (take),
      .retire   (retire),
      .room     (room[1]),
      .room_next(room_next[1])
  );

  // --------------------------------------------------------------------------
  // Environment
  // --------------------------------------------------------------------------

  // Both copies start in reset. The tracker reads room only with a request
  // (read), and presents none while in reset or in the first cycle after it
  // (a_no_req_after_reset of the tracker checker).
  logic started_q = 1'b0;
  logic rst_n_q = 1'b0;

  always @(posedge clk) begin
    started_q <= 1'b1;
    rst_n_q   <= rst_n;
  end

  always @(*) begin
    if (!started_q) assume (!rst_n);
    if (!rst_n || !rst_n_q) assume (!read);
  end

  // --------------------------------------------------------------------------
  // Equal outputs where they are read, equal count at every cycle
  // --------------------------------------------------------------------------

  always @(*) begin
    if (started_q) begin
      assert (room_next[0] == room_next[1]);
      assert (!read || (room[0] == room[1]));
      assert (u_rtl.vc_count_q == u_mut.vc_count_q);
      if (rst_n && rst_n_q) assert (u_rtl.vc_room_q == u_mut.vc_room_q);
    end
  end

  // The copies differ while the reader is held off
  always @(*) begin
    if (started_q) cover (room[0] != room[1]);
  end

endmodule
