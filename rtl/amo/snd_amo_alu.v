// ============================================================================
// snd_amo_alu.v : single-cycle integer and compare-and-swap unit
// ============================================================================

module snd_amo_alu (
    op,
    size,
    old_value,
    operand0,
    operand1,
    result,
    write
);

  `include "snd_params.vh"
  `include "snd_ops.vh"

  input wire [OP_W-1:0] op;
  input wire [SIZE_W-1:0] size;
  input wire [OPND_W-1:0] old_value;
  input wire [OPND_W-1:0] operand0;
  input wire [OPND_W-1:0] operand1;
  output wire [OPND_W-1:0] result;
  output wire write;

  localparam WIDTH = OPND_W;
  localparam LEVELS = $clog2(WIDTH);
  localparam WORD_W = 32;
  localparam DWORD_W = 64;

  // ==========================================================================
  // Op and size decode
  // ==========================================================================

  wire alu_size_4 = (size == SIZE_4);
  wire alu_size_8 = (size == SIZE_8);
  wire alu_size_16 = (size == SIZE_16);
  wire alu_size_ok = alu_size_4 | alu_size_8 | alu_size_16;

  wire alu_op_compare = (op == OP_MIN) | (op == OP_MAX) | (op == OP_MINU) | (op == OP_MAXU);
  wire alu_op_signed = (op == OP_MIN) | (op == OP_MAX);
  wire alu_op_lower = (op == OP_MIN) | (op == OP_MINU);

  wire [WIDTH-1:0] alu_size_mask = alu_size_4 ? {{(WIDTH - WORD_W) {1'b0}}, {WORD_W{1'b1}}} :
                                   alu_size_8 ? {{(WIDTH - DWORD_W) {1'b0}}, {DWORD_W{1'b1}}} :
                                   {WIDTH{1'b1}};

  // ==========================================================================
  // Kogge-Stone adder, shared by ADD and the compares
  // ==========================================================================

  // Compares subtract operand0 from the old value. Bits above the size never
  // reach a carry below it, so the 4- and 8-byte results take the carries at
  // bits 32 and 64 and the upper sum bits are masked off below.
  wire alu_subtract = alu_op_compare;
  wire [WIDTH-1:0] alu_addend = alu_subtract ? ~operand0 : operand0;
  wire [WIDTH-1:0] alu_half_sum = old_value ^ alu_addend;
  wire [WIDTH-1:0] alu_gen_bit = old_value & alu_addend;

  // Carry-in folded into the generate of bit 0
  wire [WIDTH-1:0] alu_gen_in = {alu_gen_bit[WIDTH-1:1], alu_gen_bit[0] | (alu_half_sum[0] & alu_subtract)};

  genvar level;
  generate
    for (level = 0; level < LEVELS; level = level + 1) begin : g_prefix
      wire [WIDTH-1:0] gen;
      wire [WIDTH-1:0] prop;
      if (level == 0) begin : g_leaf
        assign gen  = alu_gen_in;
        assign prop = alu_half_sum;
      end else begin : g_node
        localparam SPAN = 1 << (level - 1);
        assign gen  = g_prefix[level-1].gen | (g_prefix[level-1].prop & (g_prefix[level-1].gen << SPAN));
        assign prop = g_prefix[level-1].prop & (g_prefix[level-1].prop << SPAN);
      end
    end
  endgenerate

  // Last level needs only the generate. Carry into bit i is the group
  // generate of bits i-1 down to 0.
  localparam LAST_SPAN = 1 << (LEVELS - 1);
  wire [WIDTH-1:0] alu_group_gen = g_prefix[LEVELS-1].gen |
                                   (g_prefix[LEVELS-1].prop & (g_prefix[LEVELS-1].gen << LAST_SPAN));
  wire [WIDTH:0] alu_carry = {alu_group_gen, alu_subtract};
  wire [WIDTH-1:0] alu_sum = alu_half_sum ^ alu_carry[WIDTH-1:0];

  // ==========================================================================
  // Compares at the size
  // ==========================================================================

  wire alu_carry_out = alu_size_4 ? alu_carry[WORD_W] : alu_size_8 ? alu_carry[DWORD_W] : alu_carry[WIDTH];
  wire alu_old_sign = alu_size_4 ? old_value[WORD_W-1] : alu_size_8 ? old_value[DWORD_W-1] : old_value[WIDTH-1];
  wire alu_operand_sign = alu_size_4 ? operand0[WORD_W-1] : alu_size_8 ? operand0[DWORD_W-1] : operand0[WIDTH-1];

  // A borrow means old < operand0, unless the signs differ and decide alone
  wire alu_less_unsigned = ~alu_carry_out;
  wire alu_less_signed = (alu_old_sign ^ alu_operand_sign) ? alu_old_sign : alu_less_unsigned;
  wire alu_less = alu_op_signed ? alu_less_signed : alu_less_unsigned;
  wire alu_take_old = alu_op_lower ? alu_less : ~alu_less;

  wire alu_equal = ~|((old_value ^ operand0) & alu_size_mask);

  // ==========================================================================
  // Result select
  // ==========================================================================

  reg [WIDTH-1:0] alu_new_value;
  reg alu_op_known;

  always @(*) begin
    alu_new_value = old_value;
    alu_op_known  = 1'b1;
    case (op)
      OP_SWAP: alu_new_value = operand0;
      OP_ADD: alu_new_value = alu_sum;
      OP_AND: alu_new_value = old_value & operand0;
      OP_OR: alu_new_value = old_value | operand0;
      OP_XOR: alu_new_value = old_value ^ operand0;
      OP_MIN, OP_MAX, OP_MINU, OP_MAXU: alu_new_value = alu_take_old ? old_value : operand0;
      OP_CAS: alu_new_value = operand1;
      default: alu_op_known = 1'b0;
    endcase
  end

  // FADD, illegal ops and sizes, and a failed CAS hand the old value back
  wire alu_write = alu_op_known & alu_size_ok & (alu_equal | (op != OP_CAS));

  assign result = (alu_write ? alu_new_value : old_value) & alu_size_mask;
  assign write  = alu_write;

endmodule
