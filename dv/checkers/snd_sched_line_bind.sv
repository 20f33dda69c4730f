// ============================================================================
// snd_sched_line_bind.sv : binds the line checker to both scheduler ports
// ============================================================================

bind snd_top snd_sched_line_chk #(
    .LINE_W(SUB_LINE_W),
    .ID_W  (SCH_ID_W)
) u_sched0_line_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .rd_cmd_valid (sch0_rd_cmd_valid),
    .rd_cmd_addr  (sch0_rd_cmd_addr),
    .rd_cmd_id    (sch0_rd_cmd_id),
    .wr_cmd_valid (sch0_wr_cmd_valid),
    .wr_cmd_addr  (sch0_wr_cmd_addr),
    .wr_cmd_id    (sch0_wr_cmd_id),
    .rd_data_valid(sch0_rd_data_valid),
    .rd_data_id   (sch0_rd_data_id),
    .wr_done_valid(sch0_wr_done_valid),
    .wr_done_id   (sch0_wr_done_id)
);

bind snd_top snd_sched_line_chk #(
    .LINE_W(SUB_LINE_W),
    .ID_W  (SCH_ID_W)
) u_sched1_line_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .rd_cmd_valid (sch1_rd_cmd_valid),
    .rd_cmd_addr  (sch1_rd_cmd_addr),
    .rd_cmd_id    (sch1_rd_cmd_id),
    .wr_cmd_valid (sch1_wr_cmd_valid),
    .wr_cmd_addr  (sch1_wr_cmd_addr),
    .wr_cmd_id    (sch1_wr_cmd_id),
    .rd_data_valid(sch1_rd_data_valid),
    .rd_data_id   (sch1_rd_data_id),
    .wr_done_valid(sch1_wr_done_valid),
    .wr_done_id   (sch1_wr_done_id)
);
