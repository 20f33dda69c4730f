// ============================================================================
// snd_top.v : Soundings-AMO engine top level
// ============================================================================

module snd_top (
    clk,
    rst_n,
    axi_awid,
    axi_awaddr,
    axi_awlen,
    axi_awsize,
    axi_awburst,
    axi_awlock,
    axi_awcache,
    axi_awprot,
    axi_awqos,
    axi_awvalid,
    axi_awready,
    axi_wdata,
    axi_wstrb,
    axi_wlast,
    axi_wvalid,
    axi_wready,
    axi_bid,
    axi_bresp,
    axi_bvalid,
    axi_bready,
    axi_arid,
    axi_araddr,
    axi_arlen,
    axi_arsize,
    axi_arburst,
    axi_arlock,
    axi_arcache,
    axi_arprot,
    axi_arqos,
    axi_arvalid,
    axi_arready,
    axi_rid,
    axi_rdata,
    axi_rresp,
    axi_rlast,
    axi_ruser,
    axi_rvalid,
    axi_rready,
    amo_req_valid,
    amo_req_ready,
    amo_req_tag,
    amo_req_op,
    amo_req_size,
    amo_req_addr,
    amo_req_operand0,
    amo_req_operand1,
    amo_req_operand2,
    amo_req_operand3,
    amo_req_src,
    amo_req_admit,
    amo_rsp_valid,
    amo_rsp_ready,
    amo_rsp_tag,
    amo_rsp_data,
    amo_rsp_status,
    sch0_rd_cmd_valid,
    sch0_rd_cmd_addr,
    sch0_rd_cmd_id,
    sch0_rd_credit,
    sch0_wr_cmd_valid,
    sch0_wr_cmd_addr,
    sch0_wr_cmd_id,
    sch0_wr_cmd_data,
    sch0_wr_credit,
    sch0_rd_data_valid,
    sch0_rd_data_id,
    sch0_rd_data,
    sch0_wr_done_valid,
    sch0_wr_done_id,
    sch1_rd_cmd_valid,
    sch1_rd_cmd_addr,
    sch1_rd_cmd_id,
    sch1_rd_credit,
    sch1_wr_cmd_valid,
    sch1_wr_cmd_addr,
    sch1_wr_cmd_id,
    sch1_wr_cmd_data,
    sch1_wr_credit,
    sch1_rd_data_valid,
    sch1_rd_data_id,
    sch1_rd_data,
    sch1_wr_done_valid,
    sch1_wr_done_id,
    apb_psel,
    apb_penable,
    apb_pwrite,
    apb_paddr,
    apb_pwdata,
    apb_pstrb,
    apb_pprot,
    apb_pready,
    apb_prdata,
    apb_pslverr,
    irq
);

  `include "snd_params.vh"
  `include "snd_regs.vh"
  `include "snd_ecc.vh"

  input wire clk;
  input wire rst_n;

  // AXI4 slave, write address
  input wire [AXI_ID_W-1:0] axi_awid;
  input wire [ADDR_W-1:0] axi_awaddr;
  input wire [AXI_LEN_W-1:0] axi_awlen;
  input wire [AXI_SIZE_W-1:0] axi_awsize;
  input wire [AXI_BURST_W-1:0] axi_awburst;
  input wire axi_awlock;
  input wire [AXI_CACHE_W-1:0] axi_awcache;
  input wire [AXI_PROT_W-1:0] axi_awprot;
  input wire [AXI_QOS_W-1:0] axi_awqos;
  input wire axi_awvalid;
  output wire axi_awready;

  // AXI4 slave, write data
  input wire [AXI_DATA_W-1:0] axi_wdata;
  input wire [AXI_STRB_W-1:0] axi_wstrb;
  input wire axi_wlast;
  input wire axi_wvalid;
  output wire axi_wready;

  // AXI4 slave, write response
  output wire [AXI_ID_W-1:0] axi_bid;
  output wire [AXI_RESP_W-1:0] axi_bresp;
  output wire axi_bvalid;
  input wire axi_bready;

  // AXI4 slave, read address
  input wire [AXI_ID_W-1:0] axi_arid;
  input wire [ADDR_W-1:0] axi_araddr;
  input wire [AXI_LEN_W-1:0] axi_arlen;
  input wire [AXI_SIZE_W-1:0] axi_arsize;
  input wire [AXI_BURST_W-1:0] axi_arburst;
  input wire axi_arlock;
  input wire [AXI_CACHE_W-1:0] axi_arcache;
  input wire [AXI_PROT_W-1:0] axi_arprot;
  input wire [AXI_QOS_W-1:0] axi_arqos;
  input wire axi_arvalid;
  output wire axi_arready;

  // AXI4 slave, read data
  output wire [AXI_ID_W-1:0] axi_rid;
  output wire [AXI_DATA_W-1:0] axi_rdata;
  output wire [AXI_RESP_W-1:0] axi_rresp;
  output wire axi_rlast;
  output wire axi_ruser;
  output wire axi_rvalid;
  input wire axi_rready;

  // Atomic requests
  input wire amo_req_valid;
  output wire amo_req_ready;
  input wire [TAG_W-1:0] amo_req_tag;
  input wire [OP_W-1:0] amo_req_op;
  input wire [SIZE_W-1:0] amo_req_size;
  input wire [ADDR_W-1:0] amo_req_addr;
  input wire [OPND_W-1:0] amo_req_operand0;
  input wire [OPND_W-1:0] amo_req_operand1;
  input wire [OPND_W-1:0] amo_req_operand2;
  input wire [OPND_W-1:0] amo_req_operand3;
  input wire [SRC_W-1:0] amo_req_src;
  output wire [REQUESTERS-1:0] amo_req_admit;

  // Atomic responses
  output wire amo_rsp_valid;
  input wire amo_rsp_ready;
  output wire [TAG_W-1:0] amo_rsp_tag;
  output wire [OPND_W-1:0] amo_rsp_data;
  output wire [STATUS_W-1:0] amo_rsp_status;

  // Scheduler, subchannel 0
  output wire sch0_rd_cmd_valid;
  output wire [SUB_LINE_W-1:0] sch0_rd_cmd_addr;
  output wire [SCH_ID_W-1:0] sch0_rd_cmd_id;
  input wire sch0_rd_credit;
  output wire sch0_wr_cmd_valid;
  output wire [SUB_LINE_W-1:0] sch0_wr_cmd_addr;
  output wire [SCH_ID_W-1:0] sch0_wr_cmd_id;
  output wire [CW_W-1:0] sch0_wr_cmd_data;
  input wire sch0_wr_credit;
  input wire sch0_rd_data_valid;
  input wire [SCH_ID_W-1:0] sch0_rd_data_id;
  input wire [CW_W-1:0] sch0_rd_data;
  input wire sch0_wr_done_valid;
  input wire [SCH_ID_W-1:0] sch0_wr_done_id;

  // Scheduler, subchannel 1
  output wire sch1_rd_cmd_valid;
  output wire [SUB_LINE_W-1:0] sch1_rd_cmd_addr;
  output wire [SCH_ID_W-1:0] sch1_rd_cmd_id;
  input wire sch1_rd_credit;
  output wire sch1_wr_cmd_valid;
  output wire [SUB_LINE_W-1:0] sch1_wr_cmd_addr;
  output wire [SCH_ID_W-1:0] sch1_wr_cmd_id;
  output wire [CW_W-1:0] sch1_wr_cmd_data;
  input wire sch1_wr_credit;
  input wire sch1_rd_data_valid;
  input wire [SCH_ID_W-1:0] sch1_rd_data_id;
  input wire [CW_W-1:0] sch1_rd_data;
  input wire sch1_wr_done_valid;
  input wire [SCH_ID_W-1:0] sch1_wr_done_id;

  // APB4 registers
  input wire apb_psel;
  input wire apb_penable;
  input wire apb_pwrite;
  input wire [APB_ADDR_W-1:0] apb_paddr;
  input wire [APB_DATA_W-1:0] apb_pwdata;
  input wire [APB_STRB_W-1:0] apb_pstrb;
  input wire [APB_PROT_W-1:0] apb_pprot;
  output wire apb_pready;
  output wire [APB_DATA_W-1:0] apb_prdata;
  output wire apb_pslverr;

  // Interrupt
  output wire irq;

  // ==========================================================================
  // Configuration registers
  // ==========================================================================

  wire                              cfg_strict;
  wire                              cfg_ue_error;
  wire                              cfg_demand_scrub;
  wire                              cfg_ecc_x8;
  wire [            WB_DELAY_W-1:0] cfg_wb_delay;
  wire                              cfg_mark0_valid;
  wire [                 DEV_W-1:0] cfg_mark0_device;
  wire                              cfg_mark1_valid;
  wire [                 DEV_W-1:0] cfg_mark1_device;
  wire                              cfg_retain_enable;
  wire [          RETAIN_OPS_W-1:0] cfg_retain_min_ops;
  wire [           SUBCHANNELS-1:0] ret_lookup;
  wire [           SUBCHANNELS-1:0] ret_hit;

  // Admission limits
  wire                              cfg_admit_enable;
  wire [               YIELD_W-1:0] cfg_yield_ops;
  wire [   CLASSES*ADMIT_CNT_W-1:0] cfg_limit_req;
  wire [   CLASSES*ADMIT_CNT_W-1:0] cfg_limit_class;
  wire [   CLASSES*LINES_LIM_W-1:0] cfg_limit_lines;
  wire [    REQUESTERS*CLASS_W-1:0] cfg_class;
  wire [               CLASSES-1:0] admit_held_clear;
  wire [                 SRC_W-1:0] admit_query_src;
  wire [   CLASSES*ADMIT_CNT_W-1:0] admit_class_count;
  wire [        CLASSES*HELD_W-1:0] admit_held_count;
  wire [           ADMIT_CNT_W-1:0] admit_query_count;
  wire [               CLASS_W-1:0] admit_query_class;

  // Patrol scrub and error log links
  wire                              cfg_patrol_enable;
  wire [          PATROL_IVL_W-1:0] cfg_patrol_interval;
  wire [             CH_LINE_W-1:0] cfg_patrol_base;
  wire [             CH_LINE_W-1:0] cfg_patrol_limit;
  wire                              cmd_patrol_restart;
  wire                              cmd_passes_clear;
  wire [             CH_LINE_W-1:0] scr_pos;
  wire [              PASSES_W-1:0] scr_passes;
  wire [            CE_COUNT_W-1:0] cfg_ce_threshold;
  wire [                 IRQ_W-1:0] cfg_irq_enable;
  wire [                 IRQ_W-1:0] cmd_irq_clear;
  wire [           CE_COUNTERS-1:0] cmd_ce_clear;
  wire [           SUBCHANNELS-1:0] cmd_ue_clear;
  wire                              cmd_log_pop;
  wire                              cmd_overflow_clear;
  wire [                 IRQ_W-1:0] log_irq_status;
  wire [CE_COUNTERS*CE_COUNT_W-1:0] log_ce_count;
  wire [SUBCHANNELS*CE_COUNT_W-1:0] log_ue_count;
  wire [    LOG_STATUS_COUNT_W-1:0] log_count;
  wire [            CE_COUNT_W-1:0] log_overflow;
  wire                              log_head_valid;
  wire [             CH_LINE_W-1:0] log_head_line;
  wire [                 DEV_W-1:0] log_head_device;
  wire                              log_head_ue;
  wire                              log_head_patrol;
  wire                              log_head_x8;

  snd_regs u_regs (
      .clk                (clk),
      .rst_n              (rst_n),
      .apb_psel           (apb_psel),
      .apb_penable        (apb_penable),
      .apb_pwrite         (apb_pwrite),
      .apb_paddr          (apb_paddr),
      .apb_pwdata         (apb_pwdata),
      .apb_pstrb          (apb_pstrb),
      .apb_pready         (apb_pready),
      .apb_prdata         (apb_prdata),
      .apb_pslverr        (apb_pslverr),
      .cfg_strict         (cfg_strict),
      .cfg_ue_error       (cfg_ue_error),
      .cfg_demand_scrub   (cfg_demand_scrub),
      .cfg_ecc_x8         (cfg_ecc_x8),
      .cfg_wb_delay       (cfg_wb_delay),
      .cfg_mark0_valid    (cfg_mark0_valid),
      .cfg_mark0_device   (cfg_mark0_device),
      .cfg_mark1_valid    (cfg_mark1_valid),
      .cfg_mark1_device   (cfg_mark1_device),
      .cfg_retain_enable  (cfg_retain_enable),
      .cfg_retain_min_ops (cfg_retain_min_ops),
      .ret_lookup         (ret_lookup),
      .ret_hit            (ret_hit),
      .cfg_admit_enable   (cfg_admit_enable),
      .cfg_yield_ops      (cfg_yield_ops),
      .cfg_limit_req      (cfg_limit_req),
      .cfg_limit_class    (cfg_limit_class),
      .cfg_limit_lines    (cfg_limit_lines),
      .cfg_class          (cfg_class),
      .admit_held_clear   (admit_held_clear),
      .admit_query_src    (admit_query_src),
      .admit_class_count  (admit_class_count),
      .admit_held_count   (admit_held_count),
      .admit_query_count  (admit_query_count),
      .admit_query_class  (admit_query_class),
      .cfg_patrol_enable  (cfg_patrol_enable),
      .cfg_patrol_interval(cfg_patrol_interval),
      .cfg_patrol_base    (cfg_patrol_base),
      .cfg_patrol_limit   (cfg_patrol_limit),
      .cmd_patrol_restart (cmd_patrol_restart),
      .cmd_passes_clear   (cmd_passes_clear),
      .scr_pos            (scr_pos),
      .scr_passes         (scr_passes),
      .cfg_ce_threshold   (cfg_ce_threshold),
      .cfg_irq_enable     (cfg_irq_enable),
      .cmd_irq_clear      (cmd_irq_clear),
      .cmd_ce_clear       (cmd_ce_clear),
      .cmd_ue_clear       (cmd_ue_clear),
      .cmd_log_pop        (cmd_log_pop),
      .cmd_overflow_clear (cmd_overflow_clear),
      .log_irq_status     (log_irq_status),
      .log_ce_count       (log_ce_count),
      .log_ue_count       (log_ue_count),
      .log_count          (log_count),
      .log_overflow       (log_overflow),
      .log_head_valid     (log_head_valid),
      .log_head_line      (log_head_line),
      .log_head_device    (log_head_device),
      .log_head_ue        (log_head_ue),
      .log_head_patrol    (log_head_patrol),
      .log_head_x8        (log_head_x8)
  );

  // Pipeline 0 links
  wire                  amo0_valid;
  wire                  amo0_ready;
  wire [SUB_LINE_W-1:0] amo0_line;
  wire [  OFFSET_W-1:0] amo0_offset;
  wire [      OP_W-1:0] amo0_op;
  wire [    SIZE_W-1:0] amo0_size;
  wire [     TAG_W-1:0] amo0_tag;
  wire [    OPND_W-1:0] amo0_operand0;
  wire [    OPND_W-1:0] amo0_operand1;
  wire [    OPND_W-1:0] amo0_operand2;
  wire [    OPND_W-1:0] amo0_operand3;
  wire [     SRC_W-1:0] amo0_src;
  wire [   CLASS_W-1:0] amo0_class;
  wire [   CLASSES-1:0] amo0_pop;
  wire                  rd0_valid;
  wire                  rd0_ready;
  wire [SUB_LINE_W-1:0] rd0_line;
  wire [     ROB_W-1:0] rd0_rob;
  wire                  wr0_valid;
  wire                  wr0_ready;
  wire [SUB_LINE_W-1:0] wr0_line;
  wire [    LINE_W-1:0] wr0_data;
  wire [    STRB_W-1:0] wr0_strb;
  wire                  wr0_accept;
  wire                  scrub0_valid;
  wire                  scrub0_ready;
  wire [SUB_LINE_W-1:0] scrub0_line;
  wire                  rob0_wr_valid;
  wire [     ROB_W-1:0] rob0_wr_slot;
  wire [    LINE_W-1:0] rob0_wr_data;
  wire                  rob0_wr_poison;
  wire                  rob0_wr_error;
  wire                  rob0_wr_keep;
  wire                  rob0_back_valid;
  wire [     ROB_W-1:0] rob0_back_slot;
  wire [    LINE_W-1:0] rob0_back_data;
  wire                  rsp0_valid;
  wire                  rsp0_ready;
  wire [     TAG_W-1:0] rsp0_tag;
  wire [    OPND_W-1:0] rsp0_data;
  wire [  STATUS_W-1:0] rsp0_status;
  wire [     SRC_W-1:0] rsp0_src;
  wire [   CLASS_W-1:0] rsp0_class;
  wire                  err0_valid;
  wire [SUB_LINE_W-1:0] err0_line;
  wire [     DEC_W-1:0] err0_status;
  wire [     DEV_W-1:0] err0_device;
  wire                  err0_patrol;
  wire                  err0_x8;

  // Pipeline 1 links
  wire                  amo1_valid;
  wire                  amo1_ready;
  wire [SUB_LINE_W-1:0] amo1_line;
  wire [  OFFSET_W-1:0] amo1_offset;
  wire [      OP_W-1:0] amo1_op;
  wire [    SIZE_W-1:0] amo1_size;
  wire [     TAG_W-1:0] amo1_tag;
  wire [    OPND_W-1:0] amo1_operand0;
  wire [    OPND_W-1:0] amo1_operand1;
  wire [    OPND_W-1:0] amo1_operand2;
  wire [    OPND_W-1:0] amo1_operand3;
  wire [     SRC_W-1:0] amo1_src;
  wire [   CLASS_W-1:0] amo1_class;
  wire [   CLASSES-1:0] amo1_pop;
  wire                  rd1_valid;
  wire                  rd1_ready;
  wire [SUB_LINE_W-1:0] rd1_line;
  wire [     ROB_W-1:0] rd1_rob;
  wire                  wr1_valid;
  wire                  wr1_ready;
  wire [SUB_LINE_W-1:0] wr1_line;
  wire [    LINE_W-1:0] wr1_data;
  wire [    STRB_W-1:0] wr1_strb;
  wire                  wr1_accept;
  wire                  scrub1_valid;
  wire                  scrub1_ready;
  wire [SUB_LINE_W-1:0] scrub1_line;
  wire                  rob1_wr_valid;
  wire [     ROB_W-1:0] rob1_wr_slot;
  wire [    LINE_W-1:0] rob1_wr_data;
  wire                  rob1_wr_poison;
  wire                  rob1_wr_error;
  wire                  rob1_wr_keep;
  wire                  rob1_back_valid;
  wire [     ROB_W-1:0] rob1_back_slot;
  wire [    LINE_W-1:0] rob1_back_data;
  wire                  rsp1_valid;
  wire                  rsp1_ready;
  wire [     TAG_W-1:0] rsp1_tag;
  wire [    OPND_W-1:0] rsp1_data;
  wire [  STATUS_W-1:0] rsp1_status;
  wire [     SRC_W-1:0] rsp1_src;
  wire [   CLASS_W-1:0] rsp1_class;
  wire                  err1_valid;
  wire [SUB_LINE_W-1:0] err1_line;
  wire [     DEC_W-1:0] err1_status;
  wire [     DEV_W-1:0] err1_device;
  wire                  err1_patrol;
  wire                  err1_x8;

  wire                  decerr_valid;
  wire                  decerr_ready;
  wire [     TAG_W-1:0] decerr_tag;
  wire [     SRC_W-1:0] decerr_src;
  wire [   CLASS_W-1:0] decerr_class;
  wire                  decerr_counted;

  // Port links of the admission unit
  wire [     SRC_W-1:0] look_src;
  wire                  look_admit;
  wire [   CLASS_W-1:0] look_class;
  wire                  look_fenced;
  wire                  hold_valid;
  wire [     SRC_W-1:0] hold_src;
  wire                  hold_admit;
  wire [   CLASS_W-1:0] hold_class;
  wire                  hold_fenced;
  wire                  adm_valid;
  wire [     SRC_W-1:0] adm_src;
  wire [   CLASS_W-1:0] adm_class;
  wire                  adm_counted;
  wire                  adm_legal;
  wire                  adm_pipe;
  wire                  done_valid;
  wire [     SRC_W-1:0] done_src;
  wire [   CLASS_W-1:0] done_class;

  // ==========================================================================
  // AXI front end
  // ==========================================================================

  snd_axi_front u_axi_front (
      .clk            (clk),
      .rst_n          (rst_n),
      .axi_awid       (axi_awid),
      .axi_awaddr     (axi_awaddr),
      .axi_awlen      (axi_awlen),
      .axi_awsize     (axi_awsize),
      .axi_awburst    (axi_awburst),
      .axi_awlock     (axi_awlock),
      .axi_awvalid    (axi_awvalid),
      .axi_awready    (axi_awready),
      .axi_wdata      (axi_wdata),
      .axi_wstrb      (axi_wstrb),
      .axi_wlast      (axi_wlast),
      .axi_wvalid     (axi_wvalid),
      .axi_wready     (axi_wready),
      .axi_bid        (axi_bid),
      .axi_bresp      (axi_bresp),
      .axi_bvalid     (axi_bvalid),
      .axi_bready     (axi_bready),
      .axi_arid       (axi_arid),
      .axi_araddr     (axi_araddr),
      .axi_arlen      (axi_arlen),
      .axi_arsize     (axi_arsize),
      .axi_arburst    (axi_arburst),
      .axi_arlock     (axi_arlock),
      .axi_arvalid    (axi_arvalid),
      .axi_arready    (axi_arready),
      .axi_rid        (axi_rid),
      .axi_rdata      (axi_rdata),
      .axi_rresp      (axi_rresp),
      .axi_rlast      (axi_rlast),
      .axi_ruser      (axi_ruser),
      .axi_rvalid     (axi_rvalid),
      .axi_rready     (axi_rready),
      .rd0_valid      (rd0_valid),
      .rd0_ready      (rd0_ready),
      .rd0_line       (rd0_line),
      .rd0_rob        (rd0_rob),
      .rd1_valid      (rd1_valid),
      .rd1_ready      (rd1_ready),
      .rd1_line       (rd1_line),
      .rd1_rob        (rd1_rob),
      .wr0_valid      (wr0_valid),
      .wr0_ready      (wr0_ready),
      .wr0_line       (wr0_line),
      .wr0_data       (wr0_data),
      .wr0_strb       (wr0_strb),
      .wr0_accept     (wr0_accept),
      .wr1_valid      (wr1_valid),
      .wr1_ready      (wr1_ready),
      .wr1_line       (wr1_line),
      .wr1_data       (wr1_data),
      .wr1_strb       (wr1_strb),
      .wr1_accept     (wr1_accept),
      .rob0_wr_valid  (rob0_wr_valid),
      .rob0_wr_slot   (rob0_wr_slot),
      .rob0_wr_data   (rob0_wr_data),
      .rob0_wr_poison (rob0_wr_poison),
      .rob0_wr_error  (rob0_wr_error),
      .rob0_wr_keep   (rob0_wr_keep),
      .rob0_back_valid(rob0_back_valid),
      .rob0_back_slot (rob0_back_slot),
      .rob0_back_data (rob0_back_data),
      .rob1_wr_valid  (rob1_wr_valid),
      .rob1_wr_slot   (rob1_wr_slot),
      .rob1_wr_data   (rob1_wr_data),
      .rob1_wr_poison (rob1_wr_poison),
      .rob1_wr_error  (rob1_wr_error),
      .rob1_wr_keep   (rob1_wr_keep),
      .rob1_back_valid(rob1_back_valid),
      .rob1_back_slot (rob1_back_slot),
      .rob1_back_data (rob1_back_data)
  );

  // ==========================================================================
  // Atomic request port
  // ==========================================================================

  snd_amo_port u_amo_port (
      .clk             (clk),
      .rst_n           (rst_n),
      .amo_req_valid   (amo_req_valid),
      .amo_req_ready   (amo_req_ready),
      .amo_req_tag     (amo_req_tag),
      .amo_req_op      (amo_req_op),
      .amo_req_size    (amo_req_size),
      .amo_req_addr    (amo_req_addr),
      .amo_req_operand0(amo_req_operand0),
      .amo_req_operand1(amo_req_operand1),
      .amo_req_operand2(amo_req_operand2),
      .amo_req_operand3(amo_req_operand3),
      .amo_req_src     (amo_req_src),
      .look_src        (look_src),
      .look_admit      (look_admit),
      .look_class      (look_class),
      .look_fenced     (look_fenced),
      .hold_valid      (hold_valid),
      .hold_src        (hold_src),
      .hold_admit      (hold_admit),
      .hold_class      (hold_class),
      .hold_fenced     (hold_fenced),
      .adm_valid       (adm_valid),
      .adm_src         (adm_src),
      .adm_class       (adm_class),
      .adm_counted     (adm_counted),
      .adm_legal       (adm_legal),
      .adm_pipe        (adm_pipe),
      .adm_held        (),
      .amo0_valid      (amo0_valid),
      .amo0_ready      (amo0_ready),
      .amo0_line       (amo0_line),
      .amo0_offset     (amo0_offset),
      .amo0_op         (amo0_op),
      .amo0_size       (amo0_size),
      .amo0_tag        (amo0_tag),
      .amo0_operand0   (amo0_operand0),
      .amo0_operand1   (amo0_operand1),
      .amo0_operand2   (amo0_operand2),
      .amo0_operand3   (amo0_operand3),
      .amo0_src        (amo0_src),
      .amo0_class      (amo0_class),
      .amo1_valid      (amo1_valid),
      .amo1_ready      (amo1_ready),
      .amo1_line       (amo1_line),
      .amo1_offset     (amo1_offset),
      .amo1_op         (amo1_op),
      .amo1_size       (amo1_size),
      .amo1_tag        (amo1_tag),
      .amo1_operand0   (amo1_operand0),
      .amo1_operand1   (amo1_operand1),
      .amo1_operand2   (amo1_operand2),
      .amo1_operand3   (amo1_operand3),
      .amo1_src        (amo1_src),
      .amo1_class      (amo1_class),
      .decerr_valid    (decerr_valid),
      .decerr_ready    (decerr_ready),
      .decerr_tag      (decerr_tag),
      .decerr_src      (decerr_src),
      .decerr_class    (decerr_class),
      .decerr_counted  (decerr_counted)
  );

  // ==========================================================================
  // Admission
  // ==========================================================================

  snd_admit u_admit (
      .clk            (clk),
      .rst_n          (rst_n),
      .cfg_enable     (cfg_admit_enable),
      .cfg_limit_req  (cfg_limit_req),
      .cfg_limit_class(cfg_limit_class),
      .cfg_class      (cfg_class),
      .look_src       (look_src),
      .look_admit     (look_admit),
      .look_class     (look_class),
      .look_fenced    (look_fenced),
      .hold_valid     (hold_valid),
      .hold_src       (hold_src),
      .hold_admit     (hold_admit),
      .hold_class     (hold_class),
      .hold_fenced    (hold_fenced),
      .adm_valid      (adm_valid),
      .adm_src        (adm_src),
      .adm_class      (adm_class),
      .adm_counted    (adm_counted),
      .adm_legal      (adm_legal),
      .adm_pipe       (adm_pipe),
      .pop0           (amo0_pop),
      .pop1           (amo1_pop),
      .done_valid     (done_valid),
      .done_src       (done_src),
      .done_class     (done_class),
      .admit          (amo_req_admit),
      .room           (),
      .class_count    (admit_class_count),
      .held_count     (admit_held_count),
      .held_clear     (admit_held_clear),
      .query_src      (admit_query_src),
      .query_count    (admit_query_count),
      .query_class    (admit_query_class)
  );

  // ==========================================================================
  // Line pipelines, one per subchannel
  // ==========================================================================

  snd_pipe #(
      .SUB(0)
  ) u_pipe0 (
      .clk               (clk),
      .rst_n             (rst_n),
      .cfg_strict        (cfg_strict),
      .cfg_ue_error      (cfg_ue_error),
      .cfg_demand_scrub  (cfg_demand_scrub),
      .cfg_ecc_x8        (cfg_ecc_x8),
      .cfg_wb_delay      (cfg_wb_delay),
      .cfg_mark_valid    (cfg_mark0_valid),
      .cfg_mark_device   (cfg_mark0_device),
      .cfg_retain_enable (cfg_retain_enable),
      .cfg_retain_min_ops(cfg_retain_min_ops),
      .amo_valid         (amo0_valid),
      .amo_ready         (amo0_ready),
      .amo_line          (amo0_line),
      .amo_offset        (amo0_offset),
      .amo_op            (amo0_op),
      .amo_size          (amo0_size),
      .amo_tag           (amo0_tag),
      .amo_operand0      (amo0_operand0),
      .amo_operand1      (amo0_operand1),
      .amo_operand2      (amo0_operand2),
      .amo_operand3      (amo0_operand3),
      .amo_src           (amo0_src),
      .amo_class         (amo0_class),
      .amo_pop           (amo0_pop),
      .cfg_admit_enable  (cfg_admit_enable),
      .cfg_limit_lines   (cfg_limit_lines),
      .cfg_yield_ops     (cfg_yield_ops),
      .rd_valid          (rd0_valid),
      .rd_ready          (rd0_ready),
      .rd_line           (rd0_line),
      .rd_rob            (rd0_rob),
      .wr_valid          (wr0_valid),
      .wr_ready          (wr0_ready),
      .wr_line           (wr0_line),
      .wr_data           (wr0_data),
      .wr_strb           (wr0_strb),
      .wr_accept         (wr0_accept),
      .scrub_valid       (scrub0_valid),
      .scrub_ready       (scrub0_ready),
      .scrub_line        (scrub0_line),
      .rob_wr_valid      (rob0_wr_valid),
      .rob_wr_slot       (rob0_wr_slot),
      .rob_wr_data       (rob0_wr_data),
      .rob_wr_poison     (rob0_wr_poison),
      .rob_wr_error      (rob0_wr_error),
      .rob_wr_keep       (rob0_wr_keep),
      .rob_back_valid    (rob0_back_valid),
      .rob_back_slot     (rob0_back_slot),
      .rob_back_data     (rob0_back_data),
      .rsp_valid         (rsp0_valid),
      .rsp_ready         (rsp0_ready),
      .rsp_tag           (rsp0_tag),
      .rsp_data          (rsp0_data),
      .rsp_status        (rsp0_status),
      .rsp_src           (rsp0_src),
      .rsp_class         (rsp0_class),
      .err_valid         (err0_valid),
      .err_line          (err0_line),
      .err_status        (err0_status),
      .err_device        (err0_device),
      .err_patrol        (err0_patrol),
      .err_x8            (err0_x8),
      .acc_valid         (),
      .acc_kind          (),
      .acc_line          (),
      .acc_offset        (),
      .acc_op            (),
      .acc_size          (),
      .acc_ref           (),
      .acc_operand0      (),
      .acc_operand1      (),
      .acc_operand2      (),
      .acc_operand3      (),
      .acc_wdata         (),
      .acc_wstrb         (),
      .acc_src           (),
      .acc_class         (),
      .ret_lookup_valid  (ret_lookup[0]),
      .ret_hit_valid     (ret_hit[0]),
      .ret_line          (),
      .ret_id            (),
      .ret_repair_valid  (),
      .sch_rd_cmd_valid  (sch0_rd_cmd_valid),
      .sch_rd_cmd_addr   (sch0_rd_cmd_addr),
      .sch_rd_cmd_id     (sch0_rd_cmd_id),
      .sch_rd_credit     (sch0_rd_credit),
      .sch_wr_cmd_valid  (sch0_wr_cmd_valid),
      .sch_wr_cmd_addr   (sch0_wr_cmd_addr),
      .sch_wr_cmd_id     (sch0_wr_cmd_id),
      .sch_wr_cmd_data   (sch0_wr_cmd_data),
      .sch_wr_credit     (sch0_wr_credit),
      .sch_rd_data_valid (sch0_rd_data_valid),
      .sch_rd_data_id    (sch0_rd_data_id),
      .sch_rd_data       (sch0_rd_data),
      .sch_wr_done_valid (sch0_wr_done_valid),
      .sch_wr_done_id    (sch0_wr_done_id)
  );

  snd_pipe #(
      .SUB(1)
  ) u_pipe1 (
      .clk               (clk),
      .rst_n             (rst_n),
      .cfg_strict        (cfg_strict),
      .cfg_ue_error      (cfg_ue_error),
      .cfg_demand_scrub  (cfg_demand_scrub),
      .cfg_ecc_x8        (cfg_ecc_x8),
      .cfg_wb_delay      (cfg_wb_delay),
      .cfg_mark_valid    (cfg_mark1_valid),
      .cfg_mark_device   (cfg_mark1_device),
      .cfg_retain_enable (cfg_retain_enable),
      .cfg_retain_min_ops(cfg_retain_min_ops),
      .amo_valid         (amo1_valid),
      .amo_ready         (amo1_ready),
      .amo_line          (amo1_line),
      .amo_offset        (amo1_offset),
      .amo_op            (amo1_op),
      .amo_size          (amo1_size),
      .amo_tag           (amo1_tag),
      .amo_operand0      (amo1_operand0),
      .amo_operand1      (amo1_operand1),
      .amo_operand2      (amo1_operand2),
      .amo_operand3      (amo1_operand3),
      .amo_src           (amo1_src),
      .amo_class         (amo1_class),
      .amo_pop           (amo1_pop),
      .cfg_admit_enable  (cfg_admit_enable),
      .cfg_limit_lines   (cfg_limit_lines),
      .cfg_yield_ops     (cfg_yield_ops),
      .rd_valid          (rd1_valid),
      .rd_ready          (rd1_ready),
      .rd_line           (rd1_line),
      .rd_rob            (rd1_rob),
      .wr_valid          (wr1_valid),
      .wr_ready          (wr1_ready),
      .wr_line           (wr1_line),
      .wr_data           (wr1_data),
      .wr_strb           (wr1_strb),
      .wr_accept         (wr1_accept),
      .scrub_valid       (scrub1_valid),
      .scrub_ready       (scrub1_ready),
      .scrub_line        (scrub1_line),
      .rob_wr_valid      (rob1_wr_valid),
      .rob_wr_slot       (rob1_wr_slot),
      .rob_wr_data       (rob1_wr_data),
      .rob_wr_poison     (rob1_wr_poison),
      .rob_wr_error      (rob1_wr_error),
      .rob_wr_keep       (rob1_wr_keep),
      .rob_back_valid    (rob1_back_valid),
      .rob_back_slot     (rob1_back_slot),
      .rob_back_data     (rob1_back_data),
      .rsp_valid         (rsp1_valid),
      .rsp_ready         (rsp1_ready),
      .rsp_tag           (rsp1_tag),
      .rsp_data          (rsp1_data),
      .rsp_status        (rsp1_status),
      .rsp_src           (rsp1_src),
      .rsp_class         (rsp1_class),
      .err_valid         (err1_valid),
      .err_line          (err1_line),
      .err_status        (err1_status),
      .err_device        (err1_device),
      .err_patrol        (err1_patrol),
      .err_x8            (err1_x8),
      .acc_valid         (),
      .acc_kind          (),
      .acc_line          (),
      .acc_offset        (),
      .acc_op            (),
      .acc_size          (),
      .acc_ref           (),
      .acc_operand0      (),
      .acc_operand1      (),
      .acc_operand2      (),
      .acc_operand3      (),
      .acc_wdata         (),
      .acc_wstrb         (),
      .acc_src           (),
      .acc_class         (),
      .ret_lookup_valid  (ret_lookup[1]),
      .ret_hit_valid     (ret_hit[1]),
      .ret_line          (),
      .ret_id            (),
      .ret_repair_valid  (),
      .sch_rd_cmd_valid  (sch1_rd_cmd_valid),
      .sch_rd_cmd_addr   (sch1_rd_cmd_addr),
      .sch_rd_cmd_id     (sch1_rd_cmd_id),
      .sch_rd_credit     (sch1_rd_credit),
      .sch_wr_cmd_valid  (sch1_wr_cmd_valid),
      .sch_wr_cmd_addr   (sch1_wr_cmd_addr),
      .sch_wr_cmd_id     (sch1_wr_cmd_id),
      .sch_wr_cmd_data   (sch1_wr_cmd_data),
      .sch_wr_credit     (sch1_wr_credit),
      .sch_rd_data_valid (sch1_rd_data_valid),
      .sch_rd_data_id    (sch1_rd_data_id),
      .sch_rd_data       (sch1_rd_data),
      .sch_wr_done_valid (sch1_wr_done_valid),
      .sch_wr_done_id    (sch1_wr_done_id)
  );

  // ==========================================================================
  // Patrol scrubber
  // ==========================================================================

  snd_scrubber u_scrubber (
      .clk                (clk),
      .rst_n              (rst_n),
      .cfg_patrol_enable  (cfg_patrol_enable),
      .cfg_patrol_interval(cfg_patrol_interval),
      .cfg_patrol_base    (cfg_patrol_base),
      .cfg_patrol_limit   (cfg_patrol_limit),
      .cmd_patrol_restart (cmd_patrol_restart),
      .cmd_passes_clear   (cmd_passes_clear),
      .scrub0_valid       (scrub0_valid),
      .scrub0_ready       (scrub0_ready),
      .scrub0_line        (scrub0_line),
      .scrub1_valid       (scrub1_valid),
      .scrub1_ready       (scrub1_ready),
      .scrub1_line        (scrub1_line),
      .scr_pos            (scr_pos),
      .scr_passes         (scr_passes)
  );

  // ==========================================================================
  // Error log and interrupt
  // ==========================================================================

  snd_error_log u_error_log (
      .clk               (clk),
      .rst_n             (rst_n),
      .err0_valid        (err0_valid),
      .err0_line         (err0_line),
      .err0_status       (err0_status),
      .err0_device       (err0_device),
      .err0_patrol       (err0_patrol),
      .err0_x8           (err0_x8),
      .err1_valid        (err1_valid),
      .err1_line         (err1_line),
      .err1_status       (err1_status),
      .err1_device       (err1_device),
      .err1_patrol       (err1_patrol),
      .err1_x8           (err1_x8),
      .cfg_ecc_x8        (cfg_ecc_x8),
      .cfg_ce_threshold  (cfg_ce_threshold),
      .cfg_irq_enable    (cfg_irq_enable),
      .cmd_irq_clear     (cmd_irq_clear),
      .cmd_ce_clear      (cmd_ce_clear),
      .cmd_ue_clear      (cmd_ue_clear),
      .cmd_log_pop       (cmd_log_pop),
      .cmd_overflow_clear(cmd_overflow_clear),
      .log_irq_status    (log_irq_status),
      .log_ce_count      (log_ce_count),
      .log_ue_count      (log_ue_count),
      .log_count         (log_count),
      .log_overflow      (log_overflow),
      .log_head_valid    (log_head_valid),
      .log_head_line     (log_head_line),
      .log_head_device   (log_head_device),
      .log_head_ue       (log_head_ue),
      .log_head_patrol   (log_head_patrol),
      .log_head_x8       (log_head_x8),
      .irq               (irq)
  );

  // ==========================================================================
  // Atomic response return
  // ==========================================================================

  snd_resp_return u_resp_return (
      .clk            (clk),
      .rst_n          (rst_n),
      .rsp0_valid     (rsp0_valid),
      .rsp0_ready     (rsp0_ready),
      .rsp0_tag       (rsp0_tag),
      .rsp0_data      (rsp0_data),
      .rsp0_status    (rsp0_status),
      .pipe0_rsp_src  (rsp0_src),
      .pipe0_rsp_class(rsp0_class),
      .rsp1_valid     (rsp1_valid),
      .rsp1_ready     (rsp1_ready),
      .rsp1_tag       (rsp1_tag),
      .rsp1_data      (rsp1_data),
      .rsp1_status    (rsp1_status),
      .pipe1_rsp_src  (rsp1_src),
      .pipe1_rsp_class(rsp1_class),
      .decerr_valid   (decerr_valid),
      .decerr_ready   (decerr_ready),
      .decerr_tag     (decerr_tag),
      .decerr_src     (decerr_src),
      .decerr_class   (decerr_class),
      .decerr_counted (decerr_counted),
      .amo_rsp_valid  (amo_rsp_valid),
      .amo_rsp_ready  (amo_rsp_ready),
      .amo_rsp_tag    (amo_rsp_tag),
      .amo_rsp_data   (amo_rsp_data),
      .amo_rsp_status (amo_rsp_status),
      .done_valid     (done_valid),
      .done_src       (done_src),
      .done_class     (done_class)
  );

endmodule
