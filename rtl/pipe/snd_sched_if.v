// ============================================================================
// snd_sched_if.v : credited command and return channels to the scheduler
// ============================================================================

module snd_sched_if (
    input  wire         clk,
    input  wire         rst_n,

    // Read commands from the tracker
    input  wire         rd_valid,
    output wire         rd_ready,
    input  wire [ 32:0] rd_line,
    input  wire [  6:0] rd_id,

    // Write commands from the encoder
    input  wire         wr_valid,
    output wire         wr_ready,
    input  wire [ 32:0] wr_line,
    input  wire [  6:0] wr_id,
    input  wire [639:0] wr_codeword,

    // Returns, never held back
    output wire         fill_valid,
    output wire [  6:0] fill_id,
    output wire [639:0] fill_codeword,
    output wire         done_valid,
    output wire [  6:0] done_id,

    // Scheduler
    output wire         sch_rd_cmd_valid,
    output wire [ 32:0] sch_rd_cmd_addr,
    output wire [  6:0] sch_rd_cmd_id,
    input  wire         sch_rd_credit,
    output wire         sch_wr_cmd_valid,
    output wire [ 32:0] sch_wr_cmd_addr,
    output wire [  6:0] sch_wr_cmd_id,
    output wire [639:0] sch_wr_cmd_data,
    input  wire         sch_wr_credit,
    input  wire         sch_rd_data_valid,
    input  wire [  6:0] sch_rd_data_id,
    input  wire [639:0] sch_rd_data,
    input  wire         sch_wr_done_valid,
    input  wire [  6:0] sch_wr_done_id
);

endmodule
