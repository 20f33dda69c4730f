// ============================================================================
// snd_sched_if_chk.sv : bound checks of the scheduler interface
// ============================================================================

module snd_sched_if_chk #(
    parameter int LINE_W   = 33,
    parameter int ID_W     = 7,
    parameter int DATA_W   = 640,
    parameter int CREDIT_W   = 8,
    parameter int SRVQ_DEPTH = 2,
    parameter int SRVQ_CNT_W = 2
) (
    input logic                clk,
    input logic                rst_n,
    input logic                rd_valid,
    input logic                rd_ready,
    input logic [  LINE_W-1:0] rd_line,
    input logic [    ID_W-1:0] rd_id,
    input logic                rd_patrol,
    input logic                rd_held,
    input logic                wr_valid,
    input logic                wr_ready,
    input logic [  LINE_W-1:0] wr_line,
    input logic [    ID_W-1:0] wr_id,
    input logic [  DATA_W-1:0] wr_codeword,
    input logic                sch_rd_cmd_valid,
    input logic [  LINE_W-1:0] sch_rd_cmd_addr,
    input logic [    ID_W-1:0] sch_rd_cmd_id,
    input logic                sch_rd_credit,
    input logic                sch_wr_cmd_valid,
    input logic [  LINE_W-1:0] sch_wr_cmd_addr,
    input logic [    ID_W-1:0] sch_wr_cmd_id,
    input logic [  DATA_W-1:0] sch_wr_cmd_data,
    input logic                sch_wr_credit,
    input logic [CREDIT_W-1:0] rd_credit_count,
    input logic [CREDIT_W-1:0] wr_credit_count,
    input logic                rd_issue,
    input logic                wr_issue,
    input logic                rd_load,
    input logic                rd_load_patrol,
    input logic                rd_load_held,
    input logic                held_take,
    input logic [    ID_W-1:0] held_id,
    input logic                lk_lookup,
    input logic                srv_fill_valid,
    input logic                srv_fill_held,
    input logic [  DATA_W-1:0] fill_codeword,
    input logic                lk_hold,
    input logic                lk_take,
    input logic [    ID_W-1:0] lk_id,
    input logic                srv_push,
    input logic                srvq_ready,
    input logic [SRVQ_CNT_W-1:0] srvq_count
);

  localparam int SHADOW_W = CREDIT_W + 2;
  localparam logic [SHADOW_W-1:0] CREDIT_MAX = SHADOW_W'((1 << CREDIT_W) - 1);

  // --------------------------------------------------------------------------
  // Shadow credit counts
  // --------------------------------------------------------------------------

  // Credits granted before this cycle less commands seen before this cycle
  logic [SHADOW_W-1:0] rd_shadow_q;
  logic [SHADOW_W-1:0] wr_shadow_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_shadow_q <= '0;
      wr_shadow_q <= '0;
    end else begin
      rd_shadow_q <= rd_shadow_q + SHADOW_W'(sch_rd_credit) - SHADOW_W'(sch_rd_cmd_valid);
      wr_shadow_q <= wr_shadow_q + SHADOW_W'(sch_wr_credit) - SHADOW_W'(sch_wr_cmd_valid);
    end
  end

  a_rd_cmd_credit : assert property (@(posedge clk) disable iff (!rst_n) sch_rd_cmd_valid |-> rd_shadow_q != '0)
  else $error("snd_sched_if_chk %m: read command without a read credit");

  a_wr_cmd_credit : assert property (@(posedge clk) disable iff (!rst_n) sch_wr_cmd_valid |-> wr_shadow_q != '0)
  else $error("snd_sched_if_chk %m: write command without a write credit");

  a_rd_credit_limit : assert property (@(posedge clk) disable iff (!rst_n) rd_shadow_q <= CREDIT_MAX)
  else $error("snd_sched_if_chk %m: %0d read credits outstanding, counter wraps", rd_shadow_q);

  a_wr_credit_limit : assert property (@(posedge clk) disable iff (!rst_n) wr_shadow_q <= CREDIT_MAX)
  else $error("snd_sched_if_chk %m: %0d write credits outstanding, counter wraps", wr_shadow_q);

  // The counter is spent one cycle before its command shows at the output
  a_rd_count : assert property (@(posedge clk) disable iff (!rst_n)
      SHADOW_W'(rd_credit_count) == rd_shadow_q - SHADOW_W'(sch_rd_cmd_valid))
  else $error("snd_sched_if_chk %m: read credit counter %0d, shadow %0d", rd_credit_count, rd_shadow_q);

  a_wr_count : assert property (@(posedge clk) disable iff (!rst_n)
      SHADOW_W'(wr_credit_count) == wr_shadow_q - SHADOW_W'(sch_wr_cmd_valid))
  else $error("snd_sched_if_chk %m: write credit counter %0d, shadow %0d", wr_credit_count, wr_shadow_q);

  // A credit is spent only from a nonzero count and returned only below the
  // maximum, so the counters never wrap
  a_rd_no_underflow : assert property (@(posedge clk) disable iff (!rst_n) rd_issue |-> rd_credit_count != '0)
  else $error("snd_sched_if_chk %m: read command issued with the counter at zero");

  a_wr_no_underflow : assert property (@(posedge clk) disable iff (!rst_n) wr_issue |-> wr_credit_count != '0)
  else $error("snd_sched_if_chk %m: write command issued with the counter at zero");

  a_rd_no_overflow : assert property (@(posedge clk) disable iff (!rst_n)
      sch_rd_credit && !rd_issue |-> rd_credit_count != '1)
  else $error("snd_sched_if_chk %m: read credit returned with the counter full");

  a_wr_no_overflow : assert property (@(posedge clk) disable iff (!rst_n)
      sch_wr_credit && !wr_issue |-> wr_credit_count != '1)
  else $error("snd_sched_if_chk %m: write credit returned with the counter full");

  // --------------------------------------------------------------------------
  // Codewords served by the retained line cache
  // --------------------------------------------------------------------------

  a_srvq_room : assert property (@(posedge clk) disable iff (!rst_n) srv_push |-> srvq_ready)
  else $error("snd_sched_if_chk %m: served codeword pushed into a full queue");

  a_srvq_count : assert property (@(posedge clk) disable iff (!rst_n) srvq_count <= SRVQ_DEPTH)
  else $error("snd_sched_if_chk %m: served codeword queue holds %0d entries", srvq_count);

  a_srv_quiet : assert property (@(posedge clk) disable iff (!rst_n) srvq_count != '0 |-> !sch_rd_cmd_valid)
  else $error("snd_sched_if_chk %m: read command sent while a served codeword waits");

  a_hold_no_serve : assert property (@(posedge clk) disable iff (!rst_n) lk_hold |-> !lk_take)
  else $error("snd_sched_if_chk %m: read served in the cycle of a patrol check");

  a_serve_or_send : assert property (@(posedge clk) disable iff (!rst_n) !(lk_take && rd_issue))
  else $error("snd_sched_if_chk %m: read served and sent in one cycle");

  // A held read is served from its reorder slot: it is never sent, takes no
  // credit, is not looked up in the cache, and enters the decoder as a
  // codeword of zeros
  a_held_not_sent : assert property (@(posedge clk) disable iff (!rst_n) rd_load |-> !rd_load_held)
  else $error("snd_sched_if_chk %m: held read loaded into the read command register");

  a_held_no_lookup : assert property (@(posedge clk) disable iff (!rst_n) held_take |-> !lk_take && !lk_lookup)
  else $error("snd_sched_if_chk %m: held read looked up in the retained line cache");

  a_held_zeros : assert property (@(posedge clk) disable iff (!rst_n)
      srv_fill_valid && srv_fill_held |-> fill_codeword == '0)
  else $error("snd_sched_if_chk %m: held read enters the decoder with a codeword other than zeros");

  // --------------------------------------------------------------------------
  // Handshakes from the tracker and the encoder
  // --------------------------------------------------------------------------

  // The tracker may replace a read request that was not taken by another
  // pending one, so reads are followed from the handshake on. A write must
  // hold until it is taken.

  a_wr_hold : assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && wr_valid && !wr_ready |=> wr_valid && $stable(wr_line) && $stable(wr_id) && $stable(wr_codeword))
  else $error("snd_sched_if_chk %m: write request dropped or changed before it was taken");

  a_cmd_known : assert property (@(posedge clk) disable iff (!rst_n)
      !$isunknown({sch_rd_cmd_valid, sch_wr_cmd_valid, rd_ready, wr_ready}))
  else $error("snd_sched_if_chk %m: unknown valid or ready");

  a_rd_cmd_fields : assert property (@(posedge clk) disable iff (!rst_n)
      sch_rd_cmd_valid |-> !$isunknown({sch_rd_cmd_addr, sch_rd_cmd_id}))
  else $error("snd_sched_if_chk %m: read command with unknown address or id");

  a_wr_cmd_fields : assert property (@(posedge clk) disable iff (!rst_n)
      sch_wr_cmd_valid |-> !$isunknown({sch_wr_cmd_addr, sch_wr_cmd_id}))
  else $error("snd_sched_if_chk %m: write command with unknown address or id");

  // --------------------------------------------------------------------------
  // Order, nothing lost or added
  // --------------------------------------------------------------------------

  // A read leaves as a command or served by the retained line cache, in the
  // order taken. A command shows one cycle after its load, so it is matched
  // ahead of the reads taken and served in the cycle it shows.

  logic [LINE_W+ID_W-1:0] rd_expect_q[$];
  logic [LINE_W+ID_W+DATA_W-1:0] wr_expect_q[$];
  logic rd_patrol_expect_q[$];
  logic rd_held_expect_q[$];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_expect_q.delete();
      wr_expect_q.delete();
      rd_patrol_expect_q.delete();
      rd_held_expect_q.delete();
    end else begin
      if (sch_rd_cmd_valid) begin
        if (rd_expect_q.size() == 0) begin
          $error("snd_sched_if_chk %m: read command %h/%h that was never requested", sch_rd_cmd_addr, sch_rd_cmd_id);
        end else begin
          if ({sch_rd_cmd_addr, sch_rd_cmd_id} !== rd_expect_q[0]) begin
            $error("snd_sched_if_chk %m: read command %h/%h, expected %h/%h", sch_rd_cmd_addr, sch_rd_cmd_id,
                   rd_expect_q[0][ID_W+:LINE_W], rd_expect_q[0][ID_W-1:0]);
          end
          void'(rd_expect_q.pop_front());
        end
      end
      if (sch_wr_cmd_valid) begin
        if (wr_expect_q.size() == 0) begin
          $error("snd_sched_if_chk %m: write command %h/%h that was never requested", sch_wr_cmd_addr, sch_wr_cmd_id);
        end else begin
          if ({sch_wr_cmd_addr, sch_wr_cmd_id, sch_wr_cmd_data} !== wr_expect_q[0]) begin
            $error("snd_sched_if_chk %m: write command %h/%h differs from the request taken",
                   sch_wr_cmd_addr, sch_wr_cmd_id);
          end
          void'(wr_expect_q.pop_front());
        end
      end
      if (rd_valid && rd_ready) begin
        rd_expect_q.push_back({rd_line, rd_id});
        rd_patrol_expect_q.push_back(rd_patrol);
        rd_held_expect_q.push_back(rd_held);
      end

      // Every read leaves the queue in order, held or not. The held flags
      // are followed up to the cycle in which each read leaves, and a held
      // read leaves only as held.
      if (held_take || lk_take || rd_load) begin
        if (rd_held_expect_q.size() == 0) begin
          $error("snd_sched_if_chk %m: read leaves with no read taken");
        end else begin
          if (rd_held_expect_q[0] != held_take) begin
            $error("snd_sched_if_chk %m: read taken with held flag %b leaves as held %b", rd_held_expect_q[0],
                   held_take);
          end
          void'(rd_held_expect_q.pop_front());
        end
      end

      if (held_take) begin
        if (rd_expect_q.size() == 0 || held_id !== rd_expect_q[0][ID_W-1:0]) begin
          $error("snd_sched_if_chk %m: held read of entry %h served out of order", held_id);
        end
        if (rd_expect_q.size() != 0) void'(rd_expect_q.pop_front());
        if (rd_patrol_expect_q.size() != 0) begin
          if (rd_patrol_expect_q[0]) $error("snd_sched_if_chk %m: patrol read %h served as held", held_id);
          void'(rd_patrol_expect_q.pop_front());
        end
      end
      if (wr_valid && wr_ready) begin
        wr_expect_q.push_back({wr_line, wr_id, wr_codeword});
      end

      if (lk_take) begin
        if (rd_expect_q.size() == 0 || lk_id !== rd_expect_q[0][ID_W-1:0]) begin
          $error("snd_sched_if_chk %m: read of entry %h served out of order", lk_id);
        end
        if (rd_expect_q.size() != 0) void'(rd_expect_q.pop_front());
        if (rd_patrol_expect_q.size() != 0) begin
          if (rd_patrol_expect_q[0]) $error("snd_sched_if_chk %m: patrol read %h served by the cache", lk_id);
          void'(rd_patrol_expect_q.pop_front());
        end
      end

      // The patrol flag of a read goes as far as the load of the read
      // command register, in the order of the reads taken. A read taken
      // straight into the register is loaded in the cycle it is taken.
      if (rd_load) begin
        if (rd_patrol_expect_q.size() == 0) begin
          $error("snd_sched_if_chk %m: read command register loaded with no read taken");
        end else begin
          if (rd_load_patrol !== rd_patrol_expect_q[0]) begin
            $error("snd_sched_if_chk %m: read loaded with patrol flag %b, taken with %b", rd_load_patrol,
                   rd_patrol_expect_q[0]);
          end
          void'(rd_patrol_expect_q.pop_front());
        end
      end
    end
  end

endmodule
