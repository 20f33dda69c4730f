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

endmodule
