// ============================================================================
// snd_free_list.v : count-up free list with recycled indices
// ============================================================================

module snd_free_list #(
    parameter N = 512,
    parameter W = 9
) (
    clk,
    rst_n,
    out_valid,
    out_next,
    out_index,
    take,
    free_valid,
    free_index
);

  input wire clk;
  input wire rst_n;

  // Allocation
  output wire out_valid;
  output wire out_next;
  output wire [W-1:0] out_index;
  input wire take;

  // Return
  input wire free_valid;
  input wire [W-1:0] free_index;

  localparam PF_DEPTH = 3;
  localparam PF_CNT_W = 2;
  localparam [PF_CNT_W-1:0] PF_ISSUE_MAX = PF_DEPTH - 1;
  localparam [W:0] LAST = N;

  // ==========================================================================
  // Fresh indices
  // ==========================================================================

  // Indices 0 to N-1 are handed out in order after reset, so no loop fills
  // the list. Returned indices come back through the RAM queue below.
  // The flag of a fresh index left is kept in its own register, so that the
  // valid output and the index select start from flops.
  reg [W:0] fl_fresh_q;
  reg fl_fresh_avail_q;

  // ==========================================================================
  // Returned indices
  // ==========================================================================

  reg [W-1:0] fl_wr_ptr_q;
  reg [W-1:0] fl_rd_ptr_q;
  reg [W:0] fl_ram_cnt_q;
  reg fl_land_q;
  reg [PF_CNT_W-1:0] fl_pf_cnt_q;
  reg [W-1:0] fl_pf_q[0:PF_DEPTH-1];
  wire [W-1:0] fl_ram_rd_data;

  wire fl_pop_fresh = take && fl_fresh_avail_q;
  wire fl_pop_pf = take && !fl_fresh_avail_q;

  // Prefetch occupancy at the end of this cycle, before the next read lands.
  // A read is issued on registered counts alone, taking no credit for a pop
  // in this cycle, so that the caller's take does not reach the RAM address.
  // Three prefetch places then keep one index a cycle flowing.
  wire [PF_CNT_W-1:0] fl_pf_after = fl_pf_cnt_q - {1'b0, fl_pop_pf} + {1'b0, fl_land_q};
  wire fl_rd_issue = (fl_ram_cnt_q != {(W + 1) {1'b0}}) && ((fl_pf_cnt_q + {1'b0, fl_land_q}) <= PF_ISSUE_MAX);

  // The valid flag of the next cycle, for a caller that registers its choice
  wire fl_fresh_next = fl_pop_fresh ? (fl_fresh_q != LAST - 1'b1) : fl_fresh_avail_q;

  assign out_valid = fl_fresh_avail_q || (fl_pf_cnt_q != 2'd0);
  assign out_next  = fl_fresh_next || (fl_pf_after != 2'd0);
  assign out_index = fl_fresh_avail_q ? fl_fresh_q[W-1:0] : fl_pf_q[0];

  snd_ram_1r1w #(
      .DEPTH (N),
      .WIDTH (W),
      .MASK_W(1)
  ) u_ram (
      .clk    (clk),
      .wr_en  (free_valid),
      .wr_addr(fl_wr_ptr_q),
      .wr_data(free_index),
      .wr_mask(1'b1),
      .rd_en  (fl_rd_issue),
      .rd_addr(fl_rd_ptr_q),
      .rd_data(fl_ram_rd_data)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fl_fresh_q       <= {(W + 1) {1'b0}};
      fl_fresh_avail_q <= 1'b1;
      fl_wr_ptr_q      <= {W{1'b0}};
      fl_rd_ptr_q      <= {W{1'b0}};
      fl_ram_cnt_q     <= {(W + 1) {1'b0}};
      fl_land_q        <= 1'b0;
      fl_pf_cnt_q      <= 2'd0;
    end else begin
      if (fl_pop_fresh) begin
        fl_fresh_q <= fl_fresh_q + 1'b1;
      end
      fl_fresh_avail_q <= fl_fresh_next;
      if (free_valid) begin
        fl_wr_ptr_q <= fl_wr_ptr_q + 1'b1;
      end
      if (fl_rd_issue) begin
        fl_rd_ptr_q <= fl_rd_ptr_q + 1'b1;
      end
      fl_ram_cnt_q <= fl_ram_cnt_q + {{W{1'b0}}, free_valid} - {{W{1'b0}}, fl_rd_issue};
      fl_land_q    <= fl_rd_issue;
      fl_pf_cnt_q  <= fl_pf_after;
    end
  end

  // Prefetch queue, head in slot 0. A landing word goes behind the words
  // that stay.
  wire [PF_CNT_W-1:0] fl_land_at = fl_pf_cnt_q - {1'b0, fl_pop_pf};

  integer p;
  always @(posedge clk) begin
    for (p = 0; p < PF_DEPTH; p = p + 1) begin
      if (fl_land_q && (fl_land_at == p[1:0])) begin
        fl_pf_q[p] <= fl_ram_rd_data;
      end else if (fl_pop_pf && (p < PF_DEPTH - 1)) begin
        fl_pf_q[p] <= fl_pf_q[p+1];
      end
    end
  end

endmodule
