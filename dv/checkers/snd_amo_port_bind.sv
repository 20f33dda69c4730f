// ============================================================================
// snd_amo_port_bind.sv : binds the atomic port checker
// ============================================================================

bind snd_amo_port snd_amo_port_chk #(
    .ADDR_W     (ADDR_W),
    .LINE_W     (SUB_LINE_W),
    .OFFSET_W   (OFFSET_W),
    .OP_W       (OP_W),
    .SIZE_W     (SIZE_W),
    .TAG_W      (TAG_W),
    .OPND_W     (OPND_W),
    .SUB_SEL_BIT(SUB_SEL_BIT)
) u_snd_amo_port_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .amo_req_valid(amo_req_valid),
    .amo_req_ready(amo_req_ready),
    .amo_req_tag  (amo_req_tag),
    .amo_req_op   (amo_req_op),
    .amo_req_size (amo_req_size),
    .amo_req_addr (amo_req_addr),
    .amo0_valid   (amo0_valid),
    .amo0_ready   (amo0_ready),
    .amo0_line    (amo0_line),
    .amo0_offset  (amo0_offset),
    .amo0_op      (amo0_op),
    .amo0_size    (amo0_size),
    .amo0_tag     (amo0_tag),
    .amo0_operand0(amo0_operand0),
    .amo0_operand1(amo0_operand1),
    .amo0_operand2(amo0_operand2),
    .amo0_operand3(amo0_operand3),
    .amo1_valid   (amo1_valid),
    .amo1_ready   (amo1_ready),
    .amo1_line    (amo1_line),
    .amo1_offset  (amo1_offset),
    .amo1_op      (amo1_op),
    .amo1_size    (amo1_size),
    .amo1_tag     (amo1_tag),
    .amo1_operand0(amo1_operand0),
    .amo1_operand1(amo1_operand1),
    .amo1_operand2(amo1_operand2),
    .amo1_operand3(amo1_operand3),
    .decerr_valid (decerr_valid),
    .decerr_ready (decerr_ready),
    .decerr_tag   (decerr_tag)
);
