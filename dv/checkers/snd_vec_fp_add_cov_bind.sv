// ============================================================================
// snd_vec_fp_add_cov_bind.sv : binds the vector FP adder cover points
// ============================================================================

bind snd_vec_fp_add snd_vec_fp_add_cov u_snd_vec_fp_add_cov (
    .clk       (clk),
    .rst_n     (rst_n),
    .in_valid  (in_valid),
    .in_bf16   (in_bf16),
    .in_line   (in_line),
    .in_operand(in_operand)
);
