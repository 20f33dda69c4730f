// ============================================================================
// snd_vec_fp_add_bind.sv : binds the checker to every vector FP adder
// ============================================================================

bind snd_vec_fp_add snd_vec_fp_add_chk #(
    .META_W(META_W)
) u_snd_vec_fp_add_chk (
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
