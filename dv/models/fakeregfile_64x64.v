// ============================================================================
// fakeregfile_64x64.v : simulation model of the ASAP7 register file macro
// ============================================================================

module fakeregfile_64x64 (
    input  wire        rclk,
    input  wire        ren_in,
    input  wire [ 5:0] raddr_in,
    output reg  [63:0] rdata_out,
    input  wire        wclk,
    input  wire        wen_in,
    input  wire [ 5:0] waddr_in,
    input  wire [63:0] wdata_in,
    input  wire [63:0] wmask_in
);

  localparam WORDS = 64;
  localparam BITS = 64;

  reg     [BITS-1:0] mem[0:WORDS-1];
  integer            i;

  // Write with a bit mask. An unknown enable or address spoils the array.
  always @(posedge wclk) begin
    if (wen_in === 1'b1 && !(^waddr_in === 1'bx)) begin
      mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end else if (wen_in !== 1'b0) begin
      for (i = 0; i < WORDS; i = i + 1) begin
        mem[i] <= {BITS{1'bx}};
      end
    end
  end

  // Registered read. The platform states nothing for a read of a word written
  // on the same edge, so the written bits read unknown, and the output holds
  // while ren_in is low.
  always @(posedge rclk) begin
    if (ren_in === 1'b1 && !(^raddr_in === 1'bx)) begin
      if (wen_in !== 1'b0 && waddr_in === raddr_in) begin
        rdata_out <= (mem[raddr_in] & ~wmask_in) | ({BITS{1'bx}} & wmask_in);
      end else begin
        rdata_out <= mem[raddr_in];
      end
    end else if (ren_in !== 1'b0) begin
      rdata_out <= {BITS{1'bx}};
    end
  end

endmodule
