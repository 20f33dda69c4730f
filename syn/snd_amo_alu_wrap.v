// ============================================================================
// snd_amo_alu_wrap.v : atomic ALU between registers for timing
// ============================================================================

module snd_amo_alu_wrap (
    input  wire         clk,
    input  wire         rst_n,
    input  wire [  3:0] op,
    input  wire [  2:0] size,
    input  wire [127:0] old_value,
    input  wire [127:0] operand0,
    input  wire [127:0] operand1,
    output wire [127:0] result,
    output wire         write
);

  localparam OP_W = 4;
  localparam SIZE_W = 3;
  localparam DATA_W = 128;

  reg  [  OP_W-1:0] alu_op_q;
  reg  [SIZE_W-1:0] alu_size_q;
  reg  [DATA_W-1:0] alu_old_q;
  reg  [DATA_W-1:0] alu_operand0_q;
  reg  [DATA_W-1:0] alu_operand1_q;
  reg  [DATA_W-1:0] alu_result_q;
  reg               alu_write_q;
  wire [DATA_W-1:0] alu_result;
  wire              alu_write;

  // ==========================================================================
  // Input registers
  // ==========================================================================

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alu_op_q       <= {OP_W{1'b0}};
      alu_size_q     <= {SIZE_W{1'b0}};
      alu_old_q      <= {DATA_W{1'b0}};
      alu_operand0_q <= {DATA_W{1'b0}};
      alu_operand1_q <= {DATA_W{1'b0}};
    end else begin
      alu_op_q       <= op;
      alu_size_q     <= size;
      alu_old_q      <= old_value;
      alu_operand0_q <= operand0;
      alu_operand1_q <= operand1;
    end
  end

  // ==========================================================================
  // Unit under timing
  // ==========================================================================

  snd_amo_alu u_alu (
      .op       (alu_op_q),
      .size     (alu_size_q),
      .old_value(alu_old_q),
      .operand0 (alu_operand0_q),
      .operand1 (alu_operand1_q),
      .result   (alu_result),
      .write    (alu_write)
  );

  // ==========================================================================
  // Output registers
  // ==========================================================================

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alu_result_q <= {DATA_W{1'b0}};
      alu_write_q  <= 1'b0;
    end else begin
      alu_result_q <= alu_result;
      alu_write_q  <= alu_write;
    end
  end

  assign result = alu_result_q;
  assign write  = alu_write_q;

endmodule
