// ============================================================================
// snd_rr_pick_tb.sv : wide round-robin pick against a pointer model
// ============================================================================

module snd_rr_pick_tb;

  // ==========================================================================
  // Clock, reset and watchdog
  // ==========================================================================

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  int cyc = 0;
  int watchdog = 100000;
  int errors = 0;
  int n_cycles = 20000;

  always @(posedge clk) begin
    cyc <= cyc + 1;
    if (cyc >= watchdog) begin
      $display("TEST FAILED: watchdog after %0d cycles", cyc);
      $finish;
    end
  end

  // ==========================================================================
  // Picks under test, a small one and the tracker size
  // ==========================================================================

  logic [  7:0] req_small = '0;
  logic [127:0] req_wide = '0;
  logic         advance_small = 1'b0;
  logic         advance_wide = 1'b0;
  logic         valid_small;
  logic         valid_wide;
  logic [  2:0] index_small;
  logic [  6:0] index_wide;

  snd_rr_pick #(
      .N(8),
      .W(3)
  ) u_small (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (req_small),
      .advance(advance_small),
      .valid  (valid_small),
      .index  (index_small)
  );

  snd_rr_pick #(
      .N(128),
      .W(7)
  ) u_wide (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (req_wide),
      .advance(advance_wide),
      .valid  (valid_wide),
      .index  (index_wide)
  );

  // ==========================================================================
  // Pointer model: the first requester at or after the one past the last pick
  // ==========================================================================

  int ptr_small = 0;
  int ptr_wide = 0;
  int picks = 0;

  function automatic int model_pick(logic [127:0] req, int n, int ptr);
    for (int k = 0; k < n; k++) begin
      if (req[(ptr+k)%n]) return (ptr + k) % n;
    end
    return -1;
  endfunction

  // With +fairness_only the model is off and only the bound checker judges
  bit model_on = 1'b1;

  always @(negedge clk) begin
    if (rst_n && model_on) begin
      int exp_small;
      int exp_wide;
      exp_small = model_pick({120'b0, req_small}, 8, ptr_small);
      exp_wide  = model_pick(req_wide, 128, ptr_wide);
      if (valid_small != (exp_small >= 0) || (exp_small >= 0 && int'(index_small) != exp_small)) begin
        errors++;
        $display("ERROR at cycle %0d: 8-wide pick %0d valid %0d, expected %0d (requests %b)", cyc, index_small,
                 valid_small, exp_small, req_small);
      end
      if (valid_wide != (exp_wide >= 0) || (exp_wide >= 0 && int'(index_wide) != exp_wide)) begin
        errors++;
        $display("ERROR at cycle %0d: 128-wide pick %0d valid %0d, expected %0d", cyc, index_wide, valid_wide,
                 exp_wide);
      end
      if (errors > 20) begin
        $display("TEST FAILED: too many errors");
        $finish;
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      if (advance_small && valid_small) ptr_small = (int'(index_small) + 1) % 8;
      if (advance_wide && valid_wide) begin
        ptr_wide = (int'(index_wide) + 1) % 128;
        picks++;
      end
    end
  end

  // ==========================================================================
  // Requesters hold their request until picked, then may ask again
  // ==========================================================================

  int start_pct = 10;
  int again_pct = 50;
  int advance_pct = 75;

  always @(posedge clk) begin
    if (rst_n) begin
      for (int i = 0; i < 8; i++) begin
        if (!req_small[i]) req_small[i] <= ($urandom_range(99) < start_pct);
        else if (advance_small && valid_small && index_small == i[2:0]) begin
          req_small[i] <= ($urandom_range(99) < again_pct);
        end
      end
      for (int i = 0; i < 128; i++) begin
        if (!req_wide[i]) req_wide[i] <= ($urandom_range(99) < start_pct);
        else if (advance_wide && valid_wide && index_wide == i[6:0]) begin
          req_wide[i] <= ($urandom_range(99) < again_pct);
        end
      end
      advance_small <= ($urandom_range(99) < advance_pct);
      advance_wide  <= ($urandom_range(99) < advance_pct);
    end
  end

  // ==========================================================================
  // Main
  // ==========================================================================

  initial begin
    void'($value$plusargs("n=%d", n_cycles));
    if ($test$plusargs("fairness_only")) model_on = 1'b0;
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;

    // Sparse, then dense, then every requester held
    repeat (n_cycles / 3) @(posedge clk);
    start_pct = 60;
    repeat (n_cycles / 3) @(posedge clk);
    start_pct = 100;
    again_pct = 100;
    repeat (n_cycles / 3) @(posedge clk);

    // Reset in the middle, then a pick in the first cycle after
    #1 rst_n = 1'b0;
    ptr_small = 0;
    ptr_wide  = 0;
    repeat (2) @(posedge clk);
    #1 rst_n = 1'b1;
    repeat (200) @(posedge clk);

    $display("MEASURE rr_pick: %0d picks of the 128-wide pick checked against the model", picks);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
