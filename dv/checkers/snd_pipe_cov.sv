// ============================================================================
// snd_pipe_cov.sv : cover points of the line pipeline
// ============================================================================

module snd_pipe_cov #(
    parameter int QLEN_W       = 10,
    parameter int FREE_CNT_W   = 7,
    parameter int BUF_LOW_MARK = 8,
    parameter int LINE_W       = 33,
    parameter int CONTEXTS     = 4,
    parameter int VEC_STORE_MAX = 96,
    parameter int VEC_CNT_W    = 7
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       cfg_ue_error,

    // Accept interface and error events
    input logic                       acc_valid,
    input logic [                2:0] acc_kind,
    input logic [                3:0] acc_op,
    input logic [                2:0] acc_size,
    input logic [              127:0] acc_operand0,
    input logic                       err_valid,
    input logic [                1:0] err_status,
    input logic                       err_patrol,

    // Tracker
    input logic                       req_valid,
    input logic [                2:0] req_kind,
    input logic                       trk_accept,
    input logic                       trk_stall_entry,
    input logic                       trk_stall_buf,
    input logic                       hit,
    input logic [                2:0] hit_state,
    input logic [         QLEN_W-1:0] hit_len,
    input logic                       hit_merge,
    input logic [                3:0] source_valid,
    input logic                       write_source_valid,
    input logic                       store_valid,
    input logic                       pool_slot_valid,
    input logic                       mark_cancel,
    input logic                       dec_valid,
    input logic [                1:0] dec_status,
    input logic                       dec_marked,
    input logic                       mark_valid,
    input logic                       fill_merged,
    input logic                       lone_scrub,
    input logic                       reread_start,
    input logic                       lone_kept,
    input logic                       held_fill,
    input logic                       end_any,
    input logic                       end_more,
    input logic                       end_strict,
    input logic                       end_dirty,
    input logic [     FREE_CNT_W-1:0] buf_free_count,
    input logic                       idle_due,
    input logic                       wb_now,
    input logic                       wp_accept,
    input logic [       CONTEXTS-1:0] end_req,
    input logic [CONTEXTS*LINE_W-1:0] end_req_line,
    input logic [         LINE_W-1:0] req_line,
    input logic                       fill_to_ctx,
    input logic                       ready_load,
    input logic                       lone_fill,
    input logic [       CONTEXTS-1:0] ctx_free,
    input logic                       buf_fill,
    input logic                       buf_merge,
    input logic                       buf_save,

    // Sequencer
    input logic                       s1_pwrite,
    input logic                       s1_amo,
    input logic                       s1_int,
    input logic [                3:0] s1_op,
    input logic                       s1_poison,
    input logic                       s1_corrected,
    input logic                       alu_write,
    input logic                       fp_forward,
    input logic                       rsp_room,
    input logic                       fp_result,
    input logic [                1:0] fp_ctx,
    input logic [       CONTEXTS-1:0] ctx_end_req,

    // Vector ops
    input logic [      VEC_CNT_W-1:0] vec_count,
    input logic                       vec_source_held,
    input logic                       s1_vec,
    input logic                       vec_forward,

    // Scheduler interface
    input logic                       sif_rd_valid,
    input logic                       sif_rd_credit_held,
    input logic                       sif_wr_valid,
    input logic                       sif_wr_credit_held
);

  localparam logic [2:0] KIND_PWRITE = 3'd1;
  localparam logic [2:0] KIND_AMO = 3'd3;
  localparam logic [2:0] KIND_SCRUB = 3'd4;
  localparam logic [2:0] ENT_IDLE = 3'd4;
  localparam logic [2:0] ENT_WB_WAIT = 3'd5;
  localparam logic [1:0] DEC_CLEAN = 2'd0;
  localparam logic [1:0] DEC_CORRECTED = 2'd1;
  localparam logic [1:0] DEC_UE = 2'd2;
  localparam logic [1:0] DEC_POISON = 2'd3;
  localparam logic [3:0] OP_CAS = 4'd9;
  localparam logic [3:0] OP_FADD = 4'd10;

  // --------------------------------------------------------------------------
  // Operands of FP adds
  // --------------------------------------------------------------------------

  wire fadd_acc = acc_valid && (acc_kind == KIND_AMO) && (acc_op == OP_FADD);
  wire fp32_nan = (acc_operand0[30:23] == 8'hff) && (acc_operand0[22:0] != '0);
  wire fp64_nan = (acc_operand0[62:52] == 11'h7ff) && (acc_operand0[51:0] != '0);
  wire fp32_neg_zero = acc_operand0[31:0] == 32'h8000_0000;
  wire fp64_neg_zero = acc_operand0[63:0] == 64'h8000_0000_0000_0000;

  c_pipe_fadd_nan : cover property (@(posedge clk) rst_n && fadd_acc &&
      ((acc_size == 3'd2) ? fp32_nan : fp64_nan));
  c_pipe_fadd_neg_zero : cover property (@(posedge clk) rst_n && fadd_acc &&
      ((acc_size == 3'd2) ? fp32_neg_zero : fp64_neg_zero));

  // --------------------------------------------------------------------------
  // Fill outcomes and error events
  // --------------------------------------------------------------------------

  c_pipe_fill_clean : cover property (@(posedge clk) rst_n && dec_valid && dec_status == DEC_CLEAN);
  c_pipe_fill_corrected : cover property (@(posedge clk) rst_n && dec_valid && dec_status == DEC_CORRECTED &&
      !dec_marked);
  c_pipe_fill_marked : cover property (@(posedge clk) rst_n && dec_valid && dec_status == DEC_CORRECTED && dec_marked);
  c_pipe_fill_ue : cover property (@(posedge clk) rst_n && dec_valid && dec_status == DEC_UE);
  c_pipe_fill_poison : cover property (@(posedge clk) rst_n && dec_valid && dec_status == DEC_POISON);
  // The decoder flags only a correction as marked, so a poisoned fill under a
  // mark is seen through the mark register instead.
  c_pipe_fill_poison_marked : cover property (@(posedge clk) rst_n && dec_valid && dec_status == DEC_POISON &&
      mark_valid);
  c_pipe_fill_merged_corrected : cover property (@(posedge clk) rst_n && dec_valid && fill_merged &&
      dec_status == DEC_CORRECTED);
  c_pipe_fill_merged_ue : cover property (@(posedge clk) rst_n && dec_valid && fill_merged && dec_status == DEC_UE);
  c_pipe_lone_read_scrub : cover property (@(posedge clk) rst_n && lone_scrub);
  c_pipe_lone_kept : cover property (@(posedge clk) rst_n && lone_kept);
  c_pipe_held_fill : cover property (@(posedge clk) rst_n && held_fill);
  c_pipe_err_patrol : cover property (@(posedge clk) rst_n && err_valid && err_patrol);
  c_pipe_err_demand_ue : cover property (@(posedge clk) rst_n && err_valid && !err_patrol && err_status == DEC_UE);

  // --------------------------------------------------------------------------
  // Requests that meet a line
  // --------------------------------------------------------------------------

  wire accept_hit = trk_accept && hit;

  c_pipe_op_during_wb : cover property (@(posedge clk) rst_n && accept_hit && hit_state == ENT_WB_WAIT);
  c_pipe_op_during_wp : cover property (@(posedge clk) rst_n && wp_accept);
  // A context asks to end while a request for its line is presented, so its
  // release or write-back waits
  logic [CONTEXTS-1:0] end_race;

  for (genvar c = 0; c < CONTEXTS; c++) begin : g_end_race
    assign end_race[c] = end_req[c] && req_valid && (req_line == end_req_line[c*LINE_W+:LINE_W]);
  end

  c_pipe_release_race : cover property (@(posedge clk) rst_n && end_race != '0);
  c_pipe_idle_hit : cover property (@(posedge clk) rst_n && accept_hit && hit_state == ENT_IDLE && !hit_merge);
  c_pipe_idle_merge : cover property (@(posedge clk) rst_n && accept_hit && hit_state == ENT_IDLE && hit_merge);
  // A scrub that joins a line with at least 16 ops queued ahead of it
  c_pipe_scrub_collide : cover property (@(posedge clk) rst_n && accept_hit && req_kind == KIND_SCRUB &&
      hit_len >= 16);
  c_pipe_queue_64 : cover property (@(posedge clk) rst_n && accept_hit && req_kind == KIND_AMO && hit_len >= 63);
  c_pipe_fwrite_cancel : cover property (@(posedge clk) rst_n && mark_cancel);
  c_pipe_scrub_accept : cover property (@(posedge clk) rst_n && acc_valid && acc_kind == KIND_SCRUB);

  // --------------------------------------------------------------------------
  // Replay
  // --------------------------------------------------------------------------

  c_pipe_cas_fail : cover property (@(posedge clk) rst_n && s1_int && s1_op == OP_CAS && !alu_write && !s1_poison);
  c_pipe_amo_poison : cover property (@(posedge clk) rst_n && s1_amo && s1_poison && !cfg_ue_error);
  c_pipe_amo_slverr : cover property (@(posedge clk) rst_n && s1_amo && s1_poison && cfg_ue_error);
  c_pipe_pwrite_poisoned : cover property (@(posedge clk) rst_n && s1_pwrite && s1_poison);
  c_pipe_pwrite_corrected : cover property (@(posedge clk) rst_n && s1_pwrite && s1_corrected);
  c_pipe_fadd_forward : cover property (@(posedge clk) rst_n && fp_forward);

  // A context that asks to end in the cycle after its last FP result lands
  logic       fp_result_q;
  logic [1:0] fp_ctx_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fp_result_q <= 1'b0;
      fp_ctx_q    <= '0;
    end else begin
      fp_result_q <= fp_result;
      fp_ctx_q    <= fp_ctx;
    end
  end

  c_pipe_end_after_fadd : cover property (@(posedge clk) rst_n && fp_result_q && ctx_end_req[fp_ctx_q]);
  c_pipe_rsp_full : cover property (@(posedge clk) rst_n && !rsp_room);

  // --------------------------------------------------------------------------
  // End of a context and write-back
  // --------------------------------------------------------------------------

  c_pipe_yield : cover property (@(posedge clk) rst_n && end_any && end_more && !end_strict);
  c_pipe_strict_end : cover property (@(posedge clk) rst_n && end_any && end_strict && end_dirty);
  c_pipe_idle_expire : cover property (@(posedge clk) rst_n && idle_due && !wb_now);
  c_pipe_low_buffers : cover property (@(posedge clk) rst_n && buf_free_count < FREE_CNT_W'(BUF_LOW_MARK));
  c_pipe_reread : cover property (@(posedge clk) rst_n && reread_start);
  c_pipe_fill_to_ctx : cover property (@(posedge clk) rst_n && fill_to_ctx);
  c_pipe_ready_load : cover property (@(posedge clk) rst_n && ready_load);
  c_pipe_lone_fill : cover property (@(posedge clk) rst_n && lone_fill && !lone_scrub);
  c_pipe_contexts_full : cover property (@(posedge clk) rst_n && ctx_free == '0);
  c_pipe_buffer_two_writes : cover property (@(posedge clk) rst_n && (32'(buf_fill) + 32'(buf_merge) +
      32'(buf_save)) >= 2);

  // --------------------------------------------------------------------------
  // Resources and credits
  // --------------------------------------------------------------------------

  c_pipe_stall_entry : cover property (@(posedge clk) rst_n && trk_stall_entry);
  c_pipe_stall_buffer : cover property (@(posedge clk) rst_n && trk_stall_buf);
  // The intake holds every source back while the pool is empty, and the
  // write source while the write data store is empty
  c_pipe_pool_empty : cover property (@(posedge clk) rst_n && source_valid != '0 && !pool_slot_valid);
  c_pipe_store_empty : cover property (@(posedge clk) rst_n && write_source_valid && !store_valid);
  c_pipe_store_full_amo : cover property (@(posedge clk) rst_n && !store_valid && acc_valid && acc_kind == KIND_AMO);
  c_pipe_no_rd_credit : cover property (@(posedge clk) rst_n && sif_rd_valid && !sif_rd_credit_held);
  c_pipe_no_wr_credit : cover property (@(posedge clk) rst_n && sif_wr_valid && !sif_wr_credit_held);

  // --------------------------------------------------------------------------
  // Vector ops
  // --------------------------------------------------------------------------

  c_pipe_vec_limit : cover property (@(posedge clk) rst_n && vec_count == VEC_CNT_W'(VEC_STORE_MAX));
  c_pipe_vec_source_held : cover property (@(posedge clk) rst_n && vec_source_held);
  // A vector op executed as an FP add ahead of it on its line lands
  c_pipe_vec_behind_fadd : cover property (@(posedge clk) rst_n && s1_vec && fp_forward);
  c_pipe_vec_forward : cover property (@(posedge clk) rst_n && s1_vec && vec_forward);
  c_pipe_vec_poison : cover property (@(posedge clk) rst_n && s1_vec && s1_poison);

endmodule
