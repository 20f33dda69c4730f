// ============================================================================
// snd_hazard_tracker_chk.sv : bound checks of entries, buffers and contexts
// ============================================================================

module snd_hazard_tracker_chk (
    input logic         clk,
    input logic         rst_n,
    input logic         req_valid,
    input logic [127:0] hit_v,
    input logic [  2:0] ent_state[0:127],
    input logic [  1:0] ent_ctx  [0:127],
    input logic [127:0] ent_has_buf,
    input logic [  5:0] ent_buf  [0:127],
    input logic [ 63:0] buf_free,
    input logic [  6:0] buf_free_cnt,
    input logic [ 63:0] alloc_mask,
    input logic [ 63:0] rel_mask,
    input logic [  7:0] seq_state,
    input logic [ 27:0] seq_entry,
    input logic [  3:0] ld_valid,
    input logic [  3:0] ln_valid,
    input logic [  3:0] end_grant,
    input logic [  3:0] enc_take
);

  localparam int ENT_FREE = 0;
  localparam int ENT_RUN = 3;
  localparam int CTX_FREE = 0;
  localparam int CTX_WAIT = 1;
  localparam int CTX_RUN = 2;
  localparam int CTX_WB = 3;

  // One entry per line
  a_cam_unique : assert property (@(posedge clk) disable iff (!rst_n) req_valid |-> $onehot0(hit_v))
  else $error("snd_hazard_tracker_chk %m: a line held by two entries");

  // Buffers are allocated free and released held
  a_alloc_free : assert property (@(posedge clk) disable iff (!rst_n) (alloc_mask & ~buf_free) == '0)
  else $error("snd_hazard_tracker_chk %m: buffer %h allocated while held", alloc_mask & ~buf_free);

  a_release_held : assert property (@(posedge clk) disable iff (!rst_n) (rel_mask & buf_free) == '0)
  else $error("snd_hazard_tracker_chk %m: buffer %h released while free", rel_mask & buf_free);

  a_free_count : assert property (@(posedge clk) disable iff (!rst_n) $countones(buf_free) == buf_free_cnt)
  else $error("snd_hazard_tracker_chk %m: free buffer count %0d, %0d free", buf_free_cnt, $countones(buf_free));

  // Context handover
  generate
    for (genvar c = 0; c < 4; c++) begin : g_ctx
      wire [1:0] state = seq_state[2*c+:2];
      a_load_free : assert property (@(posedge clk) disable iff (!rst_n) ld_valid[c] |-> state == CTX_FREE)
      else $error("snd_hazard_tracker_chk %m: context %0d loaded while busy", c);
      a_line_waits : assert property (@(posedge clk) disable iff (!rst_n)
          ln_valid[c] |-> (state == CTX_WAIT) || (ld_valid[c] && state == CTX_FREE))
      else $error("snd_hazard_tracker_chk %m: line arrives in context %0d that does not wait for one", c);
      a_end_run : assert property (@(posedge clk) disable iff (!rst_n) end_grant[c] |-> state == CTX_RUN)
      else $error("snd_hazard_tracker_chk %m: context %0d ends outside RUN", c);
      a_take_wb : assert property (@(posedge clk) disable iff (!rst_n) enc_take[c] |-> state == CTX_WB)
      else $error("snd_hazard_tracker_chk %m: context %0d encoded outside WB", c);
    end
  endgenerate

  // Entries in RUN and their contexts agree, and every buffer has one owner
  always @(posedge clk) begin
    if (rst_n) begin
      bit [63:0] owned;
      owned = '0;
      for (int e = 0; e < 128; e++) begin
        if (ent_state[e] == ENT_RUN) begin
          int c;
          c = ent_ctx[e];
          if (!(seq_state[2*c+:2] inside {CTX_WAIT, CTX_RUN}) || seq_entry[7*c+:7] != e[6:0]) begin
            $error("snd_hazard_tracker_chk %m: entry %0d in RUN without its context %0d", e, c);
          end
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
