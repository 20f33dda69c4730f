// ============================================================================
// snd_pipe_chk.sv : bound checks of the line pipeline
// ============================================================================

module snd_pipe_chk #(
    parameter int ENTRY_W      = 7,
    parameter int BUF_W        = 6,
    parameter int ROB_W        = 7,
    parameter int SCH_ID_W     = 7,
    parameter int LINE_W       = 33,
    parameter int TAG_W        = 10,
    parameter int OPND_W       = 128,
    parameter int CONTEXTS     = 4,
    parameter int RSPQ_DEPTH   = 8,
    parameter int RSPQ_CNT_W   = 4,
    parameter int WRQ_DEPTH    = 4,
    parameter int READS_MAX    = 128,
    parameter int WSLOT_W      = 3,
    parameter int SCRUB_WAIT   = 15,
    parameter int SCRUB_WAIT_W = 4,
    parameter int CLASSES      = 4,
    parameter int CLASS_W      = 2,
    parameter int CLASS_DEPTH  = 4,
    parameter int CLASS_CNT_W  = 3
) (
    input logic                        clk,
    input logic                        rst_n,

    // Ports
    input logic                        amo_valid,
    input logic                        amo_ready,
    input logic [         CLASS_W-1:0] amo_class,
    input logic [         CLASSES-1:0] amo_pop,
    input logic                        rd_ready,
    input logic                        wr_ready,
    input logic                        scrub_ready,
    input logic                        wr_accept,
    input logic                        rob_wr_valid,
    input logic [           ROB_W-1:0] rob_wr_slot,
    input logic                        rob_wr_keep,
    input logic                        rob_back_valid,
    input logic [           ROB_W-1:0] rob_back_slot,
    input logic                        rsp_valid,
    input logic                        rsp_ready,
    input logic [           TAG_W-1:0] rsp_tag,
    input logic [          OPND_W-1:0] rsp_data,
    input logic [                 1:0] rsp_status,
    input logic [                 7:0] rsp_src,
    input logic [                 1:0] rsp_class,
    input logic                        err_valid,
    input logic                        acc_valid,
    input logic [                 2:0] acc_kind,
    input logic [           TAG_W-1:0] acc_ref,
    input logic [         CLASS_W-1:0] acc_class,
    input logic                        sch_rd_cmd_valid,
    input logic [          LINE_W-1:0] sch_rd_cmd_addr,
    input logic [        SCH_ID_W-1:0] sch_rd_cmd_id,
    input logic                        sch_wr_cmd_valid,
    input logic [          LINE_W-1:0] sch_wr_cmd_addr,
    input logic [        SCH_ID_W-1:0] sch_wr_cmd_id,
    input logic                        sch_rd_data_valid,
    input logic [        SCH_ID_W-1:0] sch_rd_data_id,
    input logic                        sch_wr_done_valid,
    input logic [        SCH_ID_W-1:0] sch_wr_done_id,

    // Internals
    input logic                        trk_rob_valid,
    input logic                        seq_rob_valid,
    input logic                        enc_out_valid,
    input logic                        enc_out_retain,
    input logic                        sif_wr_valid,
    input logic                        sif_wr_ready,
    input logic                        fill_valid,
    input logic [         ENTRY_W-1:0] fill_id,
    input logic                        dec_valid,
    input logic [         ENTRY_W-1:0] dec_entry,
    input logic                        lb_fill_valid,
    input logic [           BUF_W-1:0] lb_fill_buf,
    input logic                        lb_merge_valid,
    input logic [           BUF_W-1:0] lb_merge_buf,
    input logic                        lb_save_valid,
    input logic [           BUF_W-1:0] lb_save_buf,
    input logic                        fadd_in,
    input logic [                 1:0] fadd_in_ctx,
    input logic [         ENTRY_W-1:0] fadd_in_entry,
    input logic                        fadd_out,
    input logic [                 1:0] fadd_out_ctx,
    input logic [      2*CONTEXTS-1:0] ctx_state,
    input logic [CONTEXTS*ENTRY_W-1:0] ctx_entry,
    input logic [      RSPQ_CNT_W-1:0] rspq_count,
    input logic [         WSLOT_W-1:0] ws_free,

    // Retained line cache
    input logic                        trk_rd_valid,
    input logic                        trk_rd_ready,
    input logic [        SCH_ID_W-1:0] trk_rd_id,
    input logic                        lk_take,
    input logic [        SCH_ID_W-1:0] lk_id,
    input logic                        held_take,
    input logic                        srv_valid,
    input logic                        retain_rd_valid,

    // Repair of a patrol fill from the retained line cache
    input logic [                 1:0] dec_status,
    input logic                        dec_patrol,
    input logic                        check_valid,
    input logic                        held_valid,
    input logic                        repair_valid,
    input logic                        lb_fill_dirty,
    input logic [        CONTEXTS-1:0] ln_valid,
    input logic [        CONTEXTS-1:0] ln_dirty,
    input logic                        ret_repair_valid,
    input logic [                 1:0] err_status,
    input logic                        err_patrol,

    // Source choice
    input logic [                 3:0] src_elig,
    input logic [    SCRUB_WAIT_W-1:0] src_scrub_wait,
    input logic [                 3:0] src_grant,

    // Class intakes and the LINES wait
    input logic [         CLASSES-1:0] cls_valid,
    input logic [         CLASSES-1:0] cls_elig,
    input logic [         CLASSES-1:0] cls_grant,
    input logic [         CLASS_W-1:0] cls_index,
    input logic [CLASSES*CLASS_CNT_W-1:0] cls_count,
    input logic [         CLASSES-1:0] cls_wait_lines,
    input logic [         CLASSES-1:0] cls_wait_vec,
    input logic [         CLASSES-1:0] lines_room,
    input logic                        stall_lines,
    input logic                        pool_slot_valid
);

  localparam int KIND_READ = 0;
  localparam int KIND_PWRITE = 1;
  localparam int KIND_FWRITE = 2;
  localparam int KIND_AMO = 3;
  localparam int CTX_RUN = 2;
  localparam int DECODER_LATENCY = 3;
  localparam int DEC_UE = 2;

  // --------------------------------------------------------------------------
  // Reset and handshakes
  // --------------------------------------------------------------------------

  a_reset_quiet : assert property (@(posedge clk) !rst_n |-> !amo_ready && !rd_ready && !wr_ready && !scrub_ready &&
      !rsp_valid && !rob_wr_valid && !rob_wr_keep && !rob_back_valid && !err_valid && !acc_valid && !wr_accept &&
      !sch_rd_cmd_valid && !sch_wr_cmd_valid)
  else $error("snd_pipe_chk %m: ready or valid high in reset");

  a_rsp_hold : assert property (@(posedge clk) disable iff (!rst_n)
      rsp_valid && !rsp_ready |=> rsp_valid && $stable(rsp_tag) && $stable(rsp_data) && $stable(rsp_status) &&
      $stable(rsp_src) && $stable(rsp_class))
  else $error("snd_pipe_chk %m: response changed before it was taken");

  // The atomic ready is the room of the class on amo_class, so it is known
  // only with a request
  a_known : assert property (@(posedge clk) disable iff (!rst_n)
      !$isunknown({amo_valid, rd_ready, wr_ready, scrub_ready, rsp_valid, rob_wr_valid, rob_wr_keep, rob_back_valid,
      err_valid, acc_valid, wr_accept}) && (!amo_valid || !$isunknown({amo_class, amo_ready})))
  else $error("snd_pipe_chk %m: unknown ready or valid");

  a_wr_accept : assert property (@(posedge clk) disable iff (!rst_n)
      wr_accept == (acc_valid && (acc_kind == KIND_PWRITE || acc_kind == KIND_FWRITE)))
  else $error("snd_pipe_chk %m: wr_accept without an accepted write, or missing");

  // --------------------------------------------------------------------------
  // Shared ports inside
  // --------------------------------------------------------------------------

  a_rob_one : assert property (@(posedge clk) disable iff (!rst_n) !(trk_rob_valid && seq_rob_valid))
  else $error("snd_pipe_chk %m: lone fill and replayed read write the reorder buffer in one cycle");

  a_fill_merge_bank : assert property (@(posedge clk) disable iff (!rst_n)
      !(lb_fill_valid && lb_merge_valid && (lb_fill_buf[0] == lb_merge_buf[0])))
  else $error("snd_pipe_chk %m: merge in the bank the fill writes");

  a_fill_save_bank : assert property (@(posedge clk) disable iff (!rst_n)
      !(lb_fill_valid && lb_save_valid && (lb_fill_buf[0] == lb_save_buf[0])))
  else $error("snd_pipe_chk %m: save in the bank the fill writes");

  a_merge_save_bank : assert property (@(posedge clk) disable iff (!rst_n)
      !(lb_merge_valid && lb_save_valid && (lb_merge_buf[0] == lb_save_buf[0])))
  else $error("snd_pipe_chk %m: merge and save in one bank");

  // --------------------------------------------------------------------------
  // Source choice
  // --------------------------------------------------------------------------

  // The grant is registered from the next values of its inputs. It must
  // equal a round-robin choice among the sources eligible now, with the
  // scrubber held back until no other source is ready or its wait is over.
  localparam int SRC_SCRUB = 3;
  localparam logic [SCRUB_WAIT_W-1:0] SCRUB_TURN = SCRUB_WAIT_W'(SCRUB_WAIT);

  wire       src_others = (src_elig[2:0] != '0);
  wire [3:0] src_req = src_elig & ~((src_others && (src_scrub_wait != SCRUB_TURN)) ? 4'b1000 : 4'b0000);

  logic [1:0] src_last_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) src_last_q <= 2'(SRC_SCRUB);
    else if (src_req != '0) begin
      for (int i = 0; i < 4; i++) begin
        if (src_grant[i]) src_last_q <= 2'(i);
      end
    end
  end

  function automatic logic [3:0] rr_choice(input logic [1:0] last, input logic [3:0] req);
    for (int k = 1; k <= 4; k++) begin
      if (req[2'(last+k)]) return 4'b0001 << 2'(last + k);
    end
    return '0;
  endfunction

  a_src_grant : assert property (@(posedge clk) disable iff (!rst_n) src_grant == rr_choice(src_last_q, src_req))
  else $error("snd_pipe_chk %m: source grant %b, round robin after %0d over %b gives %b", $sampled(src_grant),
              $sampled(src_last_q), $sampled(src_req), rr_choice($sampled(src_last_q), $sampled(src_req)));

  // --------------------------------------------------------------------------
  // Class intakes
  // --------------------------------------------------------------------------

  localparam int SRC_AMO = 0;

  // The port counts the places of each class, taken at a request and given
  // back by amo_pop, and never offers a request to a class without one. The
  // count must equal the intake's occupancy plus the place being given back.
  a_class_room : assert property (@(posedge clk) disable iff (!rst_n) amo_valid |-> amo_ready)
  else $error("snd_pipe_chk %m: atomic of class %0d offered to a full class intake", $sampled(amo_class));

  int  cls_places[CLASSES];
  logic [CLASSES-1:0] cls_accepted_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      foreach (cls_places[c]) cls_places[c] = 0;
      cls_accepted_q <= '0;
    end else begin
      for (int c = 0; c < CLASSES; c++) begin
        if (cls_places[c] != int'(cls_count[c*CLASS_CNT_W+:CLASS_CNT_W]) + int'(amo_pop[c])) begin
          $error("snd_pipe_chk %m: class %0d holds %0d places, its intake %0d requests and %0d given back", c,
                 cls_places[c], cls_count[c*CLASS_CNT_W+:CLASS_CNT_W], amo_pop[c]);
        end
        if (cls_places[c] > CLASS_DEPTH) $error("snd_pipe_chk %m: class %0d over its %0d places", c, CLASS_DEPTH);
        cls_places[c] += int'(amo_valid && amo_ready && (amo_class == c)) - int'(amo_pop[c]);
      end
      cls_accepted_q <= (acc_valid && (acc_kind == KIND_AMO)) ? (CLASSES'(1) << acc_class) : '0;
    end
  end

  // A place is given back in the cycle after its atomic was accepted
  a_class_pop : assert property (@(posedge clk) disable iff (!rst_n) amo_pop == cls_accepted_q)
  else $error("snd_pipe_chk %m: places given back %b, atomics of classes %b accepted in the cycle before",
              $sampled(amo_pop), $sampled(cls_accepted_q));

  // The class grant is registered from next values like the source grant.
  // Whenever the atomic source is shown it must be the round-robin choice,
  // after the class shown last, among the classes eligible now.
  logic [CLASS_W-1:0] cls_last_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) cls_last_q <= CLASS_W'(CLASSES - 1);
    else if (src_grant[SRC_AMO]) cls_last_q <= cls_index;
  end

  function automatic logic [CLASSES-1:0] rr_class(input logic [CLASS_W-1:0] last, input logic [CLASSES-1:0] req);
    for (int k = 1; k <= CLASSES; k++) begin
      if (req[CLASS_W'(last+k)]) return CLASSES'(1) << CLASS_W'(last + k);
    end
    return '0;
  endfunction

  a_class_grant : assert property (@(posedge clk) disable iff (!rst_n)
      src_grant[SRC_AMO] |-> (cls_grant == rr_class(cls_last_q, cls_elig)) && (cls_grant == (CLASSES'(1) << cls_index)))
  else $error("snd_pipe_chk %m: class grant %b index %0d, round robin after %0d over %b gives %b", $sampled(cls_grant),
              $sampled(cls_index), $sampled(cls_last_q), $sampled(cls_elig), rr_class($sampled(cls_last_q),
              $sampled(cls_elig)));

  // The atomic source is eligible exactly when one of its classes is, so a
  // class that waits holds back no other
  a_class_elig : assert property (@(posedge clk) disable iff (!rst_n)
      src_elig[SRC_AMO] == ((cls_elig != '0) && pool_slot_valid))
  else $error("snd_pipe_chk %m: classes eligible %b, pool slot %b, atomic source eligible %b", $sampled(cls_elig),
              $sampled(pool_slot_valid), $sampled(src_elig[SRC_AMO]));

  // A class refused at its LINES limit waits from the next cycle on, and
  // goes back in the cycle after its class has room
  a_lines_refused : assert property (@(posedge clk) disable iff (!rst_n) stall_lines |-> !acc_valid && src_grant[SRC_AMO])
  else $error("snd_pipe_chk %m: request accepted although refused at the LINES limit");

  a_lines_wait : assert property (@(posedge clk) disable iff (!rst_n)
      stall_lines |=> cls_wait_lines[$past(cls_index)])
  else $error("snd_pipe_chk %m: class %0d refused at its LINES limit does not wait", $past(cls_index));

  for (genvar g = 0; g < CLASSES; g++) begin : g_lines_release
    a_lines_release : assert property (@(posedge clk) disable iff (!rst_n)
        cls_wait_lines[g] |-> ##1 (cls_wait_lines[g] == !$past(lines_room[g])))
    else $error("snd_pipe_chk %m: class %0d LINES wait %b with room %b in the cycle before", g,
                $sampled(cls_wait_lines[g]), $past(lines_room[g]));

    // A vector op refused at the store limit holds back its own class only
    a_vec_own_class : assert property (@(posedge clk) disable iff (!rst_n)
        cls_wait_vec[g] |-> !(src_grant[SRC_AMO] && cls_grant[g]))
    else $error("snd_pipe_chk %m: class %0d shown while its vector op waits for the store", g);
  end

  a_rspq_room : assert property (@(posedge clk) disable iff (!rst_n) rspq_count <= RSPQ_DEPTH)
  else $error("snd_pipe_chk %m: response queue overflow, %0d entries", rspq_count);

  a_write_slots : assert property (@(posedge clk) disable iff (!rst_n) ws_free <= WRQ_DEPTH)
  else $error("snd_pipe_chk %m: write-out slot count %0d above the queue depth", ws_free);

  a_write_ready : assert property (@(posedge clk) disable iff (!rst_n) sif_wr_valid |-> sif_wr_ready)
  else $error("snd_pipe_chk %m: encoded line offered to a full write-out queue");

  a_write_kind : assert property (@(posedge clk) disable iff (!rst_n)
      sif_wr_valid == (enc_out_valid && !enc_out_retain))
  else $error("snd_pipe_chk %m: retain write offered to the scheduler interface, or a write-back held back");

  // --------------------------------------------------------------------------
  // Decoder timing and the entry it carries
  // --------------------------------------------------------------------------

  logic [ENTRY_W-1:0] dec_id_q[$];
  int                 dec_cycle_q[$];
  int                 cycle;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dec_id_q.delete();
      dec_cycle_q.delete();
      cycle = 0;
    end else begin
      cycle++;
      if (dec_valid) begin
        if (dec_id_q.size() == 0 || dec_entry != dec_id_q[0] || cycle - dec_cycle_q[0] != DECODER_LATENCY) begin
          $error("snd_pipe_chk %m: decoder output for entry %0d out of step with its input", dec_entry);
        end
        if (dec_id_q.size() != 0) begin
          void'(dec_id_q.pop_front());
          void'(dec_cycle_q.pop_front());
        end
      end
      if (fill_valid) begin
        dec_id_q.push_back(fill_id);
        dec_cycle_q.push_back(cycle);
      end
    end
  end

  // --------------------------------------------------------------------------
  // Every accepted read and atomic leaves exactly once
  // --------------------------------------------------------------------------

  bit rob_open[int];
  bit tag_open[int];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rob_open.delete();
      tag_open.delete();
    end else begin
      if (rob_wr_valid) begin
        if (!rob_open.exists(rob_wr_slot)) $error("snd_pipe_chk %m: read data for slot %0d not outstanding", rob_wr_slot);
        rob_open.delete(rob_wr_slot);
      end
      if (rsp_valid && rsp_ready) begin
        if (!tag_open.exists(rsp_tag)) $error("snd_pipe_chk %m: response for tag %0d not outstanding", rsp_tag);
        tag_open.delete(rsp_tag);
      end
      if (acc_valid && acc_kind == KIND_READ) begin
        if (rob_open.exists(acc_ref)) $error("snd_pipe_chk %m: slot %0d accepted while outstanding", acc_ref);
        rob_open[acc_ref] = 1;
      end
      if (acc_valid && acc_kind == KIND_AMO) begin
        if (tag_open.exists(acc_ref)) $error("snd_pipe_chk %m: tag %0d accepted while outstanding", acc_ref);
        tag_open[acc_ref] = 1;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Reorder slots kept for a held line
  // --------------------------------------------------------------------------

  // A slot is kept only by the lone fill written to it, and read back once,
  // after that write and while it is kept
  a_keep_write : assert property (@(posedge clk) disable iff (!rst_n) rob_wr_keep |-> rob_wr_valid)
  else $error("snd_pipe_chk %m: reorder slot kept without a write");

  bit rob_kept[int];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rob_kept.delete();
    end else begin
      if (rob_back_valid) begin
        if (!rob_kept.exists(rob_back_slot)) begin
          $error("snd_pipe_chk %m: read-back of reorder slot %0d, which is not kept", rob_back_slot);
        end
        rob_kept.delete(rob_back_slot);
      end
      if (rob_wr_valid && rob_wr_keep) begin
        if (rob_kept.exists(rob_wr_slot)) $error("snd_pipe_chk %m: reorder slot %0d kept twice", rob_wr_slot);
        rob_kept[rob_wr_slot] = 1;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Never two DRAM operations for one line. Read and write ids are apart,
  // because their returns come on channels of their own.
  // --------------------------------------------------------------------------

  logic [LINE_W-1:0] line_of_rd_id[int];
  logic [LINE_W-1:0] line_of_wr_id[int];
  bit                line_busy[logic [LINE_W-1:0]];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line_of_rd_id.delete();
      line_of_wr_id.delete();
      line_busy.delete();
    end else begin
      if (sch_rd_data_valid) begin
        if (!line_of_rd_id.exists(sch_rd_data_id)) $error("snd_pipe_chk %m: read data for idle id %0d", sch_rd_data_id);
        else begin
          line_busy.delete(line_of_rd_id[sch_rd_data_id]);
          line_of_rd_id.delete(sch_rd_data_id);
        end
      end
      if (sch_wr_done_valid) begin
        if (!line_of_wr_id.exists(sch_wr_done_id)) $error("snd_pipe_chk %m: completion for idle id %0d", sch_wr_done_id);
        else begin
          line_busy.delete(line_of_wr_id[sch_wr_done_id]);
          line_of_wr_id.delete(sch_wr_done_id);
        end
      end
      if (sch_rd_cmd_valid) begin
        if (line_busy.exists(sch_rd_cmd_addr) || line_of_rd_id.exists(sch_rd_cmd_id)) begin
          $error("snd_pipe_chk %m: read of line %h or id %0d with an operation outstanding", sch_rd_cmd_addr,
                 sch_rd_cmd_id);
        end
        line_busy[sch_rd_cmd_addr]   = 1;
        line_of_rd_id[sch_rd_cmd_id] = sch_rd_cmd_addr;
      end
      if (sch_wr_cmd_valid) begin
        if (line_busy.exists(sch_wr_cmd_addr) || line_of_wr_id.exists(sch_wr_cmd_id)) begin
          $error("snd_pipe_chk %m: write of line %h or id %0d with an operation outstanding", sch_wr_cmd_addr,
                 sch_wr_cmd_id);
        end
        line_busy[sch_wr_cmd_addr]   = 1;
        line_of_wr_id[sch_wr_cmd_id] = sch_wr_cmd_addr;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Reads served by the retained line cache
  // --------------------------------------------------------------------------

  // The served codeword queue itself is checked by snd_sched_if_chk. A held
  // read is served without a store read.
  a_srv_store_cycle : assert property (@(posedge clk) disable iff (!rst_n) srv_valid == retain_rd_valid)
  else $error("snd_pipe_chk %m: served codeword and store read out of step");

  // Every read handed to the scheduler interface leaves it once, either as
  // a command or served by the cache or from its reorder slot, and never
  // twice. A served codeword reaches the decoder within one cycle for each
  // DRAM read outstanding in its lookup cycle.
  bit rd_wanted[int];
  int srv_deadline[int];
  int reads_out;
  int srv_cycle;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_wanted.delete();
      srv_deadline.delete();
      reads_out = 0;
      srv_cycle = 0;
    end else begin
      srv_cycle++;
      if (fill_valid && !sch_rd_data_valid) begin
        if (!srv_deadline.exists(fill_id)) begin
          $error("snd_pipe_chk %m: served codeword for entry %0d that was not served", fill_id);
        end else begin
          if (srv_cycle > srv_deadline[fill_id]) begin
            $error("snd_pipe_chk %m: served codeword for entry %0d entered the decoder %0d cycles past its bound",
                   fill_id, srv_cycle - srv_deadline[fill_id]);
          end
          srv_deadline.delete(fill_id);
        end
      end
      if (trk_rd_valid && trk_rd_ready) begin
        if (rd_wanted.exists(trk_rd_id)) $error("snd_pipe_chk %m: read of entry %0d handed over twice", trk_rd_id);
        rd_wanted[trk_rd_id] = 1;
      end
      if (lk_take || held_take) begin
        if (!rd_wanted.exists(lk_id)) $error("snd_pipe_chk %m: served read for entry %0d that wants none", lk_id);
        if (srv_deadline.exists(lk_id)) $error("snd_pipe_chk %m: entry %0d served twice", lk_id);
        if (lk_take && held_take) $error("snd_pipe_chk %m: read of entry %0d served twice in one cycle", lk_id);
        rd_wanted.delete(lk_id);
        srv_deadline[lk_id] = srv_cycle + 1 + ((reads_out + sch_rd_cmd_valid < READS_MAX) ?
            reads_out + sch_rd_cmd_valid : READS_MAX - 1);
      end
      if (sch_rd_cmd_valid) begin
        if (!rd_wanted.exists(sch_rd_cmd_id)) begin
          $error("snd_pipe_chk %m: read command for entry %0d that wants none or was served", sch_rd_cmd_id);
        end
        rd_wanted.delete(sch_rd_cmd_id);
      end
      reads_out += int'(sch_rd_cmd_valid) - int'(sch_rd_data_valid);
    end
  end

  // --------------------------------------------------------------------------
  // Repair of a patrol fill from the retained line cache
  // --------------------------------------------------------------------------

  // The cache is asked only about a patrol fill, one cycle before it leaves
  // the decoder, and a repair needs its answer and an uncorrectable status
  a_check_patrol : assert property (@(posedge clk) disable iff (!rst_n) check_valid |=> dec_valid && dec_patrol)
  else $error("snd_pipe_chk %m: patrol check without a patrol fill leaving the decoder after it");

  a_held_checked : assert property (@(posedge clk) disable iff (!rst_n) held_valid |-> $past(check_valid))
  else $error("snd_pipe_chk %m: cache answer without a patrol check");

  a_repair_fill : assert property (@(posedge clk) disable iff (!rst_n)
      repair_valid == (held_valid && dec_valid && dec_patrol && (dec_status == DEC_UE)))
  else $error("snd_pipe_chk %m: repair %b for a fill with status %0d, patrol %b, held %b", repair_valid, dec_status,
      dec_patrol, held_valid);

  // The repaired line is dirty wherever it goes, so that the normal
  // write-back takes it to DRAM
  a_repair_dirty : assert property (@(posedge clk) disable iff (!rst_n)
      repair_valid |-> (lb_fill_valid && lb_fill_dirty) || ((ln_valid & ln_dirty) != '0))
  else $error("snd_pipe_chk %m: repaired patrol fill of entry %0d is not dirty", dec_entry);

  a_repair_shown : assert property (@(posedge clk) disable iff (!rst_n) ret_repair_valid == $past(repair_valid))
  else $error("snd_pipe_chk %m: repair shown %b, repair in the cycle before %b", ret_repair_valid, $past(repair_valid));

  a_repair_event : assert property (@(posedge clk) disable iff (!rst_n)
      ret_repair_valid |-> err_valid && err_patrol && (err_status == DEC_UE))
  else $error("snd_pipe_chk %m: repair shown without its uncorrectable patrol event");

  // --------------------------------------------------------------------------
  // An FP result lands in the context and line that issued it
  // --------------------------------------------------------------------------

  logic [ENTRY_W+1:0] fadd_q[$];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fadd_q.delete();
    end else begin
      if (fadd_out) begin
        if (fadd_q.size() == 0) begin
          $error("snd_pipe_chk %m: FP result with no add in flight");
        end else begin
          logic [ENTRY_W+1:0] issued;
          issued = fadd_q.pop_front();
          if (fadd_out_ctx != issued[1:0]) $error("snd_pipe_chk %m: FP result for context %0d lands in context %0d",
                                                  issued[1:0], fadd_out_ctx);
          if (ctx_state[2*issued[1:0]+:2] != CTX_RUN ||
              ctx_entry[ENTRY_W*issued[1:0]+:ENTRY_W] != issued[ENTRY_W+1:2]) begin
            $error("snd_pipe_chk %m: context %0d left entry %0d before its FP result", issued[1:0],
                   issued[ENTRY_W+1:2]);
          end
        end
      end
      if (fadd_in) fadd_q.push_back({fadd_in_entry, fadd_in_ctx});
    end
  end

endmodule
