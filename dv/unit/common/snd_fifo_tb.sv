// ============================================================================
// snd_fifo_tb.sv : FIFO shapes under random traffic and resets
// ============================================================================

module snd_fifo_tb;

  localparam int WATCHDOG_CYCLES = 20000;
  localparam int CYCLES = 12000;
  localparam int SHAPES = 4;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int   phase = 0;
  int   cycles = 0;
  int   errors       [SHAPES];
  int   pushes       [SHAPES];
  int   full_cycles  [SHAPES];

  always #5 clk = ~clk;

  snd_fifo_harness #(
      .WIDTH(8),
      .DEPTH(1)
  ) u_depth1 (
      .clk        (clk),
      .rst_n      (rst_n),
      .phase      (phase),
      .errors     (errors[0]),
      .pushes     (pushes[0]),
      .full_cycles(full_cycles[0])
  );
  snd_fifo_harness #(
      .WIDTH(16),
      .DEPTH(2)
  ) u_depth2 (
      .clk        (clk),
      .rst_n      (rst_n),
      .phase      (phase),
      .errors     (errors[1]),
      .pushes     (pushes[1]),
      .full_cycles(full_cycles[1])
  );
  snd_fifo_harness #(
      .WIDTH(40),
      .DEPTH(3)
  ) u_depth3 (
      .clk        (clk),
      .rst_n      (rst_n),
      .phase      (phase),
      .errors     (errors[2]),
      .pushes     (pushes[2]),
      .full_cycles(full_cycles[2])
  );
  snd_fifo_harness #(
      .WIDTH(33),
      .DEPTH(8)
  ) u_depth8 (
      .clk        (clk),
      .rst_n      (rst_n),
      .phase      (phase),
      .errors     (errors[3]),
      .pushes     (pushes[3]),
      .full_cycles(full_cycles[3])
  );

  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles == WATCHDOG_CYCLES) begin
      $display("TEST FAILED: watchdog at cycle %0d", cycles);
      $finish;
    end
  end

  // Phases of 300 cycles, with a reset in mid-traffic every 2,000 cycles
  initial begin
    repeat (3) @(posedge clk);
    #2 rst_n = 1'b1;
    for (int c = 0; c < CYCLES; c++) begin
      @(posedge clk);
      phase = (c / 300) % 3;
      if (c % 2000 == 1999) begin
        #2 rst_n = 1'b0;
        @(posedge clk);
        #2 rst_n = 1'b1;
      end
    end
    finish_test();
  end

  task automatic finish_test();
    int total = 0;
    int starved = 0;
    foreach (errors[i]) total += errors[i];
    foreach (full_cycles[i]) if (full_cycles[i] == 0 || pushes[i] < 1000) starved++;
    if (total == 0 && starved == 0) begin
      $display("TEST PASSED: %0d FIFO shapes, %0d pushes into the deepest", SHAPES, pushes[SHAPES-1]);
    end else begin
      $display("TEST FAILED: %0d mismatches, %0d shapes never filled", total, starved);
    end
    $finish;
  endtask

endmodule
