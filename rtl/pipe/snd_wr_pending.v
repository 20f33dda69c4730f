// ============================================================================
// snd_wr_pending.v : lines with a write-back in flight
// ============================================================================

module snd_wr_pending (
    clk,
    rst_n,
    req_line,
    hit,
    hit_index,
    hit_done,
    a_want,
    a_ready,
    a_index,
    a_take,
    a_line,
    b_ready,
    b_index,
    b_take,
    b_line,
    done_valid,
    done_id,
    busy
);

  `include "snd_params.vh"
  `include "snd_ops.vh"
  `include "snd_pipe.vh"

  input wire clk;
  input wire rst_n;

  // Lookup of the presented request
  input wire [SUB_LINE_W-1:0] req_line;
  output wire hit;
  output wire [WP_W-1:0] hit_index;
  output wire hit_done;

  // Allocation: port a takes the lowest free slot, port b the highest
  input wire a_want;
  output wire a_ready;
  output wire [WP_W-1:0] a_index;
  input wire a_take;
  input wire [SUB_LINE_W-1:0] a_line;
  output wire b_ready;
  output wire [WP_W-1:0] b_index;
  input wire b_take;
  input wire [SUB_LINE_W-1:0] b_line;

  // Write completion, by slot
  input wire done_valid;
  input wire [WP_W-1:0] done_id;

  // Occupancy
  output wire [WP_SLOTS-1:0] busy;

  function [WP_W-1:0] first_slot;
    input [WP_SLOTS-1:0] vec;
    integer i;
    begin
      first_slot = {WP_W{1'b0}};
      for (i = WP_SLOTS - 1; i >= 0; i = i - 1) begin
        if (vec[i]) begin
          first_slot = i[WP_W-1:0];
        end
      end
    end
  endfunction

  function [WP_W-1:0] last_slot;
    input [WP_SLOTS-1:0] vec;
    integer i;
    begin
      last_slot = {WP_W{1'b0}};
      for (i = 0; i < WP_SLOTS; i = i + 1) begin
        if (vec[i]) begin
          last_slot = i[WP_W-1:0];
        end
      end
    end
  endfunction

  reg     [  WP_SLOTS-1:0] wp_busy_q;
  reg     [SUB_LINE_W-1:0] wp_line_q    [0:WP_SLOTS-1];

  // ==========================================================================
  // Line CAM
  // ==========================================================================

  reg     [  WP_SLOTS-1:0] wp_hit_v;
  reg     [      WP_W-1:0] wp_hit_index;

  integer                  v;
  always @(*) begin
    wp_hit_index = {WP_W{1'b0}};
    for (v = 0; v < WP_SLOTS; v = v + 1) begin
      wp_hit_v[v] = wp_busy_q[v] && (wp_line_q[v] == req_line);
      if (wp_hit_v[v]) begin
        wp_hit_index = wp_hit_index | v[WP_W-1:0];
      end
    end
  end

  // Hit on the slot whose write completes this cycle, from the hit vector
  reg [WP_SLOTS-1:0] wp_done_v;
  always @(*) begin
    for (v = 0; v < WP_SLOTS; v = v + 1) begin
      wp_done_v[v] = done_valid && (done_id == v[WP_W-1:0]);
    end
  end

  assign hit       = (wp_hit_v != {WP_SLOTS{1'b0}});
  assign hit_index = wp_hit_index;
  assign hit_done  = ((wp_hit_v & wp_done_v) != {WP_SLOTS{1'b0}});

  // ==========================================================================
  // Free slots
  // ==========================================================================

  // Both picks come from registers. Port b takes the last free slot only
  // while port a has no request, so that the two never take one slot and
  // port b does not wait on the decision of port a.
  wire [WP_SLOTS-1:0] wp_free = ~wp_busy_q;

  assign a_index = first_slot(wp_free);
  assign b_index = last_slot(wp_free);
  assign a_ready = (wp_free != {WP_SLOTS{1'b0}});
  assign b_ready = a_ready && ((a_index != b_index) || !a_want);
  assign busy    = wp_busy_q;

  // ==========================================================================
  // State
  // ==========================================================================

  integer s;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wp_busy_q <= {WP_SLOTS{1'b0}};
    end else begin
      for (s = 0; s < WP_SLOTS; s = s + 1) begin
        if (done_valid && (done_id == s[WP_W-1:0])) begin
          wp_busy_q[s] <= 1'b0;
        end
        if ((a_take && (a_index == s[WP_W-1:0])) || (b_take && (b_index == s[WP_W-1:0]))) begin
          wp_busy_q[s] <= 1'b1;
        end
      end
    end
  end

  // Line addresses, valid only while a slot is busy
  always @(posedge clk) begin
    for (s = 0; s < WP_SLOTS; s = s + 1) begin
      if (a_take && (a_index == s[WP_W-1:0])) begin
        wp_line_q[s] <= a_line;
      end
      if (b_take && (b_index == s[WP_W-1:0])) begin
        wp_line_q[s] <= b_line;
      end
    end
  end

endmodule
