// ============================================================================
// snd_vec_fp_lzc.v : leading-zero count tree of the vector FP adder
// ============================================================================

module snd_vec_fp_lzc (
    in_bits,
    out_count,
    out_found
);

  parameter WIDTH = 28;

  localparam LEVELS = $clog2(WIDTH);
  localparam LEAVES = 1 << LEVELS;

  input wire [WIDTH-1:0] in_bits;
  output wire [LEVELS-1:0] out_count;
  output wire out_found;

  // Padded at the bottom, so an empty input counts LEAVES - 1
  wire [LEAVES-1:0] lzc_leaves;

  generate
    if (LEAVES > WIDTH) begin : g_pad
      assign lzc_leaves = {in_bits, {(LEAVES - WIDTH) {1'b0}}};
    end else begin : g_full
      assign lzc_leaves = in_bits;
    end
  endgenerate

  // One level per count bit
  genvar level;
  genvar node;
  generate
    for (level = 1; level <= LEVELS; level = level + 1) begin : g_level
      localparam NODES = LEAVES >> level;
      wire [      NODES-1:0] found;
      wire [NODES*level-1:0] count;
      for (node = 0; node < NODES; node = node + 1) begin : g_node
        if (level == 1) begin : g_pair
          assign found[node] = lzc_leaves[2*node+1] | lzc_leaves[2*node];
          assign count[node] = ~lzc_leaves[2*node+1];
        end else begin : g_merge
          wire             upper_found = g_level[level-1].found[2*node+1];
          wire [level-2:0] upper_count = g_level[level-1].count[(2*node+1)*(level-1)+:(level-1)];
          wire [level-2:0] lower_count = g_level[level-1].count[(2*node)*(level-1)+:(level-1)];
          assign found[node]              = upper_found | g_level[level-1].found[2*node];
          assign count[node*level+:level] = upper_found ? {1'b0, upper_count} : {1'b1, lower_count};
        end
      end
    end
  endgenerate

  assign out_count = g_level[LEVELS].count;
  assign out_found = g_level[LEVELS].found[0];

endmodule
