// ============================================================================
// snd_ram_tile_tb.sv : macro tiling of the RAM wrapper against references
// ============================================================================

module snd_ram_tile_tb;

  localparam int WATCHDOG_CYCLES = 20000;
  localparam int SHAPES = 7;

  logic              clk = 1'b0;
  logic [SHAPES-1:0] done;
  int                errors     [SHAPES];
  int                total;
  int                cycles = 0;

  always #5 clk = ~clk;

  // Shapes of the engine's memories, a partial last row and a flop array
  snd_ram_tile_pair #(
      .DEPTH (80),
      .WIDTH (513),
      .MASK_W(1)
  ) u_rob (
      .clk   (clk),
      .done  (done[0]),
      .errors(errors[0])
  );
  snd_ram_tile_pair #(
      .DEPTH (64),
      .WIDTH (576),
      .MASK_W(64)
  ) u_store (
      .clk   (clk),
      .done  (done[1]),
      .errors(errors[1])
  );
  snd_ram_tile_pair #(
      .DEPTH (512),
      .WIDTH (290),
      .MASK_W(2)
  ) u_payload (
      .clk   (clk),
      .done  (done[2]),
      .errors(errors[2])
  );
  snd_ram_tile_pair #(
      .DEPTH (512),
      .WIDTH (9),
      .MASK_W(1)
  ) u_next (
      .clk   (clk),
      .done  (done[3]),
      .errors(errors[3])
  );
  snd_ram_tile_pair #(
      .DEPTH (32),
      .WIDTH (512),
      .MASK_W(64)
  ) u_bank (
      .clk   (clk),
      .done  (done[4]),
      .errors(errors[4])
  );
  snd_ram_tile_pair #(
      .DEPTH (200),
      .WIDTH (100),
      .MASK_W(4)
  ) u_partial (
      .clk   (clk),
      .done  (done[5]),
      .errors(errors[5])
  );
  snd_ram_tile_pair #(
      .DEPTH (32),
      .WIDTH (64),
      .MASK_W(8)
  ) u_flops (
      .clk   (clk),
      .done  (done[6]),
      .errors(errors[6])
  );

  // Each shape must have reached the macros it is meant for
  initial begin
    #1;
    if ($bits(
            u_rob.u_ram.g_macro.g_row[0].g_col[0].g_128x64.u_macro.rdata_out
        ) != 64 || $bits(
            u_store.u_ram.g_macro.g_row[0].g_col[8].g_64x64.u_macro.rdata_out
        ) != 64 || $bits(
            u_payload.u_ram.g_macro.g_row[3].g_col[4].g_128x64.u_macro.rdata_out
        ) != 64 || $bits(
            u_bank.u_ram.g_macro.g_row[0].g_col[11].g_32x46.u_macro.rdata_out
        ) != 46 || $bits(
            u_flops.u_ram.g_flops.mem_q[0]
        ) != 64) begin
      $display("TEST FAILED: unexpected mapping");
      $finish;
    end
  end

  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles == WATCHDOG_CYCLES) begin
      $display("TEST FAILED: watchdog at cycle %0d", cycles);
      $finish;
    end
    if (&done) begin
      total = 0;
      foreach (errors[i]) total += errors[i];
      if (total == 0) begin
        $display("TEST PASSED: %0d shapes match their reference arrays", SHAPES);
      end else begin
        $display("TEST FAILED: %0d mismatches", total);
      end
      $finish;
    end
  end

endmodule
