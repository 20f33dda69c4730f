// ============================================================================
// snd_vec_count.v : store entries held by vector ops, and their limit
// ============================================================================

module snd_vec_count #(
    parameter LIMIT = 96,
    parameter W     = 7
) (
    clk,
    rst_n,
    take,
    retire,
    room,
    room_next
);

  input wire clk;
  input wire rst_n;

  // A vector op takes a store entry at acceptance and frees it as it retires
  input wire take;
  input wire retire;

  // Room for one more below the limit
  output wire room;
  output wire room_next;

  localparam [W-1:0] LAST = LIMIT;

  reg [W-1:0] vc_count_q;
  reg vc_room_q;

  // The room flag is registered, so that no compare lies on the accept path
  wire [W-1:0] vc_count_next = vc_count_q + {{(W - 1) {1'b0}}, take} - {{(W - 1) {1'b0}}, retire};

  assign room_next = (vc_count_next < LAST);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vc_count_q <= {W{1'b0}};
      vc_room_q  <= 1'b1;
    end else begin
      vc_count_q <= vc_count_next;
      vc_room_q  <= room_next;
    end
  end

  assign room = vc_room_q;

endmodule
