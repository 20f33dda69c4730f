// ============================================================================
// snd_regs.v : APB register file and mode registers
// ============================================================================

module snd_regs (
    input  wire        clk,
    input  wire        rst_n,

    // APB4
    input  wire        apb_psel,
    input  wire        apb_penable,
    input  wire        apb_pwrite,
    input  wire [11:0] apb_paddr,
    input  wire [31:0] apb_pwdata,
    input  wire [ 3:0] apb_pstrb,
    output wire        apb_pready,
    output wire [31:0] apb_prdata,
    output wire        apb_pslverr,

    // Modes
    output wire        cfg_strict,
    output wire        cfg_ue_error,
    output wire        cfg_demand_scrub,
    output wire [15:0] cfg_wb_delay
);

endmodule
