// ============================================================================
// snd_pipe.v : one subchannel line pipeline
// ============================================================================

module snd_pipe #(
    // The subchannel number only names the instance
    // verilator lint_off UNUSEDPARAM
    parameter SUB = 0
    // verilator lint_on UNUSEDPARAM
) (
    clk,
    rst_n,
    cfg_strict,
    cfg_ue_error,
    cfg_demand_scrub,
    cfg_ecc_x8,
    cfg_wb_delay,
    cfg_mark_valid,
    cfg_mark_device,
    cfg_retain_enable,
    cfg_retain_min_ops,
    cfg_yield_ops,
    cfg_admit_enable,
    cfg_limit_lines,
    amo_valid,
    amo_ready,
    amo_line,
    amo_offset,
    amo_op,
    amo_size,
    amo_tag,
    amo_operand0,
    amo_operand1,
    amo_operand2,
    amo_operand3,
    amo_src,
    amo_class,
    amo_pop,
    rd_valid,
    rd_ready,
    rd_line,
    rd_rob,
    wr_valid,
    wr_ready,
    wr_line,
    wr_data,
    wr_strb,
    wr_accept,
    scrub_valid,
    scrub_ready,
    scrub_line,
    rob_wr_valid,
    rob_wr_slot,
    rob_wr_data,
    rob_wr_poison,
    rob_wr_error,
    rob_wr_keep,
    rob_back_valid,
    rob_back_slot,
    rob_back_data,
    rsp_valid,
    rsp_ready,
    rsp_tag,
    rsp_data,
    rsp_status,
    rsp_src,
    rsp_class,
    err_valid,
    err_line,
    err_status,
    err_device,
    err_patrol,
    err_x8,
    acc_valid,
    acc_kind,
    acc_line,
    acc_offset,
    acc_op,
    acc_size,
    acc_ref,
    acc_operand0,
    acc_operand1,
    acc_operand2,
    acc_operand3,
    acc_wdata,
    acc_wstrb,
    acc_src,
    acc_class,
    ret_lookup_valid,
    ret_hit_valid,
    ret_line,
    ret_id,
    ret_repair_valid,
    sch_rd_cmd_valid,
    sch_rd_cmd_addr,
    sch_rd_cmd_id,
    sch_rd_credit,
    sch_wr_cmd_valid,
    sch_wr_cmd_addr,
    sch_wr_cmd_id,
    sch_wr_cmd_data,
    sch_wr_credit,
    sch_rd_data_valid,
    sch_rd_data_id,
    sch_rd_data,
    sch_wr_done_valid,
    sch_wr_done_id
);

  `include "snd_params.vh"
  `include "snd_ops.vh"
  `include "snd_ecc.vh"
  `include "snd_pipe.vh"

  input wire clk;
  input wire rst_n;

  // Configuration
  input wire cfg_strict;
  input wire cfg_ue_error;
  input wire cfg_demand_scrub;
  input wire cfg_ecc_x8;
  input wire [WB_DELAY_W-1:0] cfg_wb_delay;
  input wire cfg_mark_valid;
  input wire [DEV_W-1:0] cfg_mark_device;
  input wire cfg_retain_enable;
  input wire [RETAIN_OPS_W-1:0] cfg_retain_min_ops;
  input wire [YIELD_W-1:0] cfg_yield_ops;
  input wire cfg_admit_enable;
  input wire [CLASSES*LINES_LIM_W-1:0] cfg_limit_lines;

  // Atomic intake, one FIFO per class
  input wire amo_valid;
  output wire amo_ready;
  input wire [SUB_LINE_W-1:0] amo_line;
  input wire [OFFSET_W-1:0] amo_offset;
  input wire [OP_W-1:0] amo_op;
  input wire [SIZE_W-1:0] amo_size;
  input wire [TAG_W-1:0] amo_tag;
  input wire [OPND_W-1:0] amo_operand0;
  input wire [OPND_W-1:0] amo_operand1;
  input wire [OPND_W-1:0] amo_operand2;
  input wire [OPND_W-1:0] amo_operand3;
  input wire [SRC_W-1:0] amo_src;
  input wire [CLASS_W-1:0] amo_class;
  output wire [CLASSES-1:0] amo_pop;

  // AXI read beats
  input wire rd_valid;
  output wire rd_ready;
  input wire [SUB_LINE_W-1:0] rd_line;
  input wire [ROB_W-1:0] rd_rob;

  // AXI write beats
  input wire wr_valid;
  output wire wr_ready;
  input wire [SUB_LINE_W-1:0] wr_line;
  input wire [LINE_W-1:0] wr_data;
  input wire [STRB_W-1:0] wr_strb;
  output wire wr_accept;

  // Patrol scrub
  input wire scrub_valid;
  output wire scrub_ready;
  input wire [SUB_LINE_W-1:0] scrub_line;

  // Read lines to the reorder buffer
  output wire rob_wr_valid;
  output wire [ROB_W-1:0] rob_wr_slot;
  output wire [LINE_W-1:0] rob_wr_data;
  output wire rob_wr_poison;
  output wire rob_wr_error;
  output wire rob_wr_keep;

  // Lines read back from kept reorder slots, the data two cycles later
  output wire rob_back_valid;
  output wire [ROB_W-1:0] rob_back_slot;
  input wire [LINE_W-1:0] rob_back_data;

  // Atomic responses
  output wire rsp_valid;
  input wire rsp_ready;
  output wire [TAG_W-1:0] rsp_tag;
  output wire [OPND_W-1:0] rsp_data;
  output wire [STATUS_W-1:0] rsp_status;
  output wire [SRC_W-1:0] rsp_src;
  output wire [CLASS_W-1:0] rsp_class;

  // Error events
  output wire err_valid;
  output wire [SUB_LINE_W-1:0] err_line;
  output wire [DEC_W-1:0] err_status;
  output wire [DEV_W-1:0] err_device;
  output wire err_patrol;
  output wire err_x8;

  // Tracker accept interface, the engine arrival order
  output wire acc_valid;
  output wire [KIND_W-1:0] acc_kind;
  output wire [SUB_LINE_W-1:0] acc_line;
  output wire [OFFSET_W-1:0] acc_offset;
  output wire [OP_W-1:0] acc_op;
  output wire [SIZE_W-1:0] acc_size;
  output wire [TAG_W-1:0] acc_ref;
  output wire [OPND_W-1:0] acc_operand0;
  output wire [OPND_W-1:0] acc_operand1;
  output wire [OPND_W-1:0] acc_operand2;
  output wire [OPND_W-1:0] acc_operand3;
  output wire [LINE_W-1:0] acc_wdata;
  output wire [STRB_W-1:0] acc_wstrb;
  output wire [SRC_W-1:0] acc_src;
  output wire [CLASS_W-1:0] acc_class;

  // Reads looked up in the retained line cache
  output wire ret_lookup_valid;
  output wire ret_hit_valid;
  output wire [SUB_LINE_W-1:0] ret_line;
  output wire [ENTRY_W-1:0] ret_id;
  output wire ret_repair_valid;

  // Scheduler
  output wire sch_rd_cmd_valid;
  output wire [SUB_LINE_W-1:0] sch_rd_cmd_addr;
  output wire [SCH_ID_W-1:0] sch_rd_cmd_id;
  input wire sch_rd_credit;
  output wire sch_wr_cmd_valid;
  output wire [SUB_LINE_W-1:0] sch_wr_cmd_addr;
  output wire [SCH_ID_W-1:0] sch_wr_cmd_id;
  output wire [CW_W-1:0] sch_wr_cmd_data;
  input wire sch_wr_credit;
  input wire sch_rd_data_valid;
  input wire [SCH_ID_W-1:0] sch_rd_data_id;
  input wire [CW_W-1:0] sch_rd_data;
  input wire sch_wr_done_valid;
  input wire [SCH_ID_W-1:0] sch_wr_done_id;

  localparam AMO_REQ_W = SUB_LINE_W + OFFSET_W + OP_W + SIZE_W + TAG_W + 4 * OPND_W;
  localparam CLASS_REQ_W = AMO_REQ_W + SRC_W;

  // Encoder side data: write-pending slot, line, hot residency, retain
  // write, poisoned line
  localparam ENC_ID_LSB = 0;
  localparam ENC_LINE_LSB = ENC_ID_LSB + WP_W;
  localparam ENC_HOT = ENC_LINE_LSB + SUB_LINE_W;
  localparam ENC_RETAIN = ENC_HOT + 1;
  localparam ENC_POISON = ENC_RETAIN + 1;
  localparam ENC_META_W = ENC_POISON + 1;
  localparam [DEV_W-1:0] LAST_DEVICE = DEVICES - 1;

  // Tracker and pool state seen by the intakes
  wire pool_slot_valid;
  wire pool_slot_valid_next;
  wire store_valid;
  wire store_valid_next;
  wire trk_accept;
  wire trk_pre;
  wire trk_stall_entry;
  wire trk_stall_buf;
  wire trk_stall_lines;
  wire [CLASSES-1:0] trk_lines_room;
  wire trk_entry_free;
  wire trk_buf_free;
  wire trk_buf_free_next;
  wire trk_vec_stall;
  wire trk_vec_room_next;

  // Class intakes as the atomic source
  wire amo_offer;
  wire amo_room;
  wire amo_any_valid;
  wire amo_elig;
  wire amo_elig_next;
  wire amo_shown;
  wire amo_shown_next;
  wire [CLASS_REQ_W-1:0] amo_head;
  wire [CLASS_W-1:0] amo_head_class;

  // Presented request
  wire rq_valid;
  wire [KIND_W-1:0] rq_kind;
  wire [SUB_LINE_W-1:0] rq_line;
  wire [OFFSET_W-1:0] rq_offset;
  wire [OP_W-1:0] rq_op;
  wire [SIZE_W-1:0] rq_size;
  wire [TAG_W-1:0] rq_ref;
  wire [OPND_W-1:0] rq_operand0;
  wire [OPND_W-1:0] rq_operand1;
  wire [OPND_W-1:0] rq_operand2;
  wire [OPND_W-1:0] rq_operand3;
  wire [LINE_W-1:0] rq_wdata;
  wire [STRB_W-1:0] rq_wstrb;
  wire [SRC_W-1:0] rq_src;
  wire [CLASS_W-1:0] rq_class;
  wire rq_vec;

  // ==========================================================================
  // Class intakes
  // ==========================================================================

  wire [CLASS_REQ_W-1:0] in_amo_req = {
    amo_line, amo_offset, amo_op, amo_size, amo_tag, amo_operand0, amo_operand1, amo_operand2, amo_operand3, amo_src
  };

  snd_class_intake u_class_intake (
      .clk             (clk),
      .rst_n           (rst_n),
      .in_valid        (amo_offer),
      .in_class        (amo_class),
      .in_req          (in_amo_req),
      .in_room         (amo_room),
      .any_valid       (amo_any_valid),
      .elig            (amo_elig),
      .elig_next       (amo_elig_next),
      .shown           (amo_shown),
      .shown_next      (amo_shown_next),
      .accept          (trk_accept),
      .head            (amo_head),
      .head_class      (amo_head_class),
      .stall_entry     (trk_stall_entry),
      .stall_buf       (trk_stall_buf),
      .stall_lines     (trk_stall_lines),
      .vec_stall       (trk_vec_stall),
      .entry_free      (trk_entry_free),
      .buf_free        (trk_buf_free),
      .buf_free_next   (trk_buf_free_next),
      .vec_room_next   (trk_vec_room_next),
      .store_valid_next(store_valid_next),
      .lines_room      (trk_lines_room),
      .amo_pop         (amo_pop)
  );

  // ==========================================================================
  // Source arbitration
  // ==========================================================================

  snd_source_arb u_source_arb (
      .clk             (clk),
      .rst_n           (rst_n),
      .amo_valid       (amo_valid),
      .amo_ready       (amo_ready),
      .amo_offer       (amo_offer),
      .amo_any_valid   (amo_any_valid),
      .amo_room        (amo_room),
      .amo_elig        (amo_elig),
      .amo_elig_next   (amo_elig_next),
      .amo_shown       (amo_shown),
      .amo_shown_next  (amo_shown_next),
      .amo_head        (amo_head),
      .amo_head_class  (amo_head_class),
      .rd_valid        (rd_valid),
      .rd_ready        (rd_ready),
      .rd_line         (rd_line),
      .rd_rob          (rd_rob),
      .wr_valid        (wr_valid),
      .wr_ready        (wr_ready),
      .wr_line         (wr_line),
      .wr_data         (wr_data),
      .wr_strb         (wr_strb),
      .wr_accept       (wr_accept),
      .scrub_valid     (scrub_valid),
      .scrub_ready     (scrub_ready),
      .scrub_line      (scrub_line),
      .accept          (trk_accept),
      .stall_entry     (trk_stall_entry),
      .stall_buf       (trk_stall_buf),
      .entry_free      (trk_entry_free),
      .buf_free        (trk_buf_free),
      .buf_free_next   (trk_buf_free_next),
      .slot_valid      (pool_slot_valid),
      .slot_valid_next (pool_slot_valid_next),
      .store_valid     (store_valid),
      .store_valid_next(store_valid_next),
      .req_valid       (rq_valid),
      .req_kind        (rq_kind),
      .req_line        (rq_line),
      .req_offset      (rq_offset),
      .req_op          (rq_op),
      .req_size        (rq_size),
      .req_ref         (rq_ref),
      .req_operand0    (rq_operand0),
      .req_operand1    (rq_operand1),
      .req_operand2    (rq_operand2),
      .req_operand3    (rq_operand3),
      .req_wdata       (rq_wdata),
      .req_wstrb       (rq_wstrb),
      .req_src         (rq_src),
      .req_class       (rq_class),
      .req_vec         (rq_vec)
  );

  // Accept interface
  assign acc_valid    = trk_accept;
  assign acc_kind     = rq_kind;
  assign acc_line     = rq_line;
  assign acc_offset   = rq_offset;
  assign acc_op       = rq_op;
  assign acc_size     = rq_size;
  assign acc_ref      = rq_ref;
  assign acc_operand0 = rq_operand0;
  assign acc_operand1 = rq_operand1;
  assign acc_operand2 = rq_operand2;
  assign acc_operand3 = rq_operand3;
  assign acc_wdata    = rq_wdata;
  assign acc_wstrb    = rq_wstrb;
  assign acc_src      = rq_src;
  assign acc_class    = rq_class;

  // ==========================================================================
  // Units
  // ==========================================================================

  // Pool
  wire [SLOT_W-1:0] pool_slot;
  wire [STORE_W-1:0] store_idx;
  wire pool_enq;
  wire [TAG_W-1:0] pool_pre_ref;
  wire pool_link_valid;
  wire [SLOT_W-1:0] pool_link_slot;
  wire pool_store_take;
  wire [ENTRY_W-1:0] pool_mark_entry;
  wire pool_mark_open;
  wire pool_mark_cancel;
  wire pool_mark_close;
  wire seq_fetch_valid;
  wire [SLOT_W-1:0] seq_fetch_slot;
  wire [SLOT_W-1:0] pool_fetch_next;
  wire [PAY_W-1:0] pool_fetch_payload;
  wire seq_st_rd_valid;
  wire [STORE_W-1:0] seq_st_rd_idx;
  wire [LINE_W-1:0] pool_st_rd_data;
  wire [STRB_W-1:0] pool_st_rd_strb;
  wire pool_st_rd_cancel;
  wire seq_slot_free_valid;
  wire [SLOT_W-1:0] seq_slot_free;
  wire seq_store_free_valid;
  wire [STORE_W-1:0] seq_store_free;

  // Decoder and encoder
  wire sif_fill_valid;
  wire [SCH_ID_W-1:0] sif_fill_id;
  wire [ENTRY_W-1:0] sif_fill_entry;
  wire [CW_W-1:0] sif_fill_codeword;
  wire sif_srv_fill_valid;
  wire [SCH_ID_W-1:0] sif_srv_fill_id;
  wire sif_srv_fill_held;
  wire [ENTRY_W-1:0] sif_srv_fill_entry;
  wire sif_done_valid;
  wire [SCH_ID_W-1:0] sif_done_id;
  wire [WP_W-1:0] sif_done_slot;
  wire dec_valid;
  wire [LINE_W-1:0] dec_line;
  wire [DEC_W-1:0] dec_status;
  wire [DEV_W-1:0] dec_device;
  wire dec_marked;
  wire dec_x8;
  wire [ENTRY_W-1:0] dec_meta;
  wire trk_check_valid;
  wire [SUB_LINE_W-1:0] trk_check_line;
  wire trk_repair_valid;
  wire retain_held_valid;
  wire retain_held_poison;
  wire [LINE_W-1:0] retain_held_line;
  wire [LINE_W-1:0] fill_data;
  wire [CW_W-1:0] retain_rd_codeword;
  wire enc_out_valid;
  wire [CW_W-1:0] enc_out_codeword;
  wire [ENC_META_W-1:0] enc_out_meta;
  wire sif_rd_ready;
  // The write-out queue never refuses: slots are counted before an encode
  // starts, and the interface's checker holds it to that.
  wire sif_wr_ready_unused;

  // Tracker
  wire [STRB_W-1:0] trk_fm_mask;
  wire trk_fm_bank;
  wire trk_rob_valid;
  wire [ROB_W-1:0] trk_rob_slot;
  wire trk_rob_poison;
  wire trk_rob_error;
  wire trk_rob_busy;
  wire trk_rob_keep;
  wire trk_back_take;
  wire [BUFFERS-1:0] trk_lb_alloc_mask;
  wire trk_lb_fill_valid;
  wire [BUF_W-1:0] trk_lb_fill_buf;
  wire trk_lb_fill_all;
  wire trk_lb_fill_poison;
  wire trk_lb_fill_dirty;
  wire trk_lb_fill_corrected;
  wire trk_lb_merge_valid;
  wire [BUF_W-1:0] trk_lb_merge_buf;
  wire trk_lb_merge_full;
  wire trk_lb_save_valid;
  wire [BUF_W-1:0] trk_lb_save_buf;
  wire [CTX_W-1:0] trk_lb_save_ctx;
  wire trk_lb_rd0_valid;
  wire [BUF_W-2:0] trk_lb_rd0_row;
  wire trk_lb_rd1_valid;
  wire [BUF_W-2:0] trk_lb_rd1_row;
  wire [BUF_W-1:0] trk_lb_vmask_buf;
  wire [CONTEXTS-1:0] trk_ld_valid;
  wire [CONTEXTS*ENTRY_W-1:0] trk_ld_entry;
  wire [CONTEXTS*SUB_LINE_W-1:0] trk_ld_line;
  wire [CONTEXTS*SLOT_W-1:0] trk_ld_head;
  wire [CONTEXTS*QLEN_W-1:0] trk_ld_len;
  wire [CONTEXTS-1:0] trk_ld_fetch;
  wire [SLOT_W-1:0] trk_ld_fetch_head;
  wire [CONTEXTS-1:0] trk_ln_valid;
  wire [CONTEXTS*LN_SRC_W-1:0] trk_ln_src;
  wire [CONTEXTS-1:0] trk_ln_poison;
  wire [CONTEXTS-1:0] trk_ln_dirty;
  wire [CONTEXTS-1:0] trk_ln_corrected;
  wire [CONTEXTS-1:0] trk_ln_hot;
  wire trk_enq_valid;
  wire [CTX_W-1:0] trk_enq_ctx;
  wire trk_enq_fwd;
  wire [CONTEXTS-1:0] trk_end_grant;
  wire [CONTEXTS*END_W-1:0] trk_end_action;
  wire [CONTEXTS-1:0] trk_enc_take;
  wire trk_ready_any;
  wire trk_enc_valid;
  wire trk_enc_from_bank;
  wire trk_wb_cap_valid;
  wire trk_wb_cap_bank;
  wire [CTX_W-1:0] trk_enc_ctx;
  wire trk_enc_poison;
  wire trk_enc_hot;
  wire [WP_W-1:0] trk_enc_id;
  wire [SUB_LINE_W-1:0] trk_enc_line;
  wire trk_rd_valid;
  wire [SUB_LINE_W-1:0] trk_rd_line;
  wire [ENTRY_W-1:0] trk_rd_id;
  wire trk_rd_patrol;
  wire trk_rd_held;

  // Line buffer
  wire [STRB_W-1:0] lb_vmask;
  wire [BUFFERS-1:0] lb_poison;
  wire [BUFFERS-1:0] lb_dirty;
  wire [BUFFERS-1:0] lb_corrected;
  wire [BUFFERS-1:0] lb_full;
  wire [BUFFERS-1:0] lb_hot;
  wire [LINE_W-1:0] lb_rd0_data;
  wire [LINE_W-1:0] lb_rd1_data;

  // Sequencer
  wire [CONTEXTS*CTX_ST_W-1:0] seq_state;
  wire [CONTEXTS*ENTRY_W-1:0] seq_entry;
  wire [CONTEXTS*SUB_LINE_W-1:0] seq_line;
  wire [CONTEXTS-1:0] seq_more;
  wire [CONTEXTS-1:0] seq_can_fwd;
  wire [CONTEXTS-1:0] seq_end_req;
  wire [CONTEXTS-1:0] seq_strict;
  wire [CONTEXTS-1:0] seq_dirty;
  wire [CONTEXTS-1:0] seq_land;
  wire [CONTEXTS-1:0] seq_poison;
  wire [CONTEXTS-1:0] seq_corrected;
  wire [CONTEXTS-1:0] seq_hot;
  wire [CONTEXTS*SLOT_W-1:0] seq_head;
  wire [CONTEXTS*QLEN_W-1:0] seq_len;
  wire [CONTEXTS*LINE_W-1:0] seq_data;
  wire seq_rob_valid;
  wire [ROB_W-1:0] seq_rob_slot;
  wire [LINE_W-1:0] seq_rob_data;
  wire seq_rob_poison;
  wire seq_rob_error;
  wire seq_vec_retire;

  // ==========================================================================
  // Op pool
  // ==========================================================================

  wire [PAY_W-1:0] rq_payload = {
    rq_class, rq_src, rq_operand1, rq_operand0, store_idx, rq_ref, rq_size, rq_op, rq_offset, rq_kind
  };
  // A lone read queued ahead of the request that joins it has no requester
  wire [PAY_W-1:0] pre_payload = {
    {(CLASS_W + SRC_W + 2 * OPND_W + STORE_W) {1'b0}}, pool_pre_ref, {(SIZE_W + OP_W + OFFSET_W) {1'b0}}, KIND_READ
  };
  wire [PAY_W-1:0] enq_payload = trk_pre ? pre_payload : rq_payload;

  snd_op_pool u_pool (
      .clk             (clk),
      .rst_n           (rst_n),
      .pool_slot_valid (pool_slot_valid),
      .pool_slot_next  (pool_slot_valid_next),
      .pool_slot       (pool_slot),
      .enq_valid       (pool_enq),
      .enq_payload     (enq_payload),
      .link_valid      (pool_link_valid),
      .link_slot       (pool_link_slot),
      .store_valid     (store_valid),
      .store_next      (store_valid_next),
      .store_idx       (store_idx),
      .store_take      (pool_store_take),
      .store_data      (rq_wdata),
      .store_strb      (rq_wstrb),
      .mark_entry      (pool_mark_entry),
      .mark_open       (pool_mark_open),
      .mark_cancel     (pool_mark_cancel),
      .mark_close      (pool_mark_close),
      .fetch_valid     (seq_fetch_valid),
      .fetch_slot      (seq_fetch_slot),
      .fetch_next      (pool_fetch_next),
      .fetch_payload   (pool_fetch_payload),
      .st_rd_valid     (seq_st_rd_valid),
      .st_rd_idx       (seq_st_rd_idx),
      .st_rd_data      (pool_st_rd_data),
      .st_rd_strb      (pool_st_rd_strb),
      .st_rd_cancel    (pool_st_rd_cancel),
      .slot_free_valid (seq_slot_free_valid),
      .slot_free       (seq_slot_free),
      .store_free_valid(seq_store_free_valid),
      .store_free      (seq_store_free)
  );

  // ==========================================================================
  // Hazard tracker
  // ==========================================================================

  snd_hazard_tracker u_tracker (
      .clk              (clk),
      .rst_n            (rst_n),
      .cfg_strict       (cfg_strict),
      .cfg_ue_error     (cfg_ue_error),
      .cfg_demand_scrub (cfg_demand_scrub),
      .cfg_wb_delay     (cfg_wb_delay),
      .cfg_admit_enable (cfg_admit_enable),
      .cfg_limit_lines  (cfg_limit_lines),
      .req_valid        (rq_valid),
      .req_kind         (rq_kind),
      .req_line         (rq_line),
      .req_rob          (rq_ref[ROB_W-1:0]),
      .req_vec          (rq_vec),
      .req_class        (rq_class),
      .trk_accept       (trk_accept),
      .trk_pre          (trk_pre),
      .trk_stall_entry  (trk_stall_entry),
      .trk_stall_buf    (trk_stall_buf),
      .trk_stall_lines  (trk_stall_lines),
      .trk_lines_room   (trk_lines_room),
      .trk_entry_free   (trk_entry_free),
      .trk_buf_free     (trk_buf_free),
      .trk_buf_free_next(trk_buf_free_next),
      .trk_vec_stall    (trk_vec_stall),
      .trk_vec_room_next(trk_vec_room_next),
      .vec_retire       (seq_vec_retire),
      .pool_slot_valid  (pool_slot_valid),
      .pool_slot        (pool_slot),
      .store_valid      (store_valid),
      .pool_enq         (pool_enq),
      .pool_pre_ref     (pool_pre_ref),
      .pool_link_valid  (pool_link_valid),
      .pool_link_slot   (pool_link_slot),
      .pool_store_take  (pool_store_take),
      .pool_mark_entry  (pool_mark_entry),
      .pool_mark_open   (pool_mark_open),
      .pool_mark_cancel (pool_mark_cancel),
      .pool_mark_close  (pool_mark_close),
      .fill_valid       (sif_fill_valid),
      .fill_id          (sif_fill_entry),
      .served_valid     (sif_srv_fill_valid),
      .served_id        (sif_srv_fill_entry),
      .served_held      (sif_srv_fill_held),
      .dec_valid        (dec_valid),
      .dec_entry        (dec_meta),
      .dec_status       (dec_status),
      .dec_device       (dec_device),
      .dec_marked       (dec_marked),
      .dec_x8           (dec_x8),
      .check_valid      (trk_check_valid),
      .check_line       (trk_check_line),
      .held_valid       (retain_held_valid),
      .held_poison      (retain_held_poison),
      .repair_valid     (trk_repair_valid),
      .done_valid       (sif_done_valid),
      .done_id          (sif_done_slot),
      .fm_mask          (trk_fm_mask),
      .fm_bank          (trk_fm_bank),
      .rob_valid        (trk_rob_valid),
      .rob_slot         (trk_rob_slot),
      .rob_poison       (trk_rob_poison),
      .rob_error        (trk_rob_error),
      .rob_busy         (trk_rob_busy),
      .rob_keep         (trk_rob_keep),
      .back_valid       (rob_back_valid),
      .back_slot        (rob_back_slot),
      .back_take        (trk_back_take),
      .err_valid        (err_valid),
      .err_line         (err_line),
      .err_status       (err_status),
      .err_device       (err_device),
      .err_patrol       (err_patrol),
      .err_x8           (err_x8),
      .lb_vmask         (lb_vmask),
      .lb_poison        (lb_poison),
      .lb_dirty         (lb_dirty),
      .lb_corrected     (lb_corrected),
      .lb_full          (lb_full),
      .lb_hot           (lb_hot),
      .lb_alloc_mask    (trk_lb_alloc_mask),
      .lb_fill_valid    (trk_lb_fill_valid),
      .lb_fill_buf      (trk_lb_fill_buf),
      .lb_fill_all      (trk_lb_fill_all),
      .lb_fill_poison   (trk_lb_fill_poison),
      .lb_fill_dirty    (trk_lb_fill_dirty),
      .lb_fill_corrected(trk_lb_fill_corrected),
      .lb_merge_valid   (trk_lb_merge_valid),
      .lb_merge_buf     (trk_lb_merge_buf),
      .lb_merge_full    (trk_lb_merge_full),
      .lb_save_valid    (trk_lb_save_valid),
      .lb_save_buf      (trk_lb_save_buf),
      .lb_save_ctx      (trk_lb_save_ctx),
      .lb_rd0_valid     (trk_lb_rd0_valid),
      .lb_rd0_row       (trk_lb_rd0_row),
      .lb_rd1_valid     (trk_lb_rd1_valid),
      .lb_rd1_row       (trk_lb_rd1_row),
      .lb_vmask_buf     (trk_lb_vmask_buf),
      .seq_state        (seq_state),
      .seq_entry        (seq_entry),
      .seq_line         (seq_line),
      .seq_more         (seq_more),
      .seq_can_fwd      (seq_can_fwd),
      .seq_end_req      (seq_end_req),
      .seq_strict       (seq_strict),
      .seq_dirty        (seq_dirty),
      .seq_land         (seq_land),
      .seq_poison       (seq_poison),
      .seq_hot          (seq_hot),
      .seq_head         (seq_head),
      .seq_len          (seq_len),
      .ld_valid         (trk_ld_valid),
      .ld_entry         (trk_ld_entry),
      .ld_line          (trk_ld_line),
      .ld_head          (trk_ld_head),
      .ld_len           (trk_ld_len),
      .ld_fetch         (trk_ld_fetch),
      .ld_fetch_head    (trk_ld_fetch_head),
      .ln_valid         (trk_ln_valid),
      .ln_src           (trk_ln_src),
      .ln_poison        (trk_ln_poison),
      .ln_dirty         (trk_ln_dirty),
      .ln_corrected     (trk_ln_corrected),
      .ln_hot           (trk_ln_hot),
      .enq_valid        (trk_enq_valid),
      .enq_ctx          (trk_enq_ctx),
      .enq_fwd          (trk_enq_fwd),
      .end_grant        (trk_end_grant),
      .end_action       (trk_end_action),
      .enc_take         (trk_enc_take),
      .ready_any        (trk_ready_any),
      .wb_cap_valid     (trk_wb_cap_valid),
      .wb_cap_bank      (trk_wb_cap_bank),
      .enc_valid        (trk_enc_valid),
      .enc_from_bank    (trk_enc_from_bank),
      .enc_ctx          (trk_enc_ctx),
      .enc_poison       (trk_enc_poison),
      .enc_hot          (trk_enc_hot),
      .enc_id           (trk_enc_id),
      .enc_line         (trk_enc_line),
      .wr_sent          (sch_wr_cmd_valid),
      .rd_valid         (trk_rd_valid),
      .rd_line          (trk_rd_line),
      .rd_id            (trk_rd_id),
      .rd_patrol        (trk_rd_patrol),
      .rd_held          (trk_rd_held),
      .rd_ready         (sif_rd_ready)
  );

  // ==========================================================================
  // Line buffer
  // ==========================================================================

  wire [LINE_W-1:0] save_data = seq_data[trk_lb_save_ctx*LINE_W+:LINE_W];

  snd_line_buffer u_buffer (
      .clk           (clk),
      .rst_n         (rst_n),
      .alloc_mask    (trk_lb_alloc_mask),
      .fill_valid    (trk_lb_fill_valid),
      .fill_buf      (trk_lb_fill_buf),
      .fill_all      (trk_lb_fill_all),
      .fill_data     (fill_data),
      .fill_poison   (trk_lb_fill_poison),
      .fill_dirty    (trk_lb_fill_dirty),
      .fill_corrected(trk_lb_fill_corrected),
      .merge_valid   (trk_lb_merge_valid),
      .merge_buf     (trk_lb_merge_buf),
      .merge_data    (rq_wdata),
      .merge_strb    (rq_wstrb),
      .merge_full    (trk_lb_merge_full),
      .save_valid    (trk_lb_save_valid),
      .save_buf      (trk_lb_save_buf),
      .save_data     (save_data),
      .save_poison   (seq_poison[trk_lb_save_ctx]),
      .save_dirty    (seq_dirty[trk_lb_save_ctx]),
      .save_corrected(seq_corrected[trk_lb_save_ctx]),
      .save_hot      (seq_hot[trk_lb_save_ctx]),
      .rd0_valid     (trk_lb_rd0_valid),
      .rd0_row       (trk_lb_rd0_row),
      .rd0_data      (lb_rd0_data),
      .rd1_valid     (trk_lb_rd1_valid),
      .rd1_row       (trk_lb_rd1_row),
      .rd1_data      (lb_rd1_data),
      .vmask_buf     (trk_lb_vmask_buf),
      .vmask         (lb_vmask),
      .poison        (lb_poison),
      .dirty         (lb_dirty),
      .corrected     (lb_corrected),
      .full_write    (lb_full),
      .hot           (lb_hot)
  );

  // ==========================================================================
  // Fill data
  // ==========================================================================

  // A repaired patrol fill takes the retained line, read from the cache's
  // store in the cycle before, in place of the decoder's raw data. A held
  // fill takes the line read back from its reorder slot. The two never meet,
  // because a held fill decodes clean.
  snd_ecc_extract u_held_extract (
      .in_codeword(retain_rd_codeword),
      .in_poison  (retain_held_poison),
      .out_line   (retain_held_line)
  );

  wire fill_decoded = !(trk_repair_valid || trk_back_take);

  assign fill_data = ({LINE_W{trk_repair_valid}} & retain_held_line) | ({LINE_W{trk_back_take}} & rob_back_data) |
      ({LINE_W{fill_decoded}} & dec_line);

  // Bytes already written in the buffer win over the fill
  wire [LINE_W-1:0] fm_buffer = trk_fm_bank ? lb_rd1_data : lb_rd0_data;
  wire [LINE_W-1:0] fill_line;

  genvar n;
  generate
    for (n = 0; n < STRB_W; n = n + 1) begin : g_fill_byte
      assign fill_line[8*n+:8] = trk_fm_mask[n] ? fm_buffer[8*n+:8] : fill_data[8*n+:8];
    end
  endgenerate

  wire dec_mark_valid = cfg_mark_valid && (cfg_mark_device <= LAST_DEVICE);

  // Read data returns and served codewords share the decoder
  wire dec_in_valid = sif_fill_valid || sif_srv_fill_valid;
  wire [ENTRY_W-1:0] dec_in_entry = sif_srv_fill_valid ? sif_srv_fill_entry : sif_fill_entry;

  snd_ecc_decoder #(
      .META_W(ENTRY_W)
  ) u_decoder (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (dec_in_valid),
      .in_codeword(sif_fill_codeword),
      .in_meta    (dec_in_entry),
      .mark_valid (dec_mark_valid),
      .mark_device(cfg_mark_device),
      .mode_x8    (cfg_ecc_x8),
      .out_valid  (dec_valid),
      .out_line   (dec_line),
      .out_status (dec_status),
      .out_device (dec_device),
      .out_marked (dec_marked),
      .out_x8     (dec_x8),
      .out_meta   (dec_meta)
  );

  // ==========================================================================
  // Replay sequencer
  // ==========================================================================

  snd_replay_seq u_seq (
      .clk             (clk),
      .rst_n           (rst_n),
      .cfg_strict      (cfg_strict),
      .cfg_ue_error    (cfg_ue_error),
      .cfg_min_ops     (cfg_retain_min_ops),
      .cfg_yield_ops   (cfg_yield_ops),
      .ready_any       (trk_ready_any),
      .rob_busy        (trk_rob_busy),
      .ld_valid        (trk_ld_valid),
      .ld_entry        (trk_ld_entry),
      .ld_line         (trk_ld_line),
      .ld_head         (trk_ld_head),
      .ld_len          (trk_ld_len),
      .ld_fetch        (trk_ld_fetch),
      .ld_fetch_head   (trk_ld_fetch_head),
      .ln_valid        (trk_ln_valid),
      .ln_src          (trk_ln_src),
      .ln_poison       (trk_ln_poison),
      .ln_dirty        (trk_ln_dirty),
      .ln_corrected    (trk_ln_corrected),
      .ln_hot          (trk_ln_hot),
      .fill_line       (fill_line),
      .bank0_data      (lb_rd0_data),
      .bank1_data      (lb_rd1_data),
      .enq_valid       (trk_enq_valid),
      .enq_ctx         (trk_enq_ctx),
      .enq_fwd         (trk_enq_fwd),
      .enq_slot        (pool_slot),
      .enq_payload     (rq_payload),
      .end_grant       (trk_end_grant),
      .end_action      (trk_end_action),
      .enc_take        (trk_enc_take),
      .ctx_state       (seq_state),
      .ctx_entry       (seq_entry),
      .ctx_line        (seq_line),
      .ctx_more        (seq_more),
      .ctx_can_fwd     (seq_can_fwd),
      .ctx_end_req     (seq_end_req),
      .ctx_strict      (seq_strict),
      .ctx_dirty       (seq_dirty),
      .ctx_land        (seq_land),
      .ctx_poison      (seq_poison),
      .ctx_corrected   (seq_corrected),
      .ctx_hot         (seq_hot),
      .ctx_head        (seq_head),
      .ctx_len         (seq_len),
      .ctx_data        (seq_data),
      .fetch_valid     (seq_fetch_valid),
      .fetch_slot      (seq_fetch_slot),
      .fetch_next      (pool_fetch_next),
      .fetch_payload   (pool_fetch_payload),
      .st_rd_valid     (seq_st_rd_valid),
      .st_rd_idx       (seq_st_rd_idx),
      .st_rd_data      (pool_st_rd_data),
      .st_rd_strb      (pool_st_rd_strb),
      .st_rd_cancel    (pool_st_rd_cancel),
      .slot_free_valid (seq_slot_free_valid),
      .slot_free       (seq_slot_free),
      .store_free_valid(seq_store_free_valid),
      .store_free      (seq_store_free),
      .vec_retire      (seq_vec_retire),
      .rob_valid       (seq_rob_valid),
      .rob_slot        (seq_rob_slot),
      .rob_data        (seq_rob_data),
      .rob_poison      (seq_rob_poison),
      .rob_error       (seq_rob_error),
      .rsp_valid       (rsp_valid),
      .rsp_ready       (rsp_ready),
      .rsp_tag         (rsp_tag),
      .rsp_data        (rsp_data),
      .rsp_status      (rsp_status),
      .rsp_src         (rsp_src),
      .rsp_class       (rsp_class)
  );

  // ==========================================================================
  // Reorder buffer writes
  // ==========================================================================

  // A lone read's fill and a replayed read never meet: the sequencer holds
  // a read back when a lone fill may leave the decoder in its cycle.
  reg              rob_valid_q;
  reg              rob_keep_q;
  reg [ ROB_W-1:0] rob_slot_q;
  reg [LINE_W-1:0] rob_data_q;
  reg              rob_poison_q;
  reg              rob_error_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rob_valid_q <= 1'b0;
      rob_keep_q  <= 1'b0;
    end else begin
      rob_valid_q <= trk_rob_valid || seq_rob_valid;
      rob_keep_q  <= trk_rob_keep;
    end
  end

  always @(posedge clk) begin
    if (trk_rob_valid) begin
      rob_slot_q   <= trk_rob_slot;
      rob_data_q   <= fill_data;
      rob_poison_q <= trk_rob_poison;
      rob_error_q  <= trk_rob_error;
    end else begin
      rob_slot_q   <= seq_rob_slot;
      rob_data_q   <= seq_rob_data;
      rob_poison_q <= seq_rob_poison;
      rob_error_q  <= seq_rob_error;
    end
  end

  assign rob_wr_valid  = rob_valid_q;
  assign rob_wr_slot   = rob_slot_q;
  assign rob_wr_data   = rob_data_q;
  assign rob_wr_poison = rob_poison_q;
  assign rob_wr_error  = rob_error_q;
  assign rob_wr_keep   = rob_keep_q;

  // ==========================================================================
  // Write-back
  // ==========================================================================

  // A line read from a buffer is captured before the encoder
  reg [LINE_W-1:0] wb_line_q;

  always @(posedge clk) begin
    if (trk_wb_cap_valid) begin
      wb_line_q <= trk_wb_cap_bank ? lb_rd1_data : lb_rd0_data;
    end
  end

  // A hot line whose turn ends clean, with its queue empty and no poison, is
  // released as before and also encoded for the retained line cache. The
  // retain write enters the encoder in the cycle after the end, from a
  // registered context index, to keep the end decision off the encoder
  // input. The context holds its line and address until a new line arrives
  // at the end of that cycle. A write-back entering the encoder in that
  // cycle goes first and the retain write is dropped.
  reg [CONTEXTS-1:0] rt_end;
  reg [   CTX_W-1:0] rt_end_ctx;
  integer c;
  always @(*) begin
    rt_end_ctx = {CTX_W{1'b0}};
    for (c = 0; c < CONTEXTS; c = c + 1) begin
      rt_end[c] = trk_end_grant[c] && (trk_end_action[c*END_W+:END_W] == END_RELEASE) && !seq_more[c] &&
          !seq_poison[c] && seq_hot[c];
      if (rt_end[c]) begin
        rt_end_ctx = c[CTX_W-1:0];
      end
    end
  end

  reg             rt_valid_q;
  reg [CTX_W-1:0] rt_ctx_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rt_valid_q <= 1'b0;
    end else begin
      rt_valid_q <= cfg_retain_enable && (rt_end != {CONTEXTS{1'b0}});
    end
  end

  always @(posedge clk) begin
    rt_ctx_q <= rt_end_ctx;
  end

  wire rt_go = rt_valid_q && !trk_enc_valid;
  wire [CTX_W-1:0] enc_ctx = rt_go ? rt_ctx_q : trk_enc_ctx;
  wire [SUB_LINE_W-1:0] rt_line = seq_line[rt_ctx_q*SUB_LINE_W+:SUB_LINE_W];

  wire enc_in_valid = trk_enc_valid || rt_go;
  wire [LINE_W-1:0] enc_in_line = trk_enc_from_bank ? wb_line_q : seq_data[enc_ctx*LINE_W+:LINE_W];
  wire enc_in_poison = trk_enc_poison && !rt_go;
  wire [ENC_META_W-1:0] enc_in_meta = rt_go ? {1'b0, 1'b1, 1'b1, rt_line, {WP_W{1'b0}}} :
      {enc_in_poison, 1'b0, trk_enc_hot, trk_enc_line, trk_enc_id};

  snd_ecc_encoder #(
      .META_W(ENC_META_W)
  ) u_encoder (
      .clk         (clk),
      .rst_n       (rst_n),
      .in_valid    (enc_in_valid),
      .in_line     (enc_in_line),
      .in_poison   (enc_in_poison),
      .in_meta     (enc_in_meta),
      .out_valid   (enc_out_valid),
      .out_codeword(enc_out_codeword),
      .out_meta    (enc_out_meta)
  );

  // Retain writes go to the cache alone
  wire                  enc_out_retain = enc_out_meta[ENC_RETAIN];
  wire                  sif_wr_valid = enc_out_valid && !enc_out_retain;

  // ==========================================================================
  // Retained line cache
  // ==========================================================================

  wire                  sif_lk_valid;
  wire [SUB_LINE_W-1:0] sif_lk_line;
  wire [  SCH_ID_W-1:0] sif_lk_id;
  wire                  sif_lk_lookup;
  wire                  sif_lk_take;
  wire                  retain_lk_hit;
  // The scheduler interface times the served codeword itself, and its
  // checker holds the two to the same cycle.
  wire                  retain_rd_valid_unused;

  snd_retain_cache u_retain (
      .clk         (clk),
      .rst_n       (rst_n),
      .cfg_enable  (cfg_retain_enable),
      .lk_valid    (sif_lk_valid),
      .lk_line     (sif_lk_line),
      .lk_hit      (retain_lk_hit),
      .lk_take     (sif_lk_take),
      .rd_valid    (retain_rd_valid_unused),
      .rd_codeword (retain_rd_codeword),
      .patrol_valid(trk_check_valid),
      .patrol_line (trk_check_line),
      .held_valid  (retain_held_valid),
      .held_poison (retain_held_poison),
      .wr_valid    (enc_out_valid),
      .wr_line     (enc_out_meta[ENC_LINE_LSB+:SUB_LINE_W]),
      .wr_alloc    (enc_out_meta[ENC_HOT]),
      .wr_poison   (enc_out_meta[ENC_POISON]),
      .wr_codeword (enc_out_codeword)
  );

  // A repair shows in the cycle of its patrol fill's error event
  reg ret_repair_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ret_repair_q <= 1'b0;
    end else begin
      ret_repair_q <= trk_repair_valid;
    end
  end

  assign ret_lookup_valid = sif_lk_lookup && cfg_retain_enable;
  assign ret_hit_valid    = sif_lk_take;
  assign ret_line         = sif_lk_line;
  assign ret_id           = sif_lk_id[ENTRY_W-1:0];
  assign ret_repair_valid = ret_repair_q;

  // ==========================================================================
  // Scheduler interface
  // ==========================================================================

  // Read IDs are tracker entries and write IDs write-pending slots, each
  // zero-extended to the scheduler ID. Elaboration stops on a module that
  // does not exist where either count does not fit in the ID.
  wire [SCH_ID_W-1:0] sif_rd_id;
  wire [SCH_ID_W-1:0] sif_wr_id;
  wire [WP_W-1:0] enc_out_slot = enc_out_meta[ENC_ID_LSB+:WP_W];

  generate
    if (ENTRIES > (1 << SCH_ID_W)) begin : g_read_id_too_narrow
      snd_error_entries_exceed_scheduler_id u_size_error ();
    end
    if (WP_SLOTS > (1 << SCH_ID_W)) begin : g_write_id_too_narrow
      snd_error_write_slots_exceed_scheduler_id u_size_error ();
    end

    if (SCH_ID_W > ENTRY_W) begin : g_read_id_wide
      assign sif_rd_id = {{(SCH_ID_W - ENTRY_W) {1'b0}}, trk_rd_id};
    end else begin : g_read_id_equal
      assign sif_rd_id = trk_rd_id;
    end
    if (SCH_ID_W > WP_W) begin : g_write_id_wide
      assign sif_wr_id = {{(SCH_ID_W - WP_W) {1'b0}}, enc_out_slot};
    end else begin : g_write_id_equal
      assign sif_wr_id = enc_out_slot;
    end
  endgenerate

  assign sif_fill_entry     = sif_fill_id[ENTRY_W-1:0];
  assign sif_srv_fill_entry = sif_srv_fill_id[ENTRY_W-1:0];
  assign sif_done_slot      = sif_done_id[WP_W-1:0];

  snd_sched_if u_sched_if (
      .clk              (clk),
      .rst_n            (rst_n),
      .rd_valid         (trk_rd_valid),
      .rd_ready         (sif_rd_ready),
      .rd_line          (trk_rd_line),
      .rd_id            (sif_rd_id),
      .rd_patrol        (trk_rd_patrol),
      .rd_held          (trk_rd_held),
      .lk_valid         (sif_lk_valid),
      .lk_line          (sif_lk_line),
      .lk_id            (sif_lk_id),
      .lk_hit           (retain_lk_hit),
      .lk_hold          (trk_check_valid),
      .lk_take          (sif_lk_take),
      .lk_lookup        (sif_lk_lookup),
      .srv_codeword     (retain_rd_codeword),
      .wr_valid         (sif_wr_valid),
      .wr_ready         (sif_wr_ready_unused),
      .wr_line          (enc_out_meta[ENC_LINE_LSB+:SUB_LINE_W]),
      .wr_id            (sif_wr_id),
      .wr_codeword      (enc_out_codeword),
      .fill_valid       (sif_fill_valid),
      .fill_id          (sif_fill_id),
      .fill_codeword    (sif_fill_codeword),
      .srv_fill_valid   (sif_srv_fill_valid),
      .srv_fill_id      (sif_srv_fill_id),
      .srv_fill_held    (sif_srv_fill_held),
      .done_valid       (sif_done_valid),
      .done_id          (sif_done_id),
      .sch_rd_cmd_valid (sch_rd_cmd_valid),
      .sch_rd_cmd_addr  (sch_rd_cmd_addr),
      .sch_rd_cmd_id    (sch_rd_cmd_id),
      .sch_rd_credit    (sch_rd_credit),
      .sch_wr_cmd_valid (sch_wr_cmd_valid),
      .sch_wr_cmd_addr  (sch_wr_cmd_addr),
      .sch_wr_cmd_id    (sch_wr_cmd_id),
      .sch_wr_cmd_data  (sch_wr_cmd_data),
      .sch_wr_credit    (sch_wr_credit),
      .sch_rd_data_valid(sch_rd_data_valid),
      .sch_rd_data_id   (sch_rd_data_id),
      .sch_rd_data      (sch_rd_data),
      .sch_wr_done_valid(sch_wr_done_valid),
      .sch_wr_done_id   (sch_wr_done_id)
  );

endmodule
