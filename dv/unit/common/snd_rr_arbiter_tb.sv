// ============================================================================
// snd_rr_arbiter_tb.sv : round-robin arbiter widths under random requests
// ============================================================================

module snd_rr_arbiter_tb;

  localparam int WATCHDOG_CYCLES = 20000;
  localparam int CYCLES = 10000;
  localparam int WIDTHS = 4;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int cycles = 0;
  int errors[WIDTHS];
  int grants[WIDTHS];

  always #5 clk = ~clk;

  snd_rr_arbiter_harness #(
      .N(2)
  ) u_n2 (
      .clk   (clk),
      .rst_n (rst_n),
      .errors(errors[0]),
      .grants(grants[0])
  );
  snd_rr_arbiter_harness #(
      .N(3)
  ) u_n3 (
      .clk   (clk),
      .rst_n (rst_n),
      .errors(errors[1]),
      .grants(grants[1])
  );
  snd_rr_arbiter_harness #(
      .N(4)
  ) u_n4 (
      .clk   (clk),
      .rst_n (rst_n),
      .errors(errors[2]),
      .grants(grants[2])
  );
  snd_rr_arbiter_harness #(
      .N(7)
  ) u_n7 (
      .clk   (clk),
      .rst_n (rst_n),
      .errors(errors[3]),
      .grants(grants[3])
  );

  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles == WATCHDOG_CYCLES) begin
      $display("TEST FAILED: watchdog at cycle %0d", cycles);
      $finish;
    end
  end

  // A reset in mid-traffic every 3,000 cycles
  initial begin
    int total;
    repeat (3) @(posedge clk);
    #2 rst_n = 1'b1;
    for (int c = 0; c < CYCLES; c++) begin
      @(posedge clk);
      if (c % 3000 == 2999) begin
        #2 rst_n = 1'b0;
        @(posedge clk);
        #2 rst_n = 1'b1;
      end
    end
    total = 0;
    foreach (errors[i]) total += errors[i];
    if (total == 0 && grants[WIDTHS-1] > 1000) begin
      $display("TEST PASSED: %0d arbiter widths, %0d grants at the widest", WIDTHS, grants[WIDTHS-1]);
    end else begin
      $display("TEST FAILED: %0d mismatches, %0d grants at the widest", total, grants[WIDTHS-1]);
    end
    $finish;
  end

endmodule
