// ============================================================================
// snd_regs.v : APB register file and mode registers
// ============================================================================

module snd_regs (
    input wire clk,
    input wire rst_n,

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
    output wire [15:0] cfg_wb_delay,

    // Device marks
    output wire       cfg_mark0_valid,
    output wire [3:0] cfg_mark0_device,
    output wire       cfg_mark1_valid,
    output wire [3:0] cfg_mark1_device
);

  `include "snd_params.vh"
  `include "snd_regs.vh"

  localparam MODE_W = 3;
  localparam MARK_DEVICE_W = 4;
  localparam [MARK_DEVICE_W-1:0] MARK_DEVICE_LAST = DEVICES - 1;
  localparam REG_BYTES = 2;

  // ==========================================================================
  // Transfer phases
  // ==========================================================================

  // Read data and the error flag are decoded in the setup phase and held in
  // registers through the access phase, so PRDATA and PSLVERR leave flops.
  wire                  regs_setup;
  wire                  regs_write;
  reg                   regs_error_q;
  reg  [APB_DATA_W-1:0] regs_rdata_q;

  assign regs_setup = apb_psel && !apb_penable;
  assign regs_write = apb_psel && apb_penable && apb_pwrite;

  // ==========================================================================
  // Registers
  // ==========================================================================

  reg  [       MODE_W-1:0] regs_mode_q;
  reg  [   WB_DELAY_W-1:0] regs_wb_delay_q;
  reg  [MARK_DEVICE_W-1:0] regs_mark0_device_q;
  reg                      regs_mark0_valid_q;
  reg  [MARK_DEVICE_W-1:0] regs_mark1_device_q;
  reg                      regs_mark1_valid_q;

  wire                     regs_hit_id;
  wire                     regs_hit_mode;
  wire                     regs_hit_wb_delay;
  wire                     regs_hit_mark0;
  wire                     regs_hit_mark1;
  wire                     regs_mapped;
  wire [    REG_BYTES-1:0] regs_byte_we;

  // Address decode
  assign regs_hit_id       = (apb_paddr == REG_ID);
  assign regs_hit_mode     = (apb_paddr == REG_MODE);
  assign regs_hit_wb_delay = (apb_paddr == REG_WB_DELAY);
  assign regs_hit_mark0    = (apb_paddr == REG_MARK0);
  assign regs_hit_mark1    = (apb_paddr == REG_MARK1);
  assign regs_mapped       = regs_hit_id || regs_hit_mode || regs_hit_wb_delay || regs_hit_mark0 || regs_hit_mark1;

  // Byte enables of a write, every field lying in the two low bytes
  assign regs_byte_we      = {REG_BYTES{regs_write}} & apb_pstrb[REG_BYTES-1:0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      regs_mode_q <= MODE_RESET[MODE_W-1:0];
    end else if (regs_hit_mode && regs_byte_we[0]) begin
      regs_mode_q <= apb_pwdata[MODE_W-1:0];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      regs_wb_delay_q <= WB_DELAY_RESET[WB_DELAY_W-1:0];
    end else if (regs_hit_wb_delay) begin
      if (regs_byte_we[0]) begin
        regs_wb_delay_q[7:0] <= apb_pwdata[7:0];
      end
      if (regs_byte_we[1]) begin
        regs_wb_delay_q[15:8] <= apb_pwdata[15:8];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      regs_mark0_device_q <= {MARK_DEVICE_W{1'b0}};
      regs_mark0_valid_q  <= 1'b0;
    end else if (regs_hit_mark0) begin
      if (regs_byte_we[0]) begin
        regs_mark0_device_q <= apb_pwdata[MARK_DEVICE_LSB+:MARK_DEVICE_W];
      end
      if (regs_byte_we[1]) begin
        regs_mark0_valid_q <= apb_pwdata[MARK_VALID];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      regs_mark1_device_q <= {MARK_DEVICE_W{1'b0}};
      regs_mark1_valid_q  <= 1'b0;
    end else if (regs_hit_mark1) begin
      if (regs_byte_we[0]) begin
        regs_mark1_device_q <= apb_pwdata[MARK_DEVICE_LSB+:MARK_DEVICE_W];
      end
      if (regs_byte_we[1]) begin
        regs_mark1_valid_q <= apb_pwdata[MARK_VALID];
      end
    end
  end

  // ==========================================================================
  // Read mux
  // ==========================================================================

  reg [APB_DATA_W-1:0] regs_rdata;

  always @(*) begin
    regs_rdata = {APB_DATA_W{1'b0}};
    if (regs_hit_id) begin
      regs_rdata = ID_VALUE;
    end
    if (regs_hit_mode) begin
      regs_rdata[MODE_W-1:0] = regs_mode_q;
    end
    if (regs_hit_wb_delay) begin
      regs_rdata[WB_DELAY_W-1:0] = regs_wb_delay_q;
    end
    if (regs_hit_mark0) begin
      regs_rdata[MARK_DEVICE_LSB+:MARK_DEVICE_W] = regs_mark0_device_q;
      regs_rdata[MARK_VALID]                     = regs_mark0_valid_q;
    end
    if (regs_hit_mark1) begin
      regs_rdata[MARK_DEVICE_LSB+:MARK_DEVICE_W] = regs_mark1_device_q;
      regs_rdata[MARK_VALID]                     = regs_mark1_valid_q;
    end
  end

  // ==========================================================================
  // Response
  // ==========================================================================

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      regs_error_q <= 1'b0;
      regs_rdata_q <= {APB_DATA_W{1'b0}};
    end else begin
      regs_error_q <= regs_setup && !regs_mapped;
      regs_rdata_q <= (regs_setup && !apb_pwrite) ? regs_rdata : {APB_DATA_W{1'b0}};
    end
  end

  // No wait states, so ready follows the reset alone. It is high from the
  // first cycle after reset, as a transfer may start there.
  assign apb_pready       = rst_n;
  assign apb_prdata       = regs_rdata_q;
  assign apb_pslverr      = regs_error_q;

  // ==========================================================================
  // Configuration outputs
  // ==========================================================================

  assign cfg_strict       = regs_mode_q[MODE_STRICT];
  assign cfg_ue_error     = regs_mode_q[MODE_UE_ERROR];
  assign cfg_demand_scrub = regs_mode_q[MODE_DEMAND_SCRUB];
  assign cfg_wb_delay     = regs_wb_delay_q;

  // A device number past the last device leaves the subchannel unmarked
  assign cfg_mark0_valid  = regs_mark0_valid_q && (regs_mark0_device_q <= MARK_DEVICE_LAST);
  assign cfg_mark0_device = regs_mark0_device_q;
  assign cfg_mark1_valid  = regs_mark1_valid_q && (regs_mark1_device_q <= MARK_DEVICE_LAST);
  assign cfg_mark1_device = regs_mark1_device_q;

endmodule
