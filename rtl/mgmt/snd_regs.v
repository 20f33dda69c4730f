// ============================================================================
// snd_regs.v : APB register file and mode registers
// ============================================================================

module snd_regs (
    clk,
    rst_n,
    apb_psel,
    apb_penable,
    apb_pwrite,
    apb_paddr,
    apb_pwdata,
    apb_pstrb,
    apb_pready,
    apb_prdata,
    apb_pslverr,
    cfg_strict,
    cfg_ue_error,
    cfg_demand_scrub,
    cfg_ecc_x8,
    cfg_wb_delay,
    cfg_mark0_valid,
    cfg_mark0_device,
    cfg_mark1_valid,
    cfg_mark1_device,
    cfg_retain_enable,
    cfg_retain_min_ops,
    ret_lookup,
    ret_hit,
    cfg_patrol_enable,
    cfg_patrol_interval,
    cfg_patrol_base,
    cfg_patrol_limit,
    cmd_patrol_restart,
    cmd_passes_clear,
    scr_pos,
    scr_passes,
    cfg_ce_threshold,
    cfg_irq_enable,
    cmd_irq_clear,
    cmd_ce_clear,
    cmd_ue_clear,
    cmd_log_pop,
    cmd_overflow_clear,
    log_irq_status,
    log_ce_count,
    log_ue_count,
    log_count,
    log_overflow,
    log_head_valid,
    log_head_line,
    log_head_device,
    log_head_ue,
    log_head_patrol,
    log_head_x8,
    cfg_admit_enable,
    cfg_yield_ops,
    cfg_limit_req,
    cfg_limit_class,
    cfg_limit_lines,
    cfg_class,
    admit_held_clear,
    admit_query_src,
    admit_class_count,
    admit_held_count,
    admit_query_count,
    admit_query_class
);

  `include "snd_params.vh"
  `include "snd_regs.vh"
  `include "snd_ecc.vh"

  input wire clk;
  input wire rst_n;

  // APB4
  input wire apb_psel;
  input wire apb_penable;
  input wire apb_pwrite;
  input wire [APB_ADDR_W-1:0] apb_paddr;
  input wire [APB_DATA_W-1:0] apb_pwdata;
  input wire [APB_STRB_W-1:0] apb_pstrb;
  output wire apb_pready;
  output wire [APB_DATA_W-1:0] apb_prdata;
  output wire apb_pslverr;

  // Modes
  output wire cfg_strict;
  output wire cfg_ue_error;
  output wire cfg_demand_scrub;
  output wire cfg_ecc_x8;
  output wire [WB_DELAY_W-1:0] cfg_wb_delay;

  // Device marks
  output wire cfg_mark0_valid;
  output wire [DEV_W-1:0] cfg_mark0_device;
  output wire cfg_mark1_valid;
  output wire [DEV_W-1:0] cfg_mark1_device;

  // Retained line cache, one lookup and one hit pulse per pipeline
  output wire cfg_retain_enable;
  output wire [RETAIN_OPS_W-1:0] cfg_retain_min_ops;
  input wire [SUBCHANNELS-1:0] ret_lookup;
  input wire [SUBCHANNELS-1:0] ret_hit;

  // Patrol scrub
  output wire cfg_patrol_enable;
  output wire [PATROL_IVL_W-1:0] cfg_patrol_interval;
  output wire [CH_LINE_W-1:0] cfg_patrol_base;
  output wire [CH_LINE_W-1:0] cfg_patrol_limit;
  output wire cmd_patrol_restart;
  output wire cmd_passes_clear;
  input wire [CH_LINE_W-1:0] scr_pos;
  input wire [PASSES_W-1:0] scr_passes;

  // Error log settings and actions
  output wire [CE_COUNT_W-1:0] cfg_ce_threshold;
  output wire [IRQ_W-1:0] cfg_irq_enable;
  output wire [IRQ_W-1:0] cmd_irq_clear;
  output wire [CE_COUNTERS-1:0] cmd_ce_clear;
  output wire [SUBCHANNELS-1:0] cmd_ue_clear;
  output wire cmd_log_pop;
  output wire cmd_overflow_clear;

  // Error log state
  input wire [IRQ_W-1:0] log_irq_status;
  input wire [CE_COUNTERS*CE_COUNT_W-1:0] log_ce_count;
  input wire [SUBCHANNELS*CE_COUNT_W-1:0] log_ue_count;
  input wire [LOG_STATUS_COUNT_W-1:0] log_count;
  input wire [CE_COUNT_W-1:0] log_overflow;
  input wire log_head_valid;
  input wire [CH_LINE_W-1:0] log_head_line;
  input wire [DEV_W-1:0] log_head_device;
  input wire log_head_ue;
  input wire log_head_patrol;
  input wire log_head_x8;

  // Requester admission
  output wire cfg_admit_enable;
  output wire [YIELD_W-1:0] cfg_yield_ops;
  output wire [CLASSES*ADMIT_CNT_W-1:0] cfg_limit_req;
  output wire [CLASSES*ADMIT_CNT_W-1:0] cfg_limit_class;
  output wire [CLASSES*LINES_LIM_W-1:0] cfg_limit_lines;
  output wire [REQUESTERS*CLASS_W-1:0] cfg_class;
  output wire [CLASSES-1:0] admit_held_clear;
  output wire [SRC_W-1:0] admit_query_src;
  input wire [CLASSES*ADMIT_CNT_W-1:0] admit_class_count;
  input wire [CLASSES*HELD_W-1:0] admit_held_count;
  input wire [ADMIT_CNT_W-1:0] admit_query_count;
  input wire [CLASS_W-1:0] admit_query_class;

  localparam MODE_W = 4;
  localparam MARK_DEVICE_W = DEV_W;
  localparam [MARK_DEVICE_W-1:0] MARK_DEVICE_LAST = DEVICES - 1;
  localparam REG_BYTES = 4;
  localparam COUNT_W = CE_COUNT_W;
  localparam LO_W = 32;
  localparam RETAIN_COUNTERS = 2 * SUBCHANNELS;

  // CE counters fill word slots 0 to 19 of the block at REG_CE_COUNT
  localparam CE_SLOT_W = 5;
  localparam CE_BLOCK_LSB = CE_SLOT_W + 2;
  localparam [CE_SLOT_W-1:0] CE_SLOT_LAST = CE_COUNTERS - 1;

  // ==========================================================================
  // Transfer phases
  // ==========================================================================

  // Read data and the error flag are decoded in the setup phase and held in
  // registers through the access phase, so PRDATA and PSLVERR leave flops.
  wire                  regs_setup;
  wire                  regs_write;
  wire                  regs_write_any;
  reg                   regs_error_q;
  reg  [APB_DATA_W-1:0] regs_rdata_q;

  assign regs_setup     = apb_psel && !apb_penable;
  assign regs_write     = apb_psel && apb_penable && apb_pwrite;
  assign regs_write_any = regs_write && (apb_pstrb != {REG_BYTES{1'b0}});

  // ==========================================================================
  // Address decode
  // ==========================================================================

  wire regs_hit_id = (apb_paddr == REG_ID);
  wire regs_hit_mode = (apb_paddr == REG_MODE);
  wire regs_hit_wb_delay = (apb_paddr == REG_WB_DELAY);
  wire regs_hit_mark0 = (apb_paddr == REG_MARK0);
  wire regs_hit_mark1 = (apb_paddr == REG_MARK1);
  wire regs_hit_ctrl = (apb_paddr == REG_PATROL_CTRL);
  wire regs_hit_ivl = (apb_paddr == REG_PATROL_IVL);
  wire regs_hit_base_lo = (apb_paddr == REG_PATROL_BASE_LO);
  wire regs_hit_base_hi = (apb_paddr == REG_PATROL_BASE_HI);
  wire regs_hit_lim_lo = (apb_paddr == REG_PATROL_LIM_LO);
  wire regs_hit_lim_hi = (apb_paddr == REG_PATROL_LIM_HI);
  wire regs_hit_pos_lo = (apb_paddr == REG_PATROL_POS_LO);
  wire regs_hit_pos_hi = (apb_paddr == REG_PATROL_POS_HI);
  wire regs_hit_passes = (apb_paddr == REG_PATROL_PASSES);
  wire regs_hit_irq_status = (apb_paddr == REG_IRQ_STATUS);
  wire regs_hit_irq_enable = (apb_paddr == REG_IRQ_ENABLE);
  wire regs_hit_threshold = (apb_paddr == REG_CE_THRESHOLD);
  wire regs_hit_log_status = (apb_paddr == REG_LOG_STATUS);
  wire regs_hit_log_pop = (apb_paddr == REG_LOG_POP);
  wire regs_hit_log_data0 = (apb_paddr == REG_LOG_DATA0);
  wire regs_hit_log_data1 = (apb_paddr == REG_LOG_DATA1);
  wire regs_hit_ue0 = (apb_paddr == REG_UE_COUNT0);
  wire regs_hit_ue1 = (apb_paddr == REG_UE_COUNT1);
  wire regs_hit_retain_ctrl = (apb_paddr == REG_RETAIN_CTRL);
  wire regs_hit_lookup0 = (apb_paddr == REG_RETAIN_LOOKUP0);
  wire regs_hit_hit0 = (apb_paddr == REG_RETAIN_HIT0);
  wire regs_hit_lookup1 = (apb_paddr == REG_RETAIN_LOOKUP1);
  wire regs_hit_hit1 = (apb_paddr == REG_RETAIN_HIT1);

  wire [CE_SLOT_W-1:0] regs_ce_slot = apb_paddr[CE_BLOCK_LSB-1:2];
  wire regs_hit_ce = (apb_paddr[APB_ADDR_W-1:CE_BLOCK_LSB] == REG_CE_COUNT[APB_ADDR_W-1:CE_BLOCK_LSB]) &&
      (apb_paddr[1:0] == 2'b00) && (regs_ce_slot <= CE_SLOT_LAST);

  // The admission registers decode their own addresses
  wire regs_hit_admit;
  wire [APB_DATA_W-1:0] regs_admit_rdata;

  wire regs_hit_patrol = regs_hit_ctrl || regs_hit_ivl || regs_hit_base_lo || regs_hit_base_hi || regs_hit_lim_lo ||
      regs_hit_lim_hi || regs_hit_pos_lo || regs_hit_pos_hi || regs_hit_passes;
  wire regs_hit_log = regs_hit_irq_status || regs_hit_irq_enable || regs_hit_threshold || regs_hit_log_status ||
      regs_hit_log_pop || regs_hit_log_data0 || regs_hit_log_data1 || regs_hit_ce || regs_hit_ue0 || regs_hit_ue1;
  wire regs_hit_retain = regs_hit_retain_ctrl || regs_hit_lookup0 || regs_hit_hit0 || regs_hit_lookup1 || regs_hit_hit1;
  wire regs_mapped = regs_hit_id || regs_hit_mode || regs_hit_wb_delay || regs_hit_mark0 || regs_hit_mark1 ||
      regs_hit_patrol || regs_hit_log || regs_hit_retain || regs_hit_admit;

  // Byte enables of a write
  wire [REG_BYTES-1:0] regs_byte_we = {REG_BYTES{regs_write}} & apb_pstrb;

  // ==========================================================================
  // Modes and marks
  // ==========================================================================

  reg [MODE_W-1:0] regs_mode_q;
  reg [WB_DELAY_W-1:0] regs_wb_delay_q;
  reg [MARK_DEVICE_W-1:0] regs_mark0_device_q;
  reg regs_mark0_valid_q;
  reg [MARK_DEVICE_W-1:0] regs_mark1_device_q;
  reg regs_mark1_valid_q;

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
  // Patrol settings
  // ==========================================================================

  reg                    regs_patrol_enable_q;
  reg [PATROL_IVL_W-1:0] regs_interval_q;
  reg [   CH_LINE_W-1:0] regs_base_q;
  reg [   CH_LINE_W-1:0] regs_limit_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      regs_patrol_enable_q <= PATROL_CTRL_RESET[PATROL_CTRL_ENABLE];
    end else if (regs_hit_ctrl && regs_byte_we[0]) begin
      regs_patrol_enable_q <= apb_pwdata[PATROL_CTRL_ENABLE];
    end
  end

  // Byte lanes of the interval, the base and the limit
  integer b;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      regs_interval_q <= PATROL_IVL_RESET[PATROL_IVL_W-1:0];
      regs_base_q     <= PATROL_BASE_RESET[CH_LINE_W-1:0];
      regs_limit_q    <= PATROL_LIM_RESET[CH_LINE_W-1:0];
    end else begin
      for (b = 0; b < PATROL_IVL_W / 8; b = b + 1) begin
        if (regs_hit_ivl && regs_byte_we[b]) begin
          regs_interval_q[8*b+:8] <= apb_pwdata[8*b+:8];
        end
      end
      for (b = 0; b < REG_BYTES; b = b + 1) begin
        if (regs_hit_base_lo && regs_byte_we[b]) begin
          regs_base_q[8*b+:8] <= apb_pwdata[8*b+:8];
        end
        if (regs_hit_lim_lo && regs_byte_we[b]) begin
          regs_limit_q[8*b+:8] <= apb_pwdata[8*b+:8];
        end
      end
      if (regs_hit_base_hi && regs_byte_we[0]) begin
        regs_base_q[CH_LINE_W-1:LO_W] <= apb_pwdata[PATROL_HI_W-1:0];
      end
      if (regs_hit_lim_hi && regs_byte_we[0]) begin
        regs_limit_q[CH_LINE_W-1:LO_W] <= apb_pwdata[PATROL_HI_W-1:0];
      end
    end
  end

  // Upper position bits, taken when the lower half is read so that a read of
  // PATROL_POS_LO then PATROL_POS_HI gives one position
  reg [PATROL_HI_W-1:0] regs_pos_hi_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      regs_pos_hi_q <= {PATROL_HI_W{1'b0}};
    end else if (regs_setup && !apb_pwrite && regs_hit_pos_lo) begin
      regs_pos_hi_q <= scr_pos[CH_LINE_W-1:LO_W];
    end
  end

  // ==========================================================================
  // Interrupt and threshold settings
  // ==========================================================================

  reg [  IRQ_W-1:0] regs_irq_enable_q;
  reg [COUNT_W-1:0] regs_threshold_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      regs_irq_enable_q <= IRQ_ENABLE_RESET[IRQ_W-1:0];
    end else if (regs_hit_irq_enable && regs_byte_we[0]) begin
      regs_irq_enable_q <= apb_pwdata[IRQ_W-1:0];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      regs_threshold_q <= CE_THRESHOLD_RESET[COUNT_W-1:0];
    end else if (regs_hit_threshold) begin
      if (regs_byte_we[0]) begin
        regs_threshold_q[7:0] <= apb_pwdata[7:0];
      end
      if (regs_byte_we[1]) begin
        regs_threshold_q[15:8] <= apb_pwdata[15:8];
      end
    end
  end

  // ==========================================================================
  // Retained line cache
  // ==========================================================================

  reg                    regs_retain_enable_q;
  reg [RETAIN_OPS_W-1:0] regs_min_ops_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      regs_retain_enable_q <= RETAIN_CTRL_RESET[RETAIN_CTRL_ENABLE];
      regs_min_ops_q       <= RETAIN_CTRL_RESET[RETAIN_CTRL_MIN_OPS_LSB+:RETAIN_OPS_W];
    end else if (regs_hit_retain_ctrl) begin
      if (regs_byte_we[0]) begin
        regs_retain_enable_q <= apb_pwdata[RETAIN_CTRL_ENABLE];
      end
      if (regs_byte_we[1]) begin
        regs_min_ops_q <= apb_pwdata[RETAIN_CTRL_MIN_OPS_LSB+:RETAIN_OPS_W];
      end
    end
  end

  // Lookup and hit counters, {HIT1, LOOKUP1, HIT0, LOOKUP0}
  reg [RETAIN_COUNTERS*RETAIN_CNT_W-1:0] regs_retain_count_q;

  wire [RETAIN_COUNTERS-1:0] regs_retain_event = {ret_hit[1], ret_lookup[1], ret_hit[0], ret_lookup[0]};

  genvar k;
  generate
    for (k = 0; k < RETAIN_COUNTERS; k = k + 1) begin : g_retain_count
      wire [RETAIN_CNT_W-1:0] count = regs_retain_count_q[k*RETAIN_CNT_W+:RETAIN_CNT_W];
      wire saturated = (count == {RETAIN_CNT_W{1'b1}});

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          regs_retain_count_q[k*RETAIN_CNT_W+:RETAIN_CNT_W] <= {RETAIN_CNT_W{1'b0}};
        end else if (regs_retain_event[k] && !saturated) begin
          regs_retain_count_q[k*RETAIN_CNT_W+:RETAIN_CNT_W] <= count + 1'b1;
        end
      end
    end
  endgenerate

  // ==========================================================================
  // Admission registers
  // ==========================================================================

  snd_regs_admit u_admit_regs (
      .clk              (clk),
      .rst_n            (rst_n),
      .apb_paddr        (apb_paddr),
      .apb_pwdata       (apb_pwdata),
      .byte_we          (regs_byte_we),
      .write_any        (regs_write_any),
      .hit              (regs_hit_admit),
      .rdata            (regs_admit_rdata),
      .cfg_admit_enable (cfg_admit_enable),
      .cfg_yield_ops    (cfg_yield_ops),
      .cfg_limit_req    (cfg_limit_req),
      .cfg_limit_class  (cfg_limit_class),
      .cfg_limit_lines  (cfg_limit_lines),
      .cfg_class        (cfg_class),
      .admit_held_clear (admit_held_clear),
      .admit_query_src  (admit_query_src),
      .admit_class_count(admit_class_count),
      .admit_held_count (admit_held_count),
      .admit_query_count(admit_query_count),
      .admit_query_class(admit_query_class)
  );

  // ==========================================================================
  // Register actions
  // ==========================================================================

  // Clears, pops and restarts act on a write with any byte strobe set,
  // whatever the data. Interrupt status bits clear where a one is written.
  reg [CE_COUNTERS-1:0] regs_ce_clear;
  reg [COUNT_W-1:0] regs_ce_value;
  integer i;
  always @(*) begin
    regs_ce_value = {COUNT_W{1'b0}};
    for (i = 0; i < CE_COUNTERS; i = i + 1) begin
      regs_ce_clear[i] = regs_write_any && regs_hit_ce && (regs_ce_slot == i[CE_SLOT_W-1:0]);
      if (regs_ce_slot == i[CE_SLOT_W-1:0]) begin
        regs_ce_value = log_ce_count[i*COUNT_W+:COUNT_W];
      end
    end
  end

  assign cmd_patrol_restart = regs_write_any &&
      (regs_hit_base_lo || regs_hit_base_hi || regs_hit_lim_lo || regs_hit_lim_hi);
  assign cmd_passes_clear = regs_write_any && regs_hit_passes;
  assign cmd_irq_clear = {IRQ_W{regs_hit_irq_status && regs_byte_we[0]}} & apb_pwdata[IRQ_W-1:0];
  assign cmd_ce_clear = regs_ce_clear;
  assign cmd_ue_clear = {regs_write_any && regs_hit_ue1, regs_write_any && regs_hit_ue0};
  assign cmd_log_pop = regs_write_any && regs_hit_log_pop;
  assign cmd_overflow_clear = regs_write_any && regs_hit_log_status;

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

    // Patrol
    if (regs_hit_ctrl) begin
      regs_rdata[PATROL_CTRL_ENABLE] = regs_patrol_enable_q;
    end
    if (regs_hit_ivl) begin
      regs_rdata[PATROL_IVL_W-1:0] = regs_interval_q;
    end
    if (regs_hit_base_lo) begin
      regs_rdata = regs_base_q[LO_W-1:0];
    end
    if (regs_hit_base_hi) begin
      regs_rdata[PATROL_HI_W-1:0] = regs_base_q[CH_LINE_W-1:LO_W];
    end
    if (regs_hit_lim_lo) begin
      regs_rdata = regs_limit_q[LO_W-1:0];
    end
    if (regs_hit_lim_hi) begin
      regs_rdata[PATROL_HI_W-1:0] = regs_limit_q[CH_LINE_W-1:LO_W];
    end
    if (regs_hit_pos_lo) begin
      regs_rdata = scr_pos[LO_W-1:0];
    end
    if (regs_hit_pos_hi) begin
      regs_rdata[PATROL_HI_W-1:0] = regs_pos_hi_q;
    end
    if (regs_hit_passes) begin
      regs_rdata = scr_passes;
    end

    // Interrupt
    if (regs_hit_irq_status) begin
      regs_rdata[IRQ_W-1:0] = log_irq_status;
    end
    if (regs_hit_irq_enable) begin
      regs_rdata[IRQ_W-1:0] = regs_irq_enable_q;
    end
    if (regs_hit_threshold) begin
      regs_rdata[COUNT_W-1:0] = regs_threshold_q;
    end

    // Record FIFO
    if (regs_hit_log_status) begin
      regs_rdata[LOG_STATUS_COUNT_LSB+:LOG_STATUS_COUNT_W] = log_count;
      regs_rdata[LOG_STATUS_OVERFLOW_LSB+:COUNT_W]         = log_overflow;
    end
    if (regs_hit_log_data0) begin
      regs_rdata = log_head_line[LO_W-1:0];
    end
    if (regs_hit_log_data1) begin
      regs_rdata[LOG_DATA1_LINE_HI_LSB+:PATROL_HI_W] = log_head_line[CH_LINE_W-1:LO_W];
      regs_rdata[LOG_DATA1_DEVICE_LSB+:DEV_W]        = log_head_device;
      regs_rdata[LOG_DATA1_UE]                       = log_head_ue;
      regs_rdata[LOG_DATA1_PATROL]                   = log_head_patrol;
      regs_rdata[LOG_DATA1_X8]                       = log_head_x8;
      regs_rdata[LOG_DATA1_VALID]                    = log_head_valid;
    end

    // Counters
    if (regs_hit_ce) begin
      regs_rdata[COUNT_W-1:0] = regs_ce_value;
    end
    if (regs_hit_ue0) begin
      regs_rdata[COUNT_W-1:0] = log_ue_count[0+:COUNT_W];
    end
    if (regs_hit_ue1) begin
      regs_rdata[COUNT_W-1:0] = log_ue_count[COUNT_W+:COUNT_W];
    end

    // Retained line cache
    if (regs_hit_retain_ctrl) begin
      regs_rdata[RETAIN_CTRL_ENABLE]                    = regs_retain_enable_q;
      regs_rdata[RETAIN_CTRL_MIN_OPS_LSB+:RETAIN_OPS_W] = regs_min_ops_q;
    end
    if (regs_hit_lookup0) begin
      regs_rdata = regs_retain_count_q[0*RETAIN_CNT_W+:RETAIN_CNT_W];
    end
    if (regs_hit_hit0) begin
      regs_rdata = regs_retain_count_q[1*RETAIN_CNT_W+:RETAIN_CNT_W];
    end
    if (regs_hit_lookup1) begin
      regs_rdata = regs_retain_count_q[2*RETAIN_CNT_W+:RETAIN_CNT_W];
    end
    if (regs_hit_hit1) begin
      regs_rdata = regs_retain_count_q[3*RETAIN_CNT_W+:RETAIN_CNT_W];
    end

    // Admission
    if (regs_hit_admit) begin
      regs_rdata = regs_admit_rdata;
    end
  end

  // ==========================================================================
  // Response
  // ==========================================================================

  // No wait states. Ready comes from a flop set at the first edge after
  // reset, so it is low in the first cycle, where only a setup phase fits.
  reg regs_ready_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      regs_ready_q <= 1'b0;
      regs_error_q <= 1'b0;
      regs_rdata_q <= {APB_DATA_W{1'b0}};
    end else begin
      regs_ready_q <= 1'b1;
      regs_error_q <= regs_setup && !regs_mapped;
      regs_rdata_q <= (regs_setup && !apb_pwrite) ? regs_rdata : {APB_DATA_W{1'b0}};
    end
  end

  assign apb_pready          = regs_ready_q;
  assign apb_prdata          = regs_rdata_q;
  assign apb_pslverr         = regs_error_q;

  // ==========================================================================
  // Configuration outputs
  // ==========================================================================

  assign cfg_strict          = regs_mode_q[MODE_STRICT];
  assign cfg_ue_error        = regs_mode_q[MODE_UE_ERROR];
  assign cfg_demand_scrub    = regs_mode_q[MODE_DEMAND_SCRUB];
  assign cfg_ecc_x8          = regs_mode_q[MODE_ECC_X8];
  assign cfg_wb_delay        = regs_wb_delay_q;

  // A device number past the last device leaves the subchannel unmarked
  assign cfg_mark0_valid     = regs_mark0_valid_q && (regs_mark0_device_q <= MARK_DEVICE_LAST);
  assign cfg_mark0_device    = regs_mark0_device_q;
  assign cfg_mark1_valid     = regs_mark1_valid_q && (regs_mark1_device_q <= MARK_DEVICE_LAST);
  assign cfg_mark1_device    = regs_mark1_device_q;

  assign cfg_patrol_enable   = regs_patrol_enable_q;
  assign cfg_patrol_interval = regs_interval_q;
  assign cfg_patrol_base     = regs_base_q;
  assign cfg_patrol_limit    = regs_limit_q;
  assign cfg_ce_threshold    = regs_threshold_q;
  assign cfg_irq_enable      = regs_irq_enable_q;
  assign cfg_retain_enable   = regs_retain_enable_q;
  assign cfg_retain_min_ops  = regs_min_ops_q;

endmodule
