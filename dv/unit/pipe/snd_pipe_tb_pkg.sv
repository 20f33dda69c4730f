// ============================================================================
// snd_pipe_tb_pkg.sv : types and helpers of the pipeline testbench
// ============================================================================

package snd_pipe_tb_pkg;

  typedef bit [32:0] line_addr_t;
  typedef bit [127:0] opnd_t;

  // Request kinds at the accept interface
  localparam int KIND_READ = 0;
  localparam int KIND_PWRITE = 1;
  localparam int KIND_FWRITE = 2;
  localparam int KIND_AMO = 3;
  localparam int KIND_SCRUB = 4;

  // Atomic ops
  localparam int OP_SWAP = 0;
  localparam int OP_ADD = 1;
  localparam int OP_AND = 2;
  localparam int OP_OR = 3;
  localparam int OP_XOR = 4;
  localparam int OP_MIN = 5;
  localparam int OP_MAX = 6;
  localparam int OP_MINU = 7;
  localparam int OP_MAXU = 8;
  localparam int OP_CAS = 9;
  localparam int OP_FADD = 10;
  localparam int OP_VFADD32 = 11;
  localparam int OP_VFADDBF16 = 12;
  localparam int SIZE_LINE = 6;

  // Response status
  localparam int ST_OKAY = 0;
  localparam int ST_POISON = 1;
  localparam int ST_SLVERR = 2;

  typedef struct {
    line_addr_t line;
    bit [5:0]   offset;
    bit [3:0]   op;
    bit [2:0]   size;
    bit [9:0]   tag;
    opnd_t      operand0;
    opnd_t      operand1;
    opnd_t      operand2;
    opnd_t      operand3;
    bit [7:0]   src;
    bit [1:0]   cls;
  } amo_req_t;

  typedef struct {
    line_addr_t line;
    bit [6:0]   rob;
  } rd_req_t;

  typedef struct {
    line_addr_t line;
    bit [511:0] data;
    bit [63:0]  strb;
  } wr_req_t;

  // Error event the engine must report
  typedef struct {
    line_addr_t line;
    int         status;
    int         device;
  } event_t;

  // Contents of a line never written since the start of the test
  function automatic bit [511:0] initial_line(line_addr_t line);
    bit [511:0] d;
    bit [31:0] h;
    h = line[31:0] ^ {line[32], 31'h0} ^ 32'h9e37_79b9;
    for (int i = 0; i < 16; i++) begin
      h = h * 32'h0101_0193 + 32'h2545_f491 + i;
      d[32*i+:32] = h ^ (h >> 15);
    end
    return d;
  endfunction

endpackage
