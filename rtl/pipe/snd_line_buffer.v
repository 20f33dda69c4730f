// ============================================================================
// snd_line_buffer.v : RMW line buffers with byte-valid and poison state
// ============================================================================

module snd_line_buffer (
    clk,
    rst_n,
    alloc_mask,
    fill_valid,
    fill_buf,
    fill_all,
    fill_data,
    fill_poison,
    fill_dirty,
    fill_corrected,
    merge_valid,
    merge_buf,
    merge_data,
    merge_strb,
    merge_full,
    save_valid,
    save_buf,
    save_data,
    save_poison,
    save_dirty,
    save_corrected,
    save_hot,
    rd0_valid,
    rd0_row,
    rd0_data,
    rd1_valid,
    rd1_row,
    rd1_data,
    vmask_buf,
    vmask,
    poison,
    dirty,
    corrected,
    full_write,
    hot
);

  `include "snd_params.vh"
  `include "snd_ops.vh"
  `include "snd_pipe.vh"

  input wire clk;
  input wire rst_n;

  // Allocation clears a buffer's state
  input wire [BUFFERS-1:0] alloc_mask;

  // Fill: only bytes without a valid bit take the fill data
  input wire fill_valid;
  input wire [BUF_W-1:0] fill_buf;
  input wire fill_all;
  input wire [LINE_W-1:0] fill_data;
  input wire fill_poison;
  input wire fill_dirty;
  input wire fill_corrected;

  // Immediate merge of a write
  input wire merge_valid;
  input wire [BUF_W-1:0] merge_buf;
  input wire [LINE_W-1:0] merge_data;
  input wire [STRB_W-1:0] merge_strb;
  input wire merge_full;

  // Save of a working line
  input wire save_valid;
  input wire [BUF_W-1:0] save_buf;
  input wire [LINE_W-1:0] save_data;
  input wire save_poison;
  input wire save_dirty;
  input wire save_corrected;
  input wire save_hot;

  // One read per bank, data in the next cycle
  input wire rd0_valid;
  input wire [ROW_W-1:0] rd0_row;
  output wire [LINE_W-1:0] rd0_data;
  input wire rd1_valid;
  input wire [ROW_W-1:0] rd1_row;
  output wire [LINE_W-1:0] rd1_data;

  // State
  input wire [BUF_W-1:0] vmask_buf;
  output wire [STRB_W-1:0] vmask;
  output wire [BUFFERS-1:0] poison;
  output wire [BUFFERS-1:0] dirty;
  output wire [BUFFERS-1:0] corrected;
  output wire [BUFFERS-1:0] full_write;
  output wire [BUFFERS-1:0] hot;


  // ==========================================================================
  // Write ports by bank: fill, then merge, then save
  // ==========================================================================

  reg [STRB_W-1:0] lb_valid_q[0:BUFFERS-1];
  reg [BUFFERS-1:0] lb_poison_q;
  reg [BUFFERS-1:0] lb_dirty_q;
  reg [BUFFERS-1:0] lb_corrected_q;
  reg [BUFFERS-1:0] lb_full_q;
  reg [BUFFERS-1:0] lb_hot_q;

  // A buffer allocated this cycle starts from nothing, whatever its last
  // owner left in these flops.
  wire [STRB_W-1:0] lb_fill_mask = fill_all ? {STRB_W{1'b1}} : ~lb_valid_q[fill_buf];
  wire [LINE_W-1:0] lb_rd_data[0:1];

  genvar b;
  generate
    for (b = 0; b < 2; b = b + 1) begin : g_bank
      wire fill_here = fill_valid && (fill_buf[0] == b);
      wire merge_here = merge_valid && (merge_buf[0] == b);
      wire save_here = save_valid && (save_buf[0] == b);
      wire wr_en = fill_here || merge_here || save_here;

      // The tracker gives each bank one writer a cycle. The merge is the
      // last choice, so that the accept decision reaches only the write
      // enable and not the macro's address and data pins.
      wire [ ROW_W-1:0] wr_row = fill_here ? fill_buf[BUF_W-1:1] : save_here ? save_buf[BUF_W-1:1] :
          merge_buf[BUF_W-1:1];
      wire [LINE_W-1:0] wr_data = fill_here ? fill_data : save_here ? save_data : merge_data;
      wire [STRB_W-1:0] wr_mask = fill_here ? lb_fill_mask : save_here ? {STRB_W{1'b1}} : merge_strb;
      wire rd_en = (b == 0) ? rd0_valid : rd1_valid;
      wire [ROW_W-1:0] rd_row = (b == 0) ? rd0_row : rd1_row;

      snd_ram_1r1w #(
          .DEPTH (ROWS),
          .WIDTH (LINE_W),
          .MASK_W(STRB_W)
      ) u_bank (
          .clk    (clk),
          .wr_en  (wr_en),
          .wr_addr(wr_row),
          .wr_data(wr_data),
          .wr_mask(wr_mask),
          .rd_en  (rd_en),
          .rd_addr(rd_row),
          .rd_data(lb_rd_data[b])
      );
    end
  endgenerate

  assign rd0_data = lb_rd_data[0];
  assign rd1_data = lb_rd_data[1];

  // ==========================================================================
  // Byte-valid masks and line state
  // ==========================================================================

  // Masks are set up on allocation, so they need no reset
  integer i;
  always @(posedge clk) begin
    for (i = 0; i < BUFFERS; i = i + 1) begin
      if (alloc_mask[i]) begin
        lb_valid_q[i] <= {STRB_W{1'b0}};
      end
      if ((fill_valid && (fill_buf == i[BUF_W-1:0])) || (save_valid && (save_buf == i[BUF_W-1:0]))) begin
        lb_valid_q[i] <= {STRB_W{1'b1}};
      end
      if (merge_valid && (merge_buf == i[BUF_W-1:0])) begin
        lb_valid_q[i] <= merge_full ? {STRB_W{1'b1}} : ((alloc_mask[i] ? {STRB_W{1'b0}} : lb_valid_q[i]) | merge_strb);
      end
    end
  end

  // A full write merged ahead of the fill keeps an uncorrectable fill from
  // poisoning the line. Partial writes leave poison as it is.
  wire [BUFFERS-1:0] lb_dirty_base = lb_dirty_q & ~alloc_mask;
  wire [BUFFERS-1:0] lb_full_base = lb_full_q & ~alloc_mask;

  integer j;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lb_poison_q    <= {BUFFERS{1'b0}};
      lb_dirty_q     <= {BUFFERS{1'b0}};
      lb_corrected_q <= {BUFFERS{1'b0}};
      lb_full_q      <= {BUFFERS{1'b0}};
      lb_hot_q       <= {BUFFERS{1'b0}};
    end else begin
      for (j = 0; j < BUFFERS; j = j + 1) begin
        if (alloc_mask[j]) begin
          lb_poison_q[j]    <= 1'b0;
          lb_dirty_q[j]     <= 1'b0;
          lb_corrected_q[j] <= 1'b0;
          lb_full_q[j]      <= 1'b0;
          lb_hot_q[j]       <= 1'b0;
        end
        if (fill_valid && (fill_buf == j[BUF_W-1:0])) begin
          lb_poison_q[j]    <= fill_poison && !lb_full_base[j];
          lb_dirty_q[j]     <= lb_dirty_base[j] || fill_dirty;
          lb_corrected_q[j] <= fill_corrected;
          lb_hot_q[j]       <= 1'b0;
        end
        if (merge_valid && (merge_buf == j[BUF_W-1:0])) begin
          lb_dirty_q[j] <= lb_dirty_base[j] || merge_full || (merge_strb != {STRB_W{1'b0}});
          if (merge_full) begin
            lb_poison_q[j] <= 1'b0;
            lb_full_q[j]   <= 1'b1;
          end
        end
        if (save_valid && (save_buf == j[BUF_W-1:0])) begin
          lb_poison_q[j]    <= save_poison;
          lb_dirty_q[j]     <= save_dirty;
          lb_corrected_q[j] <= save_corrected;
          lb_full_q[j]      <= 1'b0;
          lb_hot_q[j]       <= save_hot;
        end
      end
    end
  end

  assign vmask      = lb_valid_q[vmask_buf];
  assign poison     = lb_poison_q;
  assign dirty      = lb_dirty_q;
  assign corrected  = lb_corrected_q;
  assign full_write = lb_full_q;
  assign hot        = lb_hot_q;

endmodule
