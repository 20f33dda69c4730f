// ============================================================================
// snd_error_log.v : error counters, record FIFO and interrupt
// ============================================================================

module snd_error_log (
    clk,
    rst_n,
    err0_valid,
    err0_line,
    err0_status,
    err0_device,
    err0_patrol,
    err0_x8,
    err1_valid,
    err1_line,
    err1_status,
    err1_device,
    err1_patrol,
    err1_x8,
    cfg_ecc_x8,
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
    irq
);

  `include "snd_params.vh"
  `include "snd_ecc.vh"
  `include "snd_regs.vh"

  input wire clk;
  input wire rst_n;

  // Error events, subchannel 0
  input wire err0_valid;
  input wire [SUB_LINE_W-1:0] err0_line;
  input wire [DEC_W-1:0] err0_status;
  input wire [DEV_W-1:0] err0_device;
  input wire err0_patrol;
  input wire err0_x8;

  // Error events, subchannel 1
  input wire err1_valid;
  input wire [SUB_LINE_W-1:0] err1_line;
  input wire [DEC_W-1:0] err1_status;
  input wire [DEV_W-1:0] err1_device;
  input wire err1_patrol;
  input wire err1_x8;

  // Settings and register actions
  input wire cfg_ecc_x8;
  input wire [CE_COUNT_W-1:0] cfg_ce_threshold;
  input wire [IRQ_W-1:0] cfg_irq_enable;
  input wire [IRQ_W-1:0] cmd_irq_clear;
  input wire [CE_COUNTERS-1:0] cmd_ce_clear;
  input wire [SUBCHANNELS-1:0] cmd_ue_clear;
  input wire cmd_log_pop;
  input wire cmd_overflow_clear;

  // State read through the registers
  output wire [IRQ_W-1:0] log_irq_status;
  output wire [CE_COUNTERS*CE_COUNT_W-1:0] log_ce_count;
  output wire [SUBCHANNELS*CE_COUNT_W-1:0] log_ue_count;
  output wire [LOG_STATUS_COUNT_W-1:0] log_count;
  output wire [CE_COUNT_W-1:0] log_overflow;
  output wire log_head_valid;
  output wire [CH_LINE_W-1:0] log_head_line;
  output wire [DEV_W-1:0] log_head_device;
  output wire log_head_ue;
  output wire log_head_patrol;
  output wire log_head_x8;

  output wire irq;

  localparam COUNT_W = CE_COUNT_W;
  localparam [COUNT_W-1:0] COUNT_MAX = {COUNT_W{1'b1}};
  localparam [COUNT_W-1:0] COUNT_ONE = 1;
  localparam [DEV_W-1:0] LAST_DEVICE = DEVICES - 1;
  localparam PTR_W = $clog2(LOG_DEPTH);
  localparam LEVEL_W = PTR_W + 1;
  localparam [LEVEL_W-1:0] LOG_FULL = LOG_DEPTH;

  // Records arriving in one cycle, 0 to 2
  localparam ARRIVE_W = 2;
  localparam [ARRIVE_W-1:0] ARRIVE_NONE = 0;
  localparam [ARRIVE_W-1:0] ARRIVE_BOTH = 2;

  // Record: {x8, patrol, uncorrectable, device, channel line index}
  localparam REC_LINE_LSB = 0;
  localparam REC_DEVICE_LSB = REC_LINE_LSB + CH_LINE_W;
  localparam REC_UE = REC_DEVICE_LSB + DEV_W;
  localparam REC_PATROL = REC_UE + 1;
  localparam REC_X8 = REC_PATROL + 1;
  localparam REC_W = REC_X8 + 1;

  // ==========================================================================
  // Events
  // ==========================================================================

  wire [SUBCHANNELS-1:0] ev_valid;
  wire [SUBCHANNELS-1:0] ev_ce;
  wire [SUBCHANNELS-1:0] ev_ue;
  wire [SUBCHANNELS-1:0] ev_mode_match;
  wire [DEV_W-1:0] ev_device[0:SUBCHANNELS-1];
  wire [REC_W-1:0] ev_record[0:SUBCHANNELS-1];

  assign ev_ce[0]         = err0_valid && (err0_status == DEC_CORRECTED);
  assign ev_ue[0]         = err0_valid && (err0_status == DEC_UE);
  assign ev_ce[1]         = err1_valid && (err1_status == DEC_CORRECTED);
  assign ev_ue[1]         = err1_valid && (err1_status == DEC_UE);
  assign ev_valid         = ev_ce | ev_ue;

  // A corrected event decoded under the other mode names a device of the
  // other geometry. It is recorded but reaches no counter and no threshold.
  assign ev_mode_match[0] = (err0_x8 == cfg_ecc_x8);
  assign ev_mode_match[1] = (err1_x8 == cfg_ecc_x8);

  // The device of an uncorrectable event is not defined, so it is logged as 0
  assign ev_device[0]     = ev_ue[0] ? {DEV_W{1'b0}} : err0_device;
  assign ev_device[1]     = ev_ue[1] ? {DEV_W{1'b0}} : err1_device;
  assign ev_record[0]     = {err0_x8, err0_patrol, ev_ue[0], ev_device[0], err0_line, 1'b0};
  assign ev_record[1]     = {err1_x8, err1_patrol, ev_ue[1], ev_device[1], err1_line, 1'b1};

  // ==========================================================================
  // Corrected-error counters
  // ==========================================================================

  // One counter per device of each subchannel. Each subchannel sees at most
  // one event per cycle, so each side reads, bumps and writes back one
  // counter. A clear in the same cycle applies first, so no event is lost.
  // The clear selects after the increment, to keep the APB decode off the
  // adder path.
  reg  [    COUNT_W-1:0] ce_count_q   [0:CE_COUNTERS-1];
  reg  [    COUNT_W-1:0] ce_old       [0:SUBCHANNELS-1];
  reg  [SUBCHANNELS-1:0] ce_old_clear;
  wire [    COUNT_W-1:0] ce_new       [0:SUBCHANNELS-1];
  wire [SUBCHANNELS-1:0] ce_count_ev;
  wire [SUBCHANNELS-1:0] ce_reach;
  reg  [    COUNT_W-1:0] ue_count_q   [0:SUBCHANNELS-1];
  wire [    COUNT_W-1:0] ue_new       [0:SUBCHANNELS-1];

  genvar g;
  genvar d;
  generate
    for (g = 0; g < SUBCHANNELS; g = g + 1) begin : g_sub

      // Counter of the event's device
      integer k;
      always @(*) begin
        ce_old[g]       = {COUNT_W{1'b0}};
        ce_old_clear[g] = 1'b0;
        for (k = 0; k < DEVICES; k = k + 1) begin
          if (ev_device[g] == k[DEV_W-1:0]) begin
            ce_old[g]       = ce_count_q[g*DEVICES+k];
            ce_old_clear[g] = cmd_ce_clear[g*DEVICES+k];
          end
        end
      end

      assign ce_count_ev[g] = ev_ce[g] && ev_mode_match[g] && (ev_device[g] <= LAST_DEVICE);
      assign ce_new[g]      = ce_old_clear[g] ? COUNT_ONE : (ce_old[g] == COUNT_MAX) ? COUNT_MAX : ce_old[g] + 1'b1;
      assign ce_reach[g]    = ce_count_ev[g] && (ce_new[g] >= cfg_ce_threshold);

      for (d = 0; d < DEVICES; d = d + 1) begin : g_device
        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            ce_count_q[g*DEVICES+d] <= {COUNT_W{1'b0}};
          end else if (ce_count_ev[g] && (ev_device[g] == d)) begin
            ce_count_q[g*DEVICES+d] <= ce_new[g];
          end else if (cmd_ce_clear[g*DEVICES+d]) begin
            ce_count_q[g*DEVICES+d] <= {COUNT_W{1'b0}};
          end
        end
      end

      // Uncorrectable errors of the subchannel
      assign ue_new[g] = cmd_ue_clear[g] ? COUNT_ONE : (ue_count_q[g] == COUNT_MAX) ? COUNT_MAX : ue_count_q[g] + 1'b1;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          ue_count_q[g] <= {COUNT_W{1'b0}};
        end else if (ev_ue[g]) begin
          ue_count_q[g] <= ue_new[g];
        end else if (cmd_ue_clear[g]) begin
          ue_count_q[g] <= {COUNT_W{1'b0}};
        end
      end

    end
  endgenerate

  // ==========================================================================
  // Interrupt status
  // ==========================================================================

  // An event sets its bit even in the cycle that software clears it
  reg  [IRQ_W-1:0] irq_status_q;
  wire [IRQ_W-1:0] irq_set;

  assign irq_set[IRQ_CE_THRESHOLD] = |ce_reach;
  assign irq_set[IRQ_UE]           = |ev_ue;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_status_q <= {IRQ_W{1'b0}};
    end else begin
      irq_status_q <= (irq_status_q & ~cmd_irq_clear) | irq_set;
    end
  end

  assign irq = |(irq_status_q & cfg_irq_enable);

  // ==========================================================================
  // Record FIFO
  // ==========================================================================

  // A pop frees its entry for the events of the same cycle. Subchannel 0's
  // record goes first when both arrive and only one fits. The pointers wrap
  // by overflow, as the depth is a power of two.
  reg  [   PTR_W-1:0] log_rd_q;
  reg  [   PTR_W-1:0] log_wr_q;
  reg  [ LEVEL_W-1:0] log_level_q;
  reg  [ COUNT_W-1:0] log_overflow_q;

  wire                log_pop = cmd_log_pop && (log_level_q != {LEVEL_W{1'b0}});
  wire [ LEVEL_W-1:0] log_room = LOG_FULL - log_level_q + {{(LEVEL_W - 1) {1'b0}}, log_pop};
  wire [ARRIVE_W-1:0] log_arrive = {1'b0, ev_valid[0]} + {1'b0, ev_valid[1]};
  wire [ARRIVE_W-1:0] log_push;
  wire [ARRIVE_W-1:0] log_lost;
  wire [   REC_W-1:0] log_first = ev_valid[0] ? ev_record[0] : ev_record[1];

  assign log_push = (log_room >= {{(LEVEL_W - ARRIVE_W) {1'b0}}, log_arrive}) ? log_arrive : log_room[ARRIVE_W-1:0];
  assign log_lost = log_arrive - log_push;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      log_rd_q    <= {PTR_W{1'b0}};
      log_wr_q    <= {PTR_W{1'b0}};
      log_level_q <= {LEVEL_W{1'b0}};
    end else begin
      log_rd_q    <= log_rd_q + {{(PTR_W - 1) {1'b0}}, log_pop};
      log_wr_q    <= log_wr_q + {{(PTR_W - ARRIVE_W) {1'b0}}, log_push};
      log_level_q <= log_level_q - {{(LEVEL_W - 1) {1'b0}}, log_pop} + {{(LEVEL_W - ARRIVE_W) {1'b0}}, log_push};
    end
  end

  reg [REC_W-1:0] log_mem_q[0:LOG_DEPTH-1];

  always @(posedge clk) begin
    if (log_push != ARRIVE_NONE) begin
      log_mem_q[log_wr_q] <= log_first;
    end
    if (log_push == ARRIVE_BOTH) begin
      log_mem_q[log_wr_q+1'b1] <= ev_record[1];
    end
  end

  // Lost records, cleared before the losses of the same cycle are added
  wire [COUNT_W-1:0] log_overflow_base = cmd_overflow_clear ? {COUNT_W{1'b0}} : log_overflow_q;
  wire [  COUNT_W:0] log_overflow_sum = {1'b0, log_overflow_base} + {{(COUNT_W - 1) {1'b0}}, log_lost};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      log_overflow_q <= {COUNT_W{1'b0}};
    end else begin
      log_overflow_q <= log_overflow_sum[COUNT_W] ? COUNT_MAX : log_overflow_sum[COUNT_W-1:0];
    end
  end

  // ==========================================================================
  // Register view
  // ==========================================================================

  generate
    for (g = 0; g < CE_COUNTERS; g = g + 1) begin : g_ce_view
      assign log_ce_count[g*COUNT_W+:COUNT_W] = ce_count_q[g];
    end
  endgenerate

  assign log_irq_status = irq_status_q;
  assign log_ue_count   = {ue_count_q[1], ue_count_q[0]};
  assign log_count      = log_level_q;
  assign log_overflow   = log_overflow_q;
  assign log_head_valid = (log_level_q != {LEVEL_W{1'b0}});

  // An empty FIFO shows an all-zero record
  wire [REC_W-1:0] log_head = log_head_valid ? log_mem_q[log_rd_q] : {REC_W{1'b0}};

  assign log_head_line   = log_head[REC_LINE_LSB+:CH_LINE_W];
  assign log_head_device = log_head[REC_DEVICE_LSB+:DEV_W];
  assign log_head_ue     = log_head[REC_UE];
  assign log_head_patrol = log_head[REC_PATROL];
  assign log_head_x8     = log_head[REC_X8];

endmodule
