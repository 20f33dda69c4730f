// ============================================================================
// snd_ram_1r1w.v : one-read one-write RAM wrapper with write mask
// ============================================================================

module snd_ram_1r1w #(
    parameter DEPTH  = 64,
    parameter WIDTH  = 64,
    parameter MASK_W = 1,
    parameter ADDR_W = $clog2(DEPTH)
) (
    input  wire              clk,
    input  wire              wr_en,
    input  wire [ADDR_W-1:0] wr_addr,
    input  wire [ WIDTH-1:0] wr_data,
    input  wire [MASK_W-1:0] wr_mask,
    input  wire              rd_en,
    input  wire [ADDR_W-1:0] rd_addr,
    output wire [ WIDTH-1:0] rd_data
);

  localparam GRAIN = WIDTH / MASK_W;

`ifdef SYNTHESIS

  // ==========================================================================
  // Macro selection
  // ==========================================================================

  // Arrays above FLOP_LIMIT bits go to the fakeregfile macros. The shallowest
  // macro that holds DEPTH is used, else the deepest one tiled by depth.
  localparam FLOP_LIMIT = 4096;
  localparam USE_MACRO = (DEPTH * WIDTH) > FLOP_LIMIT;
  localparam MACRO_SEL = (DEPTH <= 32) ? 0 : (DEPTH <= 64) ? 1 : 2;
  localparam MACRO_DEPTH = (MACRO_SEL == 0) ? 32 : (MACRO_SEL == 1) ? 64 : 128;
  localparam MACRO_WIDTH = (MACRO_SEL == 0) ? 46 : 64;
  localparam MACRO_ADDR_W = $clog2(MACRO_DEPTH);
  localparam ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam COLS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam PAD_WIDTH = COLS * MACRO_WIDTH;
  localparam LOW_ADDR_W = (ADDR_W < MACRO_ADDR_W) ? ADDR_W : MACRO_ADDR_W;

  generate
    if (USE_MACRO) begin : g_macro

      // ======================================================================
      // Tiled macros
      // ======================================================================

      wire [   PAD_WIDTH-1:0] ram_wr_data_pad;
      wire [   PAD_WIDTH-1:0] ram_wr_bits_pad;
      wire [MACRO_ADDR_W-1:0] ram_wr_low;
      wire [MACRO_ADDR_W-1:0] ram_rd_low;
      wire [       ROW_W-1:0] ram_wr_row;
      wire [       ROW_W-1:0] ram_rd_row;
      wire [   PAD_WIDTH-1:0] ram_rd_rows     [0:ROWS-1];
      reg  [       ROW_W-1:0] ram_rd_row_q;

      // Word mask widened to one bit per data bit, pad bits never written
      genvar bit_index;
      for (bit_index = 0; bit_index < PAD_WIDTH; bit_index = bit_index + 1) begin : g_bit
        if (bit_index < WIDTH) begin : g_data
          assign ram_wr_data_pad[bit_index] = wr_data[bit_index];
          assign ram_wr_bits_pad[bit_index] = wr_mask[bit_index/GRAIN];
        end else begin : g_pad
          assign ram_wr_data_pad[bit_index] = 1'b0;
          assign ram_wr_bits_pad[bit_index] = 1'b0;
        end
      end

      // Address split into macro row and word within the macro
      assign ram_wr_low = {{(MACRO_ADDR_W - LOW_ADDR_W) {1'b0}}, wr_addr[LOW_ADDR_W-1:0]};
      assign ram_rd_low = {{(MACRO_ADDR_W - LOW_ADDR_W) {1'b0}}, rd_addr[LOW_ADDR_W-1:0]};
      if (ROWS > 1) begin : g_rows
        assign ram_wr_row = wr_addr[ADDR_W-1:MACRO_ADDR_W];
        assign ram_rd_row = rd_addr[ADDR_W-1:MACRO_ADDR_W];
      end else begin : g_one_row
        assign ram_wr_row = 1'b0;
        assign ram_rd_row = 1'b0;
      end

      // The row of the last read picks the output, as the macros register
      // their read data.
      always @(posedge clk) begin
        if (rd_en) begin
          ram_rd_row_q <= ram_rd_row;
        end
      end

      genvar row;
      genvar col;
      for (row = 0; row < ROWS; row = row + 1) begin : g_row
        wire ram_row_wen = wr_en && (ram_wr_row == row);
        wire ram_row_ren = rd_en && (ram_rd_row == row);

        for (col = 0; col < COLS; col = col + 1) begin : g_col
          if (MACRO_SEL == 0) begin : g_32x46
            fakeregfile_32x46 u_macro (
                .rclk     (clk),
                .wclk     (clk),
                .ren_in   (ram_row_ren),
                .raddr_in (ram_rd_low),
                .rdata_out(ram_rd_rows[row][col*MACRO_WIDTH+:MACRO_WIDTH]),
                .wen_in   (ram_row_wen),
                .waddr_in (ram_wr_low),
                .wdata_in (ram_wr_data_pad[col*MACRO_WIDTH+:MACRO_WIDTH]),
                .wmask_in (ram_wr_bits_pad[col*MACRO_WIDTH+:MACRO_WIDTH])
            );
          end else if (MACRO_SEL == 1) begin : g_64x64
            fakeregfile_64x64 u_macro (
                .rclk     (clk),
                .wclk     (clk),
                .ren_in   (ram_row_ren),
                .raddr_in (ram_rd_low),
                .rdata_out(ram_rd_rows[row][col*MACRO_WIDTH+:MACRO_WIDTH]),
                .wen_in   (ram_row_wen),
                .waddr_in (ram_wr_low),
                .wdata_in (ram_wr_data_pad[col*MACRO_WIDTH+:MACRO_WIDTH]),
                .wmask_in (ram_wr_bits_pad[col*MACRO_WIDTH+:MACRO_WIDTH])
            );
          end else begin : g_128x64
            fakeregfile_128x64 u_macro (
                .rclk     (clk),
                .wclk     (clk),
                .ren_in   (ram_row_ren),
                .raddr_in (ram_rd_low),
                .rdata_out(ram_rd_rows[row][col*MACRO_WIDTH+:MACRO_WIDTH]),
                .wen_in   (ram_row_wen),
                .waddr_in (ram_wr_low),
                .wdata_in (ram_wr_data_pad[col*MACRO_WIDTH+:MACRO_WIDTH]),
                .wmask_in (ram_wr_bits_pad[col*MACRO_WIDTH+:MACRO_WIDTH])
            );
          end
        end
      end

      // Row select as an AND-OR tree, so a row count that is not a power of
      // two leaves no index past the end.
      wire [PAD_WIDTH-1:0] ram_rd_pick[0:ROWS];
      assign ram_rd_pick[0] = {PAD_WIDTH{1'b0}};
      for (row = 0; row < ROWS; row = row + 1) begin : g_pick
        assign ram_rd_pick[row+1] = ram_rd_pick[row] | ({PAD_WIDTH{ram_rd_row_q == row}} & ram_rd_rows[row]);
      end
      assign rd_data = ram_rd_pick[ROWS][WIDTH-1:0];

    end else begin : g_flops

      // ======================================================================
      // Flops
      // ======================================================================

      reg     [WIDTH-1:0] mem_q     [0:DEPTH-1];
      reg     [WIDTH-1:0] rd_data_q;

      integer             g;
      always @(posedge clk) begin
        if (wr_en) begin
          for (g = 0; g < MASK_W; g = g + 1) begin
            if (wr_mask[g]) begin
              mem_q[wr_addr][g*GRAIN+:GRAIN] <= wr_data[g*GRAIN+:GRAIN];
            end
          end
        end
        if (rd_en) begin
          rd_data_q <= mem_q[rd_addr];
        end
      end

      assign rd_data = rd_data_q;

    end
  endgenerate

`else

  // Behavioral array. A read of the address written in the same cycle
  // returns the old word here, but callers must bypass it, because the
  // macros behind this wrapper in synthesis do not promise that.
  reg [WIDTH-1:0] mem_q[0:DEPTH-1];
  reg [WIDTH-1:0] rd_data_q;

  integer g;
  always @(posedge clk) begin
    if (wr_en) begin
      for (g = 0; g < MASK_W; g = g + 1) begin
        if (wr_mask[g]) begin
          mem_q[wr_addr][g*GRAIN+:GRAIN] <= wr_data[g*GRAIN+:GRAIN];
        end
      end
    end
    if (rd_en) begin
      rd_data_q <= mem_q[rd_addr];
    end
  end

  assign rd_data = rd_data_q;

`endif

endmodule
