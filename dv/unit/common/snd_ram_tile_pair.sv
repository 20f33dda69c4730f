// ============================================================================
// snd_ram_tile_pair.sv : one RAM shape against a reference array
// ============================================================================

module snd_ram_tile_pair #(
    parameter int DEPTH  = 64,
    parameter int WIDTH  = 64,
    parameter int MASK_W = 1,
    parameter int OPS    = 4000
) (
    input  logic clk,
    output logic done,
    output int   errors
);

  localparam int ADDR_W = $clog2(DEPTH);
  localparam int GRAIN = WIDTH / MASK_W;

  logic              wr_en;
  logic [ADDR_W-1:0] wr_addr;
  logic [ WIDTH-1:0] wr_data;
  logic [MASK_W-1:0] wr_mask;
  logic              rd_en;
  logic [ADDR_W-1:0] rd_addr;
  logic [ WIDTH-1:0] rd_data;

  snd_ram_1r1w #(
      .DEPTH (DEPTH),
      .WIDTH (WIDTH),
      .MASK_W(MASK_W)
  ) u_ram (
      .clk    (clk),
      .wr_en  (wr_en),
      .wr_addr(wr_addr),
      .wr_data(wr_data),
      .wr_mask(wr_mask),
      .rd_en  (rd_en),
      .rd_addr(rd_addr),
      .rd_data(rd_data)
  );

  // --------------------------------------------------------------------------
  // Reference
  // --------------------------------------------------------------------------

  logic [WIDTH-1:0] ref_mem     [DEPTH];
  logic [WIDTH-1:0] ref_rd_q;
  logic             ref_known_q;

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word;
    for (int i = 0; i < WIDTH; i += 32) begin
      word = (word << 32) | WIDTH'($urandom);
    end
    return word;
  endfunction

  function automatic logic [MASK_W-1:0] random_mask();
    logic [MASK_W-1:0] mask;
    for (int i = 0; i < MASK_W; i += 32) begin
      mask = (mask << 32) | MASK_W'($urandom);
    end
    return mask;
  endfunction

  // --------------------------------------------------------------------------
  // Stimulus and compare
  // --------------------------------------------------------------------------

  initial begin
    errors      = 0;
    done        = 1'b0;
    wr_en       = 1'b0;
    rd_en       = 1'b0;
    wr_addr     = '0;
    rd_addr     = '0;
    wr_data     = '0;
    wr_mask     = '0;
    ref_known_q = 1'b0;

    // Every word written in full first, then a mix of masked writes and reads
    for (int op = 0; op < DEPTH + OPS + DEPTH; op++) begin
      @(negedge clk);
      if (op < DEPTH) begin
        wr_en   = 1'b1;
        wr_addr = ADDR_W'(op);
        wr_mask = '1;
        rd_en   = 1'b0;
      end else if (op < DEPTH + OPS) begin
        wr_en   = ($urandom % 3) != 0;
        wr_addr = ADDR_W'($urandom % DEPTH);
        wr_mask = random_mask();
        rd_en   = ($urandom % 4) != 0;
        rd_addr = ADDR_W'($urandom % DEPTH);
        // Read and write of one word on one edge is outside the contract
        if (wr_en && rd_en && rd_addr == wr_addr) begin
          rd_addr = ADDR_W'((int'(rd_addr) + 1) % DEPTH);
        end
      end else begin
        wr_en   = 1'b0;
        rd_en   = 1'b1;
        rd_addr = ADDR_W'(op - DEPTH - OPS);
      end
      wr_data = random_word();

      @(posedge clk);
      #1;
      if (rd_en) begin
        ref_rd_q    = ref_mem[rd_addr];
        ref_known_q = 1'b1;
      end
      if (wr_en) begin
        for (int g = 0; g < MASK_W; g++) begin
          if (wr_mask[g]) begin
            ref_mem[wr_addr][g*GRAIN+:GRAIN] = wr_data[g*GRAIN+:GRAIN];
          end
        end
      end
      if (ref_known_q && rd_data !== ref_rd_q) begin
        errors++;
        if (errors <= 5) begin
          $display("ERROR %0dx%0d/%0d: read %h, expected %h", DEPTH, WIDTH, MASK_W, rd_data, ref_rd_q);
        end
      end
    end
    wr_en = 1'b0;
    rd_en = 1'b0;
    done  = 1'b1;
  end

endmodule
