// ============================================================================
// snd_hazard_tracker_chk.sv : bound checks of entries, buffers and contexts
// ============================================================================

module snd_hazard_tracker_chk #(
    parameter int ENTRIES    = 128,
    parameter int ENTRY_W    = 7,
    parameter int BUFFERS    = 64,
    parameter int BUF_W      = 6,
    parameter int FREE_CNT_W = 7,
    parameter int WP_SLOTS   = 128,
    parameter int WP_W       = 7,
    parameter int SLOT_W     = 9,
    parameter int LINE_W     = 33,
    parameter int CONTEXTS   = 4,
    parameter int CLASSES    = 4,
    parameter int CLASS_W    = 2,
    parameter int CNT_W      = 8,
    parameter int LIMIT_W    = 8,
    parameter int ROB_W      = 7
) (
    input logic                        clk,
    input logic                        rst_n,
    input logic                        req_valid,
    input logic [         ENTRIES-1:0] hit_v,
    input logic [                 2:0] ent_state    [0:ENTRIES-1],
    input logic [                 1:0] ent_ctx      [0:ENTRIES-1],
    input logic [         ENTRIES-1:0] ent_has_buf,
    input logic [           BUF_W-1:0] ent_buf      [0:ENTRIES-1],
    input logic [         BUFFERS-1:0] buf_free,
    input logic [      FREE_CNT_W-1:0] buf_free_cnt,
    input logic [                 1:0] bank_has,
    input logic [           BUF_W-1:0] pick0,
    input logic [           BUF_W-1:0] pick1,
    input logic [         BUFFERS-1:0] alloc_mask,
    input logic [         BUFFERS-1:0] rel_mask,
    input logic [      2*CONTEXTS-1:0] seq_state,
    input logic [CONTEXTS*ENTRY_W-1:0] seq_entry,
    input logic [        CONTEXTS-1:0] ld_valid,
    input logic [        CONTEXTS-1:0] ln_valid,
    input logic [        CONTEXTS-1:0] end_grant,
    input logic [        CONTEXTS-1:0] enc_take,
    input logic [          LINE_W-1:0] ent_line     [0:ENTRIES-1],
    input logic [            WP_W-1:0] ent_wp       [0:ENTRIES-1],
    input logic [        WP_SLOTS-1:0] wp_busy,
    input logic [          LINE_W-1:0] wp_line      [0:WP_SLOTS-1],
    input logic                        wp_end_take,
    input logic [            WP_W-1:0] wp_end_slot,
    input logic                        wp_idle_take,
    input logic [            WP_W-1:0] wp_idle_slot,
    input logic                        done_valid,
    input logic [            WP_W-1:0] done_id,
    input logic                        ready_valid,
    input logic [         ENTRY_W-1:0] ready_entry,
    input logic [          LINE_W-1:0] ready_line,
    input logic [           BUF_W-1:0] ready_buf,
    input logic [          SLOT_W-1:0] ready_head,
    input logic [          SLOT_W-1:0] ent_head     [0:ENTRIES-1],

    // LINES limit
    input logic                        cfg_admit_enable,
    input logic [ CLASSES*LIMIT_W-1:0] cfg_limit_lines,
    input logic [           2:0]       req_kind,
    input logic [         CLASS_W-1:0] req_class,
    input logic                        hit,
    input logic                        go,
    input logic                        stall_lines,
    input logic [   CLASSES*CNT_W-1:0] class_count,

    // Lines held in their reorder slots
    input logic [           ROB_W-1:0] ent_rob      [0:ENTRIES-1],
    input logic [         ENTRIES-1:0] ent_held,
    input logic [         ENTRY_W-1:0] entry_s1,
    input logic                        dec_valid,
    input logic [         ENTRY_W-1:0] dec_entry,
    input logic [                 1:0] dec_status,
    input logic                        lone_s3,
    input logic                        to_ctx_s3,
    input logic                        rob_valid,
    input logic                        rob_keep,
    input logic                        back_valid,
    input logic [           ROB_W-1:0] back_slot,
    input logic                        back_take,
    input logic                        lb_fill_valid,
    input logic [           BUF_W-1:0] lb_fill_buf,
    input logic                        lb_fill_poison,
    input logic                        lb_fill_dirty,
    input logic                        lb_fill_corrected,
    input logic                        err_valid
);

  localparam int ENT_FREE = 0;
  localparam int ENT_READY = 2;
  localparam int ENT_RUN = 3;
  localparam int ENT_WB_WAIT = 5;
  localparam int CTX_FREE = 0;
  localparam int CTX_WAIT = 1;
  localparam int CTX_RUN = 2;
  localparam int CTX_WB = 3;

  // One entry per line
  a_cam_unique : assert property (@(posedge clk) disable iff (!rst_n) req_valid |-> $onehot0(hit_v))
  else $error("snd_hazard_tracker_chk %m: a line held by two entries");

  // No request in the first cycle after reset. The vector store count's room
  // flag is read only with a request, and the proof of mutant M62 relies on it.
  a_no_req_after_reset : assert property (@(posedge clk) $rose(rst_n) |-> !req_valid)
  else $error("snd_hazard_tracker_chk %m: a request in the first cycle after reset");

  // Buffers are allocated free and released held
  a_alloc_free : assert property (@(posedge clk) disable iff (!rst_n) (alloc_mask & ~buf_free) == '0)
  else $error("snd_hazard_tracker_chk %m: buffer %h allocated while held", alloc_mask & ~buf_free);

  a_release_held : assert property (@(posedge clk) disable iff (!rst_n) (rel_mask & buf_free) == '0)
  else $error("snd_hazard_tracker_chk %m: buffer %h released while free", rel_mask & buf_free);

  // The registered pick of each bank is its lowest free buffer
  function automatic logic [BUF_W:0] lowest_free(input logic [BUFFERS-1:0] free, input int bank);
    for (int b = bank; b < BUFFERS; b += 2) begin
      if (free[b]) return {1'b1, BUF_W'(b)};
    end
    return '0;
  endfunction

  wire [BUF_W:0] low0 = lowest_free(buf_free, 0);
  wire [BUF_W:0] low1 = lowest_free(buf_free, 1);

  a_pick_first : assert property (@(posedge clk) disable iff (!rst_n)
      (bank_has == {low1[BUF_W], low0[BUF_W]}) && (!low0[BUF_W] || (pick0 == low0[BUF_W-1:0])) &&
      (!low1[BUF_W] || (pick1 == low1[BUF_W-1:0])))
  else $error("snd_hazard_tracker_chk %m: picks %0d and %0d with free banks %b, lowest free %0d and %0d",
              $sampled(pick0), $sampled(pick1), $sampled(bank_has), $sampled(low0[BUF_W-1:0]),
              $sampled(low1[BUF_W-1:0]));

  // The free-buffer count trails the free mask by one cycle. The mask of
  // the cycle before is kept in a register with the design's asynchronous
  // reset, because $past would see the mask from before a reset edge.
  logic [BUFFERS-1:0] buf_free_d;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) buf_free_d <= '1;
    else buf_free_d <= buf_free;
  end

  a_free_count : assert property (@(posedge clk) disable iff (!rst_n) $countones(buf_free_d) == buf_free_cnt)
  else $error("snd_hazard_tracker_chk %m: free buffer count %0d, %0d free a cycle ago", buf_free_cnt,
              $countones(buf_free_d));

  // Write-pending slots are taken free, two at most and never the same one
  a_wp_take_free : assert property (@(posedge clk) disable iff (!rst_n)
      (!wp_end_take || !wp_busy[wp_end_slot]) && (!wp_idle_take || !wp_busy[wp_idle_slot]) &&
      !(wp_end_take && wp_idle_take && (wp_end_slot == wp_idle_slot)))
  else $error("snd_hazard_tracker_chk %m: write-pending slot taken while busy, or twice");

  // The READY candidate taken with its pick agrees with its entry
  a_ready_cand : assert property (@(posedge clk) disable iff (!rst_n)
      ready_valid |-> (ent_state[ready_entry] == ENT_READY) && (ready_line == ent_line[ready_entry]) &&
      (ready_buf == ent_buf[ready_entry]) && (ready_head == ent_head[ready_entry]))
  else $error("snd_hazard_tracker_chk %m: READY candidate %0d out of date", ready_entry);

  // An atomic allocates an entry only while its class holds fewer than its
  // LINES limit, by the register values of its cycle, and a request that
  // joins an entry is never refused for LINES
  localparam int KIND_AMO = 3;

  wire [CNT_W-1:0] req_count = class_count[req_class*CNT_W+:CNT_W];
  wire [LIMIT_W-1:0] req_limit = cfg_limit_lines[req_class*LIMIT_W+:LIMIT_W];

  a_lines_limit : assert property (@(posedge clk) disable iff (!rst_n)
      go && !hit && (req_kind == KIND_AMO) && cfg_admit_enable |-> req_count < req_limit)
  else $error("snd_hazard_tracker_chk %m: class %0d allocates an entry holding %0d of its %0d", $sampled(req_class),
              $sampled(req_count), $sampled(req_limit));

  a_lines_stall : assert property (@(posedge clk) disable iff (!rst_n)
      stall_lines == (req_valid && !hit && (req_kind == KIND_AMO) && cfg_admit_enable && (req_count >= req_limit)))
  else $error("snd_hazard_tracker_chk %m: LINES refusal %b for class %0d holding %0d of %0d, hit %b",
              $sampled(stall_lines), $sampled(req_class), $sampled(req_count), $sampled(req_limit), $sampled(hit));

  // A class count rises only by the allocation of an atomic of the class
  logic [CLASSES-1:0] class_alloc_d;
  logic [CLASSES*CNT_W-1:0] class_count_d;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      class_alloc_d <= '0;
      class_count_d <= '0;
    end else begin
      class_alloc_d <= (go && !hit && (req_kind == KIND_AMO)) ? (CLASSES'(1) << req_class) : '0;
      class_count_d <= class_count;
    end
  end

  for (genvar g = 0; g < CLASSES; g++) begin : g_class_rise
    a_class_rise : assert property (@(posedge clk) disable iff (!rst_n)
        class_count[g*CNT_W+:CNT_W] <= class_count_d[g*CNT_W+:CNT_W] + CNT_W'(class_alloc_d[g]))
    else $error("snd_hazard_tracker_chk %m: class %0d count rose from %0d to %0d without its allocation", g,
                $sampled(class_count_d[g*CNT_W+:CNT_W]), $sampled(class_count[g*CNT_W+:CNT_W]));
  end

  // A lone read's line is kept in its reorder slot only with its own write
  // there
  a_keep_rob : assert property (@(posedge clk) disable iff (!rst_n) rob_keep |-> rob_valid)
  else $error("snd_hazard_tracker_chk %m: reorder slot kept without a lone fill written to it");

  // The read-back of a held line is asked in decoder stage 1 of its fill,
  // from the entry's own slot, and its data is taken two cycles later as
  // the fill leaves the decoder
  localparam int DEC_CLEAN = 0;

  a_back_slot : assert property (@(posedge clk) disable iff (!rst_n)
      back_valid |-> ent_held[entry_s1] && (back_slot == ent_rob[entry_s1]))
  else $error("snd_hazard_tracker_chk %m: read-back of slot %0d for entry %0d, held %b, its slot %0d",
              $sampled(back_slot), $sampled(entry_s1), $sampled(ent_held[entry_s1]), $sampled(ent_rob[entry_s1]));

  a_back_stage : assert property (@(posedge clk) disable iff (!rst_n) back_valid |-> ##2 back_take)
  else $error("snd_hazard_tracker_chk %m: read-back asked without its held fill two cycles later");

  a_back_asked : assert property (@(posedge clk) disable iff (!rst_n) back_take |-> $past(back_valid, 2))
  else $error("snd_hazard_tracker_chk %m: held fill of entry %0d leaves the decoder without a read-back",
              $sampled(dec_entry));

  // A held fill is never lone and never goes to the reorder buffer or a
  // context. It decodes clean, with no error event, and goes to its buffer
  // dirty, corrected and not poisoned.
  a_held_fill : assert property (@(posedge clk) disable iff (!rst_n)
      back_take |-> dec_valid && ent_held[dec_entry] && !lone_s3 && !rob_valid && !to_ctx_s3 &&
      (dec_status == DEC_CLEAN) && lb_fill_valid && (lb_fill_buf == ent_buf[dec_entry]) && lb_fill_dirty &&
      lb_fill_corrected && !lb_fill_poison)
  else $error("snd_hazard_tracker_chk %m: held fill of entry %0d, status %0d, lone %b, to the reorder buffer %b",
              $sampled(dec_entry), $sampled(dec_status), $sampled(lone_s3), $sampled(rob_valid));

  a_held_no_event : assert property (@(posedge clk) disable iff (!rst_n) back_take |=> !err_valid)
  else $error("snd_hazard_tracker_chk %m: error event for a held fill");

  // Context handover
  generate
    for (genvar c = 0; c < CONTEXTS; c++) begin : g_ctx
      wire [1:0] state = seq_state[2*c+:2];
      // A context is loaded free, or in the cycle the encoder takes its line
      a_load_free : assert property (@(posedge clk) disable iff (!rst_n)
          ld_valid[c] |-> (state == CTX_FREE) || ((state == CTX_WB) && enc_take[c]))
      else $error("snd_hazard_tracker_chk %m: context %0d loaded while busy", c);
      a_line_waits : assert property (@(posedge clk) disable iff (!rst_n)
          ln_valid[c] |-> (state == CTX_WAIT) || (ld_valid[c] && ((state == CTX_FREE) || (state == CTX_WB))))
      else $error("snd_hazard_tracker_chk %m: line arrives in context %0d that does not wait for one", c);
      a_end_run : assert property (@(posedge clk) disable iff (!rst_n) end_grant[c] |-> state == CTX_RUN)
      else $error("snd_hazard_tracker_chk %m: context %0d ends outside RUN", c);
      a_take_wb : assert property (@(posedge clk) disable iff (!rst_n) enc_take[c] |-> state == CTX_WB)
      else $error("snd_hazard_tracker_chk %m: context %0d encoded outside WB", c);
    end
  endgenerate

  // Entries in RUN and their contexts agree, every buffer has one owner,
  // every WB_WAIT entry waits on a busy write-pending slot of its own line,
  // and a line is in the write-pending table once at most
  always @(posedge clk) begin
    if (rst_n) begin
      bit [BUFFERS-1:0] owned;
      bit               wp_seen[logic [LINE_W-1:0]];
      owned = '0;
      wp_seen.delete();

      // A write completes a busy slot. This is checked here rather than by an
      // assertion, because a completion driven as reset asserts meets slots
      // already cleared by the asynchronous reset.
      if (done_valid && !wp_busy[done_id]) begin
        $error("snd_hazard_tracker_chk %m: write completion %0d for a free write-pending slot", done_id);
      end
      for (int w = 0; w < WP_SLOTS; w++) begin
        if (wp_busy[w]) begin
          if (wp_seen.exists(wp_line[w])) begin
            $error("snd_hazard_tracker_chk %m: line %h twice in the write-pending table", wp_line[w]);
          end
          wp_seen[wp_line[w]] = 1'b1;
        end
      end
      for (int e = 0; e < ENTRIES; e++) begin
        if (ent_state[e] == ENT_RUN) begin
          int c;
          c = ent_ctx[e];
          if (!(seq_state[2*c+:2] inside {CTX_WAIT, CTX_RUN}) || seq_entry[ENTRY_W*c+:ENTRY_W] != ENTRY_W'(e)) begin
            $error("snd_hazard_tracker_chk %m: entry %0d in RUN without its context %0d", e, c);
          end
        end
        if (ent_state[e] == ENT_WB_WAIT && (!wp_busy[ent_wp[e]] || wp_line[ent_wp[e]] != ent_line[e])) begin
          $error("snd_hazard_tracker_chk %m: entry %0d in WB_WAIT on write-pending slot %0d of another line", e,
                 ent_wp[e]);
        end
        if (ent_state[e] != ENT_FREE && ent_has_buf[e]) begin
          if (owned[ent_buf[e]] || buf_free[ent_buf[e]]) begin
            $error("snd_hazard_tracker_chk %m: buffer %0d of entry %0d shared or free", ent_buf[e], e);
          end
          owned[ent_buf[e]] = 1'b1;
        end
      end
    end
  end

endmodule
