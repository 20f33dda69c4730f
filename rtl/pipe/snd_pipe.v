// ============================================================================
// snd_pipe.v : one subchannel line pipeline
// ============================================================================

module snd_pipe #(
    parameter SUB = 0
) (
    input  wire         clk,
    input  wire         rst_n,

    // Configuration
    input  wire         cfg_strict,
    input  wire         cfg_ue_error,
    input  wire         cfg_demand_scrub,
    input  wire [ 15:0] cfg_wb_delay,
    input  wire         cfg_mark_valid,
    input  wire [  3:0] cfg_mark_device,

    // Atomic intake
    input  wire         amo_valid,
    output wire         amo_ready,
    input  wire [ 32:0] amo_line,
    input  wire [  5:0] amo_offset,
    input  wire [  3:0] amo_op,
    input  wire [  2:0] amo_size,
    input  wire [  9:0] amo_tag,
    input  wire [127:0] amo_operand0,
    input  wire [127:0] amo_operand1,

    // AXI read beats
    input  wire         rd_valid,
    output wire         rd_ready,
    input  wire [ 32:0] rd_line,
    input  wire [  6:0] rd_rob,

    // AXI write beats
    input  wire         wr_valid,
    output wire         wr_ready,
    input  wire [ 32:0] wr_line,
    input  wire [511:0] wr_data,
    input  wire [ 63:0] wr_strb,
    output wire         wr_accept,

    // Patrol scrub
    input  wire         scrub_valid,
    output wire         scrub_ready,
    input  wire [ 32:0] scrub_line,

    // Read lines to the reorder buffer
    output wire         rob_wr_valid,
    output wire [  6:0] rob_wr_slot,
    output wire [511:0] rob_wr_data,
    output wire         rob_wr_poison,
    output wire         rob_wr_error,

    // Atomic responses
    output wire         rsp_valid,
    input  wire         rsp_ready,
    output wire [  9:0] rsp_tag,
    output wire [127:0] rsp_data,
    output wire [  1:0] rsp_status,

    // Error events
    output wire         err_valid,
    output wire [ 32:0] err_line,
    output wire [  1:0] err_status,
    output wire [  3:0] err_device,
    output wire         err_patrol,

    // Tracker accept interface, the engine arrival order
    output wire         acc_valid,
    output wire [  2:0] acc_kind,
    output wire [ 32:0] acc_line,
    output wire [  5:0] acc_offset,
    output wire [  3:0] acc_op,
    output wire [  2:0] acc_size,
    output wire [  9:0] acc_ref,
    output wire [127:0] acc_operand0,
    output wire [127:0] acc_operand1,
    output wire [511:0] acc_wdata,
    output wire [ 63:0] acc_wstrb,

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
