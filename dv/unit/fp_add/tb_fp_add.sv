// ============================================================================
// tb_fp_add.sv : vector, latency and forwarding test of the FP adder
// ============================================================================

module tb_fp_add;

  localparam META_W = 16;
  localparam LATENCY = 3;
  localparam CHAINS = 3;
  localparam MAX_VECTORS = 8192;
  localparam WATCHDOG_CYCLES = 200000;

  // ==========================================================================
  // Clock, reset and watchdog
  // ==========================================================================

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  int cycles = 0;
  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles >= WATCHDOG_CYCLES) begin
      $display("TEST FAILED: watchdog after %0d cycles", cycles);
      $finish;
    end
  end

  // ==========================================================================
  // Device under test
  // ==========================================================================

  logic              in_valid;
  logic              in_double;
  logic [      63:0] drive_a;
  logic [      63:0] in_b;
  logic [META_W-1:0] in_meta;
  logic              forward;
  wire               out_valid;
  wire  [      63:0] out_result;
  wire  [META_W-1:0] out_meta;

  // Dependent adds take the previous result in the cycle it appears
  wire  [      63:0] in_a = forward ? out_result : drive_a;

  snd_fp_add #(
      .META_W(META_W)
  ) u_dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (in_valid),
      .in_double (in_double),
      .in_a      (in_a),
      .in_b      (in_b),
      .in_meta   (in_meta),
      .out_valid (out_valid),
      .out_result(out_result),
      .out_meta  (out_meta)
  );

  // ==========================================================================
  // Vector table
  // ==========================================================================

  int          vector_count = 0;
  int          chain_index      [     CHAINS] [$];
  int          single_index     [          $];
  logic        vec_double       [MAX_VECTORS];
  logic [63:0] vec_a            [MAX_VECTORS];
  logic [63:0] vec_b            [MAX_VECTORS];
  logic [63:0] vec_result       [MAX_VECTORS];

  task automatic load_vectors(input string path);
    int fd;
    int fields;
    int chain;
    int is_double;
    string line;
    logic [63:0] a;
    logic [63:0] b;
    logic [63:0] result;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      $display("TEST FAILED: cannot open %s", path);
      $finish;
    end
    forever begin
      if ($fgets(line, fd) == 0) break;
      if (line.len() < 2 || line.substr(0, 1) == "//") continue;
      fields = $sscanf(line, "%d %d %h %h %h", chain, is_double, a, b, result);
      if (fields != 5 || chain < 0 || chain > CHAINS || vector_count >= MAX_VECTORS) begin
        $display("TEST FAILED: unparsed line after vector %0d in %s", vector_count, path);
        $finish;
      end
      vec_double[vector_count] = is_double[0];
      vec_a[vector_count]      = a;
      vec_b[vector_count]      = b;
      vec_result[vector_count] = result;
      if (chain == 0) single_index.push_back(vector_count);
      else chain_index[chain-1].push_back(vector_count);
      vector_count++;
    end
    $fclose(fd);
  endtask

  // ==========================================================================
  // Scoreboard: exact latency, meta and result
  // ==========================================================================

  int                 errors = 0;
  int                 issued = 0;
  int                 checked = 0;
  int                 dropped = 0;
  int                 pending     [      $];
  logic [LATENCY-1:0] sent_valid;
  logic [ META_W-1:0] sent_meta   [LATENCY];

  task automatic fail(input string message);
    errors++;
    if (errors <= 10) $display("error at cycle %0d: %s", cycles, message);
  endtask

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sent_valid <= '0;
    end else begin
      if (out_valid !== sent_valid[LATENCY-1]) begin
        fail($sformatf("out_valid %b, expected %b", out_valid, sent_valid[LATENCY-1]));
      end
      if (out_valid === 1'b1) begin
        if (out_meta !== sent_meta[LATENCY-1]) fail($sformatf("meta %h, expected %h", out_meta, sent_meta[LATENCY-1]));
        if (pending.size() == 0) begin
          fail("result with nothing pending");
        end else begin
          int index;
          index = pending.pop_front();
          if (out_meta !== META_W'(index)) fail($sformatf("meta %h out of order, expected %h", out_meta, index));
          if (out_result !== vec_result[index]) begin
            fail($sformatf(
                 "vector %0d a %h b %h: expected %h, seen %h",
                 index,
                 vec_a[index],
                 vec_b[index],
                 vec_result[index],
                 out_result
                 ));
          end
          checked++;
        end
      end
      sent_valid <= {sent_valid[LATENCY-2:0], in_valid};
      for (int i = LATENCY - 1; i > 0; i--) sent_meta[i] <= sent_meta[i-1];
      sent_meta[0] <= in_meta;
    end
  end

  // ==========================================================================
  // Driver, changes inputs at the falling edge
  // ==========================================================================

  task automatic idle();
    in_valid  = 1'b0;
    forward   = 1'b0;
    in_double = 1'($urandom);
    drive_a   = {$urandom, $urandom};
    in_b      = {$urandom, $urandom};
    in_meta   = META_W'($urandom);
  endtask

  // A single operand gets random upper bits, which must be ignored
  task automatic issue(input int index, input logic use_forward);
    in_valid  = 1'b1;
    forward   = use_forward;
    in_double = vec_double[index];
    drive_a   = vec_double[index] ? vec_a[index] : {$urandom, vec_a[index][31:0]};
    in_b      = vec_double[index] ? vec_b[index] : {$urandom, vec_b[index][31:0]};
    in_meta   = META_W'(index);
    if (rst_n) begin
      pending.push_back(index);
      issued++;
    end
  endtask

  function automatic bit percent(input int chance);
    return $urandom_range(0, 99) < chance;
  endfunction

  task automatic next_cycle();
    @(negedge clk);
  endtask

  initial begin
    string path;
    int gap_pct;
    int index;
    int length;
    int reset_at;

    if (!$value$plusargs("vectors=%s", path)) path = "dv/tests/cases/fp_add_vectors.hex";
    if (!$value$plusargs("gap_pct=%d", gap_pct)) gap_pct = 30;
    load_vectors(path);
    for (int c = 0; c < CHAINS; c++) begin
      if (chain_index[c].size() == 0 || chain_index[c].size() != chain_index[0].size()) begin
        $display("TEST FAILED: chain %0d has %0d vectors", c + 1, chain_index[c].size());
        $finish;
      end
    end
    if (single_index.size() == 0) begin
      $display("TEST FAILED: no independent vectors in %s", path);
      $finish;
    end
    length = chain_index[0].size();

    idle();
    repeat (3) next_cycle();
    rst_n = 1'b1;

    // Independent adds, back to back or with random gaps
    foreach (single_index[i]) begin
      while (percent(
          gap_pct
      )) begin
        idle();
        next_cycle();
      end
      issue(single_index[i], 1'b0);
      next_cycle();
    end

    // Three interleaved accumulations, each op forwarded from the result
    // that appears in its own issue cycle
    for (int k = 0; k < CHAINS * length; k++) begin
      issue(chain_index[k%CHAINS][k/CHAINS], k >= CHAINS);
      if (k >= CHAINS && out_valid !== 1'b1) fail("no result to forward in a full pipeline");
      next_cycle();
    end
    idle();
    repeat (LATENCY + 1) next_cycle();

    // One accumulation alone, one dependent add every third cycle
    for (int step = 0; step < length; step++) begin
      issue(chain_index[1][step], step > 0);
      if (step > 0 && out_valid !== 1'b1) fail("no result to forward on a lone chain");
      next_cycle();
      idle();
      repeat (LATENCY - 1) next_cycle();
    end
    repeat (LATENCY + 1) next_cycle();

    // Reset in the middle of traffic, then an add in the first cycle after it
    reset_at = $urandom_range(4, 12);
    for (int k = 0; k < 16; k++) begin
      if (!rst_n && out_valid !== 1'b0) fail("out_valid during reset");
      if (k == reset_at) begin
        rst_n = 1'b0;
        dropped += pending.size();
        pending.delete();
      end
      if (k == reset_at + 2) rst_n = 1'b1;
      issue(single_index[k], 1'b0);
      next_cycle();
    end
    idle();
    repeat (LATENCY + 2) next_cycle();

    if (pending.size() != 0) fail($sformatf("%0d results never came out", pending.size()));
    $display("%0d vectors, %0d issued, %0d checked, %0d dropped by reset, %0d errors", vector_count, issued, checked,
             dropped, errors);
    if (errors == 0 && checked == issued - dropped && checked > 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
