// ============================================================================
// tb_amo_alu.sv : vector and random test of the integer atomic ALU
// ============================================================================

module tb_amo_alu;

  `include "snd_ops.vh"

  localparam WIDTH = 128;
  localparam RANDOM_OPS_DEFAULT = 20000;
  localparam WATCHDOG_CYCLES = 200000;
  localparam MAX_VECTORS = 4096;

  // ==========================================================================
  // Clock and watchdog
  // ==========================================================================

  logic clk = 1'b0;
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

  logic [      3:0] op;
  logic [      2:0] size;
  logic [WIDTH-1:0] old_value;
  logic [WIDTH-1:0] operand0;
  logic [WIDTH-1:0] operand1;
  wire  [WIDTH-1:0] result;
  wire              write;

  snd_amo_alu u_dut (
      .op       (op),
      .size     (size),
      .old_value(old_value),
      .operand0 (operand0),
      .operand1 (operand1),
      .result   (result),
      .write    (write)
  );

  // ==========================================================================
  // Reference model for the random phase
  // ==========================================================================

  function automatic logic [WIDTH:0] model(input logic [3:0] m_op, input logic [2:0] m_size,
                                           input logic [WIDTH-1:0] m_old, input logic [WIDTH-1:0] m_a,
                                           input logic [WIDTH-1:0] m_b);
    logic [WIDTH-1:0] mask;
    logic [WIDTH-1:0] old_bits;
    logic [WIDTH-1:0] a_bits;
    logic signed [WIDTH-1:0] old_signed;
    logic signed [WIDTH-1:0] a_signed;
    int bits;
    if (m_size < SIZE_4 || m_size > SIZE_16) return {1'b0, m_old};
    bits       = 8 << m_size;
    mask       = (bits == WIDTH) ? '1 : ((WIDTH'(1) << bits) - 1);
    old_bits   = m_old & mask;
    a_bits     = m_a & mask;
    // Sign-extend at the size for the signed compares
    old_signed = $signed(old_bits << (WIDTH - bits)) >>> (WIDTH - bits);
    a_signed   = $signed(a_bits << (WIDTH - bits)) >>> (WIDTH - bits);
    case (m_op)
      OP_SWAP: return {1'b1, a_bits};
      OP_ADD:  return {1'b1, (old_bits + a_bits) & mask};
      OP_AND:  return {1'b1, old_bits & a_bits};
      OP_OR:   return {1'b1, old_bits | a_bits};
      OP_XOR:  return {1'b1, old_bits ^ a_bits};
      OP_MIN:  return {1'b1, (old_signed < a_signed) ? old_bits : a_bits};
      OP_MAX:  return {1'b1, (old_signed > a_signed) ? old_bits : a_bits};
      OP_MINU: return {1'b1, (old_bits < a_bits) ? old_bits : a_bits};
      OP_MAXU: return {1'b1, (old_bits > a_bits) ? old_bits : a_bits};
      OP_CAS:  return (old_bits == a_bits) ? {1'b1, m_b & mask} : {1'b0, old_bits};
      default: return {1'b0, old_bits};
    endcase
  endfunction

  function automatic logic [WIDTH-1:0] random_wide();
    return {$urandom, $urandom, $urandom, $urandom};
  endfunction

  // Values near the sign and carry boundaries of every size
  function automatic logic [WIDTH-1:0] random_operand();
    logic [WIDTH-1:0] value;
    int boundary;
    value = random_wide();
    case ($urandom_range(
        0, 5
    ))
      0: begin
        boundary = 32 << $urandom_range(0, 2);
        value    = value ^ (WIDTH'(1) << (boundary - 1)) ^ ((WIDTH'(1) << (boundary - 1)) - 1);
      end
      1: value = value & ~((WIDTH'(1) << $urandom_range(0, WIDTH - 1)) - 1);
      2: value = value | ((WIDTH'(1) << $urandom_range(0, WIDTH - 1)) - 1);
      default: ;
    endcase
    return value;
  endfunction

  // ==========================================================================
  // Stimulus and checks
  // ==========================================================================

  int errors = 0;
  int checked = 0;

  task automatic check(input logic [WIDTH-1:0] want_result, input logic want_write, input string origin);
    checked++;
    if (result !== want_result || write !== want_write) begin
      errors++;
      if (errors <= 10) begin
        $display("mismatch (%s): op %0d size %0d old %h a %h b %h", origin, op, size, old_value, operand0, operand1);
        $display("  expected %h write %0d, seen %h write %0d", want_result, want_write, result, write);
      end
    end
  endtask

  initial begin
    string path;
    string header;
    int fd;
    int fields;
    int vectors;
    int random_ops;
    logic [3:0] v_op;
    logic [2:0] v_size;
    logic [WIDTH-1:0] v_old;
    logic [WIDTH-1:0] v_a;
    logic [WIDTH-1:0] v_b;
    logic [WIDTH-1:0] v_result;
    logic v_write;
    logic [WIDTH:0] expect_word;

    if (!$value$plusargs("vectors=%s", path)) path = "dv/tests/cases/alu_vectors.hex";
    if (!$value$plusargs("random_ops=%d", random_ops)) random_ops = RANDOM_OPS_DEFAULT;

    op        = '0;
    size      = SIZE_4;
    old_value = '0;
    operand0  = '0;
    operand1  = '0;

    // Vector phase
    fd        = $fopen(path, "r");
    if (fd == 0) begin
      $display("TEST FAILED: cannot open %s", path);
      $finish;
    end
    void'($fgets(header, fd));
    vectors = 0;
    while (!$feof(
        fd
    ) && vectors < MAX_VECTORS) begin
      fields = $fscanf(fd, "%h %h %h %h %h %h %h\n", v_op, v_size, v_old, v_a, v_b, v_result, v_write);
      if (fields <= 0) break;
      if (fields != 7) begin
        $display("TEST FAILED: unparsed line after vector %0d in %s", vectors, path);
        $finish;
      end
      @(posedge clk);
      op        = v_op;
      size      = v_size;
      old_value = v_old;
      operand0  = v_a;
      operand1  = v_b;
      @(negedge clk);
      check(v_result, v_write, "vector");
      vectors++;
    end
    $fclose(fd);
    if (vectors == 0) begin
      $display("TEST FAILED: no vectors in %s", path);
      $finish;
    end

    // Random phase against the model above
    for (int i = 0; i < random_ops; i++) begin
      @(posedge clk);
      op = ($urandom_range(0, 9) == 0) ? 4'($urandom_range(0, 15)) : 4'($urandom_range(0, 9));
      size = ($urandom_range(0, 19) == 0) ? 3'($urandom_range(0, 7)) : 3'($urandom_range(2, 4));
      old_value = random_operand();
      operand0 = ($urandom_range(0, 2) == 0) ? (old_value ^ (random_wide() << (32 << $urandom_range(0, 2)))) :
          random_operand();
      operand1 = random_wide();
      @(negedge clk);
      expect_word = model(op, size, old_value, operand0, operand1);
      check(expect_word[WIDTH-1:0], expect_word[WIDTH], "random");
    end

    $display("%0d vectors and %0d random ops checked, %0d errors", vectors, random_ops, errors);
    if (errors == 0 && checked == vectors + random_ops) $display("TEST PASSED");
    else $display("TEST FAILED: %0d mismatches", errors);
    $finish;
  end

endmodule
