// ============================================================================
// tb_vec_fp_add.sv : lane vector and latency test of the vector FP adder
// ============================================================================

module tb_vec_fp_add;

  localparam LINE_W = 512;
  localparam META_W = 5;
  localparam LATENCY = 3;
  localparam WATCHDOG_CYCLES = 400000;
  localparam RESET_OPS = 24;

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
  logic              in_bf16;
  logic [LINE_W-1:0] in_line;
  logic [LINE_W-1:0] in_operand;
  logic [META_W-1:0] in_meta;
  wire               out_valid;
  wire  [LINE_W-1:0] out_line;
  wire  [META_W-1:0] out_meta;

  snd_vec_fp_add #(
      .META_W(META_W)
  ) u_dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (in_valid),
      .in_bf16   (in_bf16),
      .in_line   (in_line),
      .in_operand(in_operand),
      .in_meta   (in_meta),
      .out_valid (out_valid),
      .out_line  (out_line),
      .out_meta  (out_meta)
  );

  // ==========================================================================
  // Vector table
  // ==========================================================================

  int                vector_count = 0;
  int                bf16_count = 0;
  logic              vec_bf16     [$];
  logic [LINE_W-1:0] vec_line     [$];
  logic [LINE_W-1:0] vec_operand  [$];
  logic [LINE_W-1:0] vec_expected [$];

  task automatic load_vectors(input string path);
    int fd;
    int fields;
    int is_bf16;
    string text;
    logic [LINE_W-1:0] line;
    logic [LINE_W-1:0] operand;
    logic [LINE_W-1:0] expected;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      $display("TEST FAILED: cannot open %s", path);
      $finish;
    end
    forever begin
      if ($fgets(text, fd) == 0) break;
      if (text.len() < 2 || text.substr(0, 1) == "//") continue;
      fields = $sscanf(text, "%d %h %h %h", is_bf16, line, operand, expected);
      if (fields != 4 || is_bf16 < 0 || is_bf16 > 1) begin
        $display("TEST FAILED: unparsed line after vector %0d in %s", vector_count, path);
        $finish;
      end
      vec_bf16.push_back(is_bf16[0]);
      vec_line.push_back(line);
      vec_operand.push_back(operand);
      vec_expected.push_back(expected);
      bf16_count += is_bf16;
      vector_count++;
    end
    $fclose(fd);
  endtask

  // ==========================================================================
  // Scoreboard: exact latency, meta and every lane
  // ==========================================================================

  typedef struct {
    int                index;
    logic [META_W-1:0] meta;
  } sent_t;

  int                 errors = 0;
  int                 lane_errors = 0;
  int                 max_messages = 40;
  int                 issued = 0;
  int                 checked = 0;
  int                 dropped = 0;
  sent_t              pending         [$];
  logic [LATENCY-1:0] sent_valid;

  task automatic fail(input string message);
    errors++;
    if (errors <= max_messages) $display("error at cycle %0d: %s", cycles, message);
  endtask

  task automatic compare_lanes(input int index, input logic [LINE_W-1:0] seen);
    int width;
    int lanes;
    logic [31:0] mask;
    logic [31:0] old_lane;
    logic [31:0] operand_lane;
    logic [31:0] expected_lane;
    logic [31:0] seen_lane;
    width = vec_bf16[index] ? 16 : 32;
    lanes = LINE_W / width;
    mask  = vec_bf16[index] ? 32'h0000_ffff : 32'hffff_ffff;
    for (int lane = 0; lane < lanes; lane++) begin
      old_lane      = 32'(vec_line[index] >> (lane * width)) & mask;
      operand_lane  = 32'(vec_operand[index] >> (lane * width)) & mask;
      expected_lane = 32'(vec_expected[index] >> (lane * width)) & mask;
      seen_lane     = 32'(seen >> (lane * width)) & mask;
      if (seen_lane !== expected_lane) begin
        lane_errors++;
        if (vec_bf16[index]) begin
          fail($sformatf(
               "bfloat16 vector %0d lane %0d: old %h + operand %h, expected %h, seen %h",
               index,
               lane,
               old_lane[15:0],
               operand_lane[15:0],
               expected_lane[15:0],
               seen_lane[15:0]
               ));
        end else begin
          fail($sformatf(
               "binary32 vector %0d lane %0d: old %h + operand %h, expected %h, seen %h",
               index,
               lane,
               old_lane,
               operand_lane,
               expected_lane,
               seen_lane
               ));
        end
      end
    end
  endtask

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sent_valid <= '0;
    end else begin
      if (out_valid !== sent_valid[LATENCY-1]) begin
        fail($sformatf("out_valid %b, expected %b", out_valid, sent_valid[LATENCY-1]));
      end
      if (out_valid === 1'b1) begin
        if (pending.size() == 0) begin
          fail("result with nothing pending");
        end else begin
          sent_t sent;
          sent = pending.pop_front();
          if (out_meta !== sent.meta) fail($sformatf("vector %0d meta %h, expected %h", sent.index, out_meta, sent.meta));
          compare_lanes(sent.index, out_line);
          checked++;
        end
      end
      sent_valid <= {sent_valid[LATENCY-2:0], in_valid};
    end
  end

  // ==========================================================================
  // Driver, changes inputs at the falling edge
  // ==========================================================================

  function automatic logic [LINE_W-1:0] random_line();
    logic [LINE_W-1:0] value;
    for (int word = 0; word < LINE_W / 32; word++) value[word*32+:32] = $urandom;
    return value;
  endfunction

  task automatic idle();
    in_valid   = 1'b0;
    in_bf16    = 1'($urandom);
    in_line    = random_line();
    in_operand = random_line();
    in_meta    = META_W'($urandom);
  endtask

  task automatic issue(input int index);
    sent_t sent;
    in_valid   = 1'b1;
    in_bf16    = vec_bf16[index];
    in_line    = vec_line[index];
    in_operand = vec_operand[index];
    in_meta    = META_W'($urandom);
    sent.index = index;
    sent.meta  = in_meta;
    if (rst_n) begin
      pending.push_back(sent);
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
    int order[$];
    int reset_at;
    int reset_len;

    if (!$value$plusargs("vectors=%s", path)) path = "dv/tests/cases/vec_fp_add_vectors.hex";
    if (!$value$plusargs("gap_pct=%d", gap_pct)) gap_pct = 30;
    void'($value$plusargs("max_messages=%d", max_messages));
    load_vectors(path);
    if (bf16_count == 0 || bf16_count == vector_count) begin
      $display("TEST FAILED: %0d vectors, %0d of them bfloat16, in %s", vector_count, bf16_count, path);
      $finish;
    end

    idle();
    repeat (3) next_cycle();
    rst_n = 1'b1;
    repeat (2) next_cycle();

    // Every vector back to back in file order
    for (int index = 0; index < vector_count; index++) begin
      issue(index);
      next_cycle();
    end
    idle();
    repeat (LATENCY + 1) next_cycle();

    // Every vector again in random order, formats interleaved, with gaps
    for (int index = 0; index < vector_count; index++) order.push_back(index);
    order.shuffle();
    foreach (order[i]) begin
      while (percent(gap_pct)) begin
        idle();
        next_cycle();
      end
      issue(order[i]);
      next_cycle();
    end
    idle();
    repeat (LATENCY + 1) next_cycle();

    // Reset in the middle of back-to-back ops, then an op in the first
    // cycle after it
    reset_at  = $urandom_range(1, 8);
    reset_len = $urandom_range(1, 3);
    for (int k = 0; k < RESET_OPS; k++) begin
      if (!rst_n && out_valid !== 1'b0) fail("out_valid in reset");
      if (k == reset_at) begin
        rst_n = 1'b0;
        dropped += pending.size();
        pending.delete();
      end
      if (k == reset_at + reset_len) rst_n = 1'b1;
      issue(order[k]);
      next_cycle();
    end
    idle();
    repeat (LATENCY + 2) next_cycle();

    if (pending.size() != 0) fail($sformatf("%0d results never came out", pending.size()));
    $display("%0d vectors (%0d bfloat16), %0d issued, %0d checked, %0d dropped by reset, %0d lane errors, %0d errors",
             vector_count, bf16_count, issued, checked, dropped, lane_errors, errors);
    if (errors == 0 && checked == issued - dropped && checked >= 2 * vector_count) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
