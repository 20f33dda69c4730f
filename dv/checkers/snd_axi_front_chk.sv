// ============================================================================
// snd_axi_front_chk.sv : AXI front end handshake and slot checks
// ============================================================================

module snd_axi_front_chk #(
    parameter int ROB_SLOTS = 80,
    parameter int ROB_W     = 7
) (
    input wire             clk,
    input wire             rst_n,

    input wire [      7:0] axi_awid,
    input wire [     39:0] axi_awaddr,
    input wire [      7:0] axi_awlen,
    input wire [      2:0] axi_awsize,
    input wire [      1:0] axi_awburst,
    input wire             axi_awlock,
    input wire             axi_awvalid,
    input wire             axi_awready,
    input wire [    511:0] axi_wdata,
    input wire [     63:0] axi_wstrb,
    input wire             axi_wlast,
    input wire             axi_wvalid,
    input wire             axi_wready,
    input wire [      7:0] axi_bid,
    input wire [      1:0] axi_bresp,
    input wire             axi_bvalid,
    input wire             axi_bready,
    input wire [      7:0] axi_arid,
    input wire [     39:0] axi_araddr,
    input wire [      7:0] axi_arlen,
    input wire [      2:0] axi_arsize,
    input wire [      1:0] axi_arburst,
    input wire             axi_arlock,
    input wire             axi_arvalid,
    input wire             axi_arready,
    input wire [      7:0] axi_rid,
    input wire [    511:0] axi_rdata,
    input wire [      1:0] axi_rresp,
    input wire             axi_rlast,
    input wire             axi_ruser,
    input wire             axi_rvalid,
    input wire             axi_rready,
    input wire             rd0_valid,
    input wire             rd0_ready,
    input wire [     32:0] rd0_line,
    input wire [ROB_W-1:0] rd0_rob,
    input wire             rd1_valid,
    input wire             rd1_ready,
    input wire [     32:0] rd1_line,
    input wire [ROB_W-1:0] rd1_rob,
    input wire             wr0_valid,
    input wire             wr0_ready,
    input wire [     32:0] wr0_line,
    input wire [    511:0] wr0_data,
    input wire [     63:0] wr0_strb,
    input wire             wr0_accept,
    input wire             wr1_valid,
    input wire             wr1_ready,
    input wire [     32:0] wr1_line,
    input wire [    511:0] wr1_data,
    input wire [     63:0] wr1_strb,
    input wire             wr1_accept,
    input wire             rob0_wr_valid,
    input wire [ROB_W-1:0] rob0_wr_slot,
    input wire [    511:0] rob0_wr_data,
    input wire             rob0_wr_poison,
    input wire             rob0_wr_error,
    input wire             rob0_wr_keep,
    input wire             rob0_back_valid,
    input wire [ROB_W-1:0] rob0_back_slot,
    input wire [    511:0] rob0_back_data,
    input wire             rob1_wr_valid,
    input wire [ROB_W-1:0] rob1_wr_slot,
    input wire [    511:0] rob1_wr_data,
    input wire             rob1_wr_poison,
    input wire             rob1_wr_error,
    input wire             rob1_wr_keep,
    input wire             rob1_back_valid,
    input wire [ROB_W-1:0] rob1_back_slot,
    input wire [    511:0] rob1_back_data
);

  // ==========================================================================
  // Outputs in reset
  // ==========================================================================

  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |->
      !axi_awready && !axi_wready && !axi_bvalid && !axi_arready && !axi_rvalid &&
      !rd0_valid && !rd1_valid && !wr0_valid && !wr1_valid)
  else $error("ready or valid output high in reset");

  // ==========================================================================
  // Slave outputs hold until taken
  // ==========================================================================

  a_r_stable :
  assert property (@(posedge clk) disable iff (!rst_n) axi_rvalid && !axi_rready |=> axi_rvalid && $stable(
      axi_rid
  ) && $stable(
      axi_rdata
  ) && $stable(
      axi_rresp
  ) && $stable(
      axi_rlast
  ) && $stable(
      axi_ruser
  ))
  else $error("R changed before RREADY");

  a_b_stable :
  assert property (@(posedge clk) disable iff (!rst_n) axi_bvalid && !axi_bready |=> axi_bvalid && $stable(
      axi_bid
  ) && $stable(
      axi_bresp
  ))
  else $error("B changed before BREADY");

  a_bresp_okay :
  assert property (@(posedge clk) disable iff (!rst_n) axi_bvalid |-> axi_bresp == 2'b00)
  else $error("BRESP is not OKAY");

  a_rresp_legal :
  assert property (@(posedge clk) disable iff (!rst_n) axi_rvalid |-> axi_rresp == 2'b00 || axi_rresp == 2'b10)
  else $error("RRESP is neither OKAY nor SLVERR");

  a_rd0_stable :
  assert property (@(posedge clk) disable iff (!rst_n) rd0_valid && !rd0_ready |=> rd0_valid && $stable(
      rd0_line
  ) && $stable(
      rd0_rob
  ))
  else $error("rd0 beat changed before ready");

  a_rd1_stable :
  assert property (@(posedge clk) disable iff (!rst_n) rd1_valid && !rd1_ready |=> rd1_valid && $stable(
      rd1_line
  ) && $stable(
      rd1_rob
  ))
  else $error("rd1 beat changed before ready");

  a_wr0_stable :
  assert property (@(posedge clk) disable iff (!rst_n) wr0_valid && !wr0_ready |=> wr0_valid && $stable(
      wr0_line
  ) && $stable(
      wr0_data
  ) && $stable(
      wr0_strb
  ))
  else $error("wr0 beat changed before ready");

  a_wr1_stable :
  assert property (@(posedge clk) disable iff (!rst_n) wr1_valid && !wr1_ready |=> wr1_valid && $stable(
      wr1_line
  ) && $stable(
      wr1_data
  ) && $stable(
      wr1_strb
  ))
  else $error("wr1 beat changed before ready");

  // ==========================================================================
  // Master inputs hold until taken
  // ==========================================================================

  a_ar_stable :
  assert property (@(posedge clk) disable iff (!rst_n) axi_arvalid && !axi_arready |=> axi_arvalid && $stable(
      axi_arid
  ) && $stable(
      axi_araddr
  ) && $stable(
      axi_arlen
  ) && $stable(
      axi_arsize
  ) && $stable(
      axi_arburst
  ) && $stable(
      axi_arlock
  ))
  else $error("AR changed before ARREADY");

  a_aw_stable :
  assert property (@(posedge clk) disable iff (!rst_n) axi_awvalid && !axi_awready |=> axi_awvalid && $stable(
      axi_awid
  ) && $stable(
      axi_awaddr
  ) && $stable(
      axi_awlen
  ) && $stable(
      axi_awsize
  ) && $stable(
      axi_awburst
  ) && $stable(
      axi_awlock
  ))
  else $error("AW changed before AWREADY");

  a_w_stable :
  assert property (@(posedge clk) disable iff (!rst_n) axi_wvalid && !axi_wready |=> axi_wvalid && $stable(
      axi_wdata
  ) && $stable(
      axi_wstrb
  ) && $stable(
      axi_wlast
  ))
  else $error("W changed before WREADY");

  // ==========================================================================
  // Internal invariants
  // ==========================================================================

  // WLAST agrees with the beat count taken from AWLEN
  a_wlast_match :
  assert property (@(posedge clk) disable iff (!rst_n) axi_wvalid && axi_wready |-> axi_wlast == u_write.axw_last_beat)
  else $error("WLAST disagrees with AWLEN");

  // A tracker accept always finds its burst
  a_accept0_known :
  assert property (@(posedge clk) disable iff (!rst_n) wr0_accept |-> u_write.u_track0.count > 5'(u_write.axw_acc0_q))
  else $error("wr0_accept without an outstanding beat");

  a_accept1_known :
  assert property (@(posedge clk) disable iff (!rst_n) wr1_accept |-> u_write.u_track1.count > 5'(u_write.axw_acc1_q))
  else $error("wr1_accept without an outstanding beat");

  // The R output queue always has room for the line in flight
  a_r_out_room :
  assert property (@(posedge clk) disable iff (!rst_n) u_read.axr_fly_q |-> u_read.u_r_out.in_ready)
  else $error("R output queue overflow");

  // An ID has its youngest held beat in one bank at most
  a_tail_one_bank :
  assert property (@(posedge clk) disable iff (!rst_n) !(u_read.rob0_tail_hit && u_read.rob1_tail_hit))
  else $error("ID %h has a tail beat in both reorder banks", u_read.axr_gen_id_q);

  // A head is handed only to a held beat that is not a head yet
  wire             hand_bank = u_read.axr_hand_ref[ROB_W];
  wire [ROB_W-1:0] hand_slot = u_read.axr_hand_ref[ROB_W-1:0];

  a_hand_target :
  assert property (@(posedge clk) disable iff (!rst_n) u_read.axr_hand |->
      (hand_bank ? u_read.u_rob1.rob_busy_q[hand_slot] && !u_read.u_rob1.rob_head_now[hand_slot] :
                   u_read.u_rob0.rob_busy_q[hand_slot] && !u_read.u_rob0.rob_head_now[hand_slot]))
  else $error("head handed to reorder slot %h that is free or already a head", u_read.axr_hand_ref);

  // Every ID with beats held in either bank has exactly one head and one tail
  bit [255:0] id_head;
  bit [255:0] id_tail;
  bit [255:0] id_held;
  always @(posedge clk) begin
    if (rst_n) begin
      id_head = '0;
      id_tail = '0;
      id_held = '0;
      for (int k = 0; k < 2 * ROB_SLOTS; k++) begin
        logic       busy;
        logic       head;
        logic       tail;
        logic [7:0] id;
        if (k < ROB_SLOTS) begin
          busy = u_read.u_rob0.rob_busy_q[k];
          head = u_read.u_rob0.rob_head_now[k];
          tail = u_read.u_rob0.rob_tail_q[k];
          id   = u_read.u_rob0.rob_id_q[k];
        end else begin
          busy = u_read.u_rob1.rob_busy_q[k-ROB_SLOTS];
          head = u_read.u_rob1.rob_head_now[k-ROB_SLOTS];
          tail = u_read.u_rob1.rob_tail_q[k-ROB_SLOTS];
          id   = u_read.u_rob1.rob_id_q[k-ROB_SLOTS];
        end
        if (busy) begin
          if (head && id_head[id]) $error("ID %h has two head beats", id);
          if (tail && id_tail[id]) $error("ID %h has two tail beats", id);
          id_head[id] |= head;
          id_tail[id] |= tail;
          id_held[id] = 1'b1;
        end
      end
      for (int j = 0; j < 256; j++) begin
        if (id_held[j] && !(id_head[j] && id_tail[j])) $error("ID %h holds beats without a head or a tail", j);
      end
    end
  end

  // ==========================================================================
  // Corner counts
  // ==========================================================================

  // Printed at the end so that a test list can show the rare cases ran
  int unsigned n_linked = 0;
  int unsigned n_tail_leave = 0;
  int unsigned n_cross_hand = 0;
  int unsigned n_hand_fill = 0;
  int unsigned n_rob_full = 0;
  int unsigned n_r_stall = 0;
  int unsigned n_w_ahead = 0;
  int unsigned n_accept_pair = 0;
  int unsigned n_back_block = 0;
  int unsigned n_back_early = 0;
  int unsigned n_back_late = 0;
  int unsigned n_back_pair = 0;
  int unsigned n_kept_full = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      // A beat queued behind an older beat of its ID
      if (u_read.axr_gen_go && u_read.axr_gen_linked) n_linked++;
      // A beat whose ID's youngest beat leaves on R in this cycle
      if (u_read.axr_gen_go && (u_read.rob0_tail_leaving || u_read.rob1_tail_leaving)) n_tail_leave++;
      // The head passes to the other bank
      if (u_read.axr_hand && (hand_bank != u_read.axr_sel_pipe)) n_cross_hand++;
      // The head passes to a beat whose line is filled in this cycle
      if (u_read.axr_hand && (hand_bank ? rob1_wr_valid && (rob1_wr_slot == hand_slot) :
                                          rob0_wr_valid && (rob0_wr_slot == hand_slot)))
        n_hand_fill++;
      if (u_read.axr_gen_valid_q && !(u_read.axr_gen_pipe ? u_read.rob1_free_valid : u_read.rob0_free_valid))
        n_rob_full++;
      if (axi_rvalid && !axi_rready) n_r_stall++;
      if (axi_wvalid && !axi_wready && (u_write.axw_wait_q == 0)) n_w_ahead++;
      if (u_write.axw_acc0_q && u_write.axw_acc1_q && (u_write.axw_acc0_burst == u_write.axw_acc1_burst)) n_accept_pair++;
      // A read-back in a cycle where its bank had a beat ready for R
      if ((rob0_back_valid && (u_read.u_rob0.rob_eligible != '0)) ||
          (rob1_back_valid && (u_read.u_rob1.rob_eligible != '0)))
        n_back_block++;
      // A read-back ahead of its slot's R beat, and one after it
      if ((rob0_back_valid && u_read.u_rob0.rob_busy_q[rob0_back_slot]) ||
          (rob1_back_valid && u_read.u_rob1.rob_busy_q[rob1_back_slot]))
        n_back_early++;
      if ((rob0_back_valid && !u_read.u_rob0.rob_busy_q[rob0_back_slot]) ||
          (rob1_back_valid && !u_read.u_rob1.rob_busy_q[rob1_back_slot]))
        n_back_late++;
      if (rob0_back_valid && rob1_back_valid) n_back_pair++;
      // A beat waits for a slot while a kept line holds one in its bank
      if (u_read.axr_gen_valid_q && (u_read.axr_gen_pipe ?
          !u_read.rob1_free_valid && (u_read.u_rob1.rob_kept_q & ~u_read.u_rob1.rob_busy_q) != '0 :
          !u_read.rob0_free_valid && (u_read.u_rob0.rob_kept_q & ~u_read.u_rob0.rob_busy_q) != '0))
        n_kept_full++;
    end
  end

  final begin
    $display(
        "cover: linked %0d, tail_leave %0d, cross_hand %0d, hand_fill %0d, rob_full %0d, r_stall %0d, w_ahead %0d, accept_pair %0d",
        n_linked, n_tail_leave, n_cross_hand, n_hand_fill, n_rob_full, n_r_stall, n_w_ahead, n_accept_pair);
    $display("cover: back_block %0d, back_early %0d, back_late %0d, back_pair %0d, kept_full %0d", n_back_block,
             n_back_early, n_back_late, n_back_pair, n_kept_full);
  end

endmodule

// ============================================================================
// Reorder slot checks, one per bank
// ============================================================================

module snd_axi_rob_chk #(
    parameter int ROB_SLOTS = 80,
    parameter int ROB_W     = 7
) (
    input wire                 clk,
    input wire                 rst_n,
    input wire                 rob_alloc,
    input wire                 rob_free_valid,
    input wire [    ROB_W-1:0] rob_free_slot,
    input wire                 rob_fill_valid,
    input wire [    ROB_W-1:0] rob_fill_slot,
    input wire                 rob_fill_keep,
    input wire                 rob_back_valid,
    input wire [    ROB_W-1:0] rob_back_slot,
    input wire                 rob_rd_en,
    input wire [    ROB_W-1:0] rob_rd_slot,
    input wire                 rob_head_set,
    input wire [    ROB_W-1:0] rob_head_slot,
    input wire [ROB_SLOTS-1:0] rob_busy_q,
    input wire [ROB_SLOTS-1:0] rob_filled_q,
    input wire [ROB_SLOTS-1:0] rob_head_q,
    input wire [ROB_SLOTS-1:0] rob_head_now,
    input wire [ROB_SLOTS-1:0] rob_tail_q,
    input wire [ROB_SLOTS-1:0] rob_eligible,
    input wire [ROB_SLOTS-1:0] rob_grant,
    input wire [ROB_SLOTS-1:0] rob_tail_match,
    input wire [ROB_SLOTS-1:0] rob_kept_q
);

  a_alloc_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      rob_alloc |-> rob_free_valid && !rob_busy_q[rob_free_slot] && rob_free_slot < ROB_SLOTS)
  else $error("reorder slot %0d allocated twice", rob_free_slot);

  a_alloc_not_kept :
  assert property (@(posedge clk) disable iff (!rst_n) rob_alloc |-> !rob_kept_q[rob_free_slot])
  else $error("reorder slot %0d allocated while its kept line waits for read-back", rob_free_slot);

  a_fill_owned :
  assert property (@(posedge clk) disable iff (!rst_n)
      rob_fill_valid |-> rob_fill_slot < ROB_SLOTS && rob_busy_q[rob_fill_slot] && !rob_filled_q[rob_fill_slot])
  else $error("fill of reorder slot %0d that is free or already filled", rob_fill_slot);

  a_read_filled :
  assert property (@(posedge clk) disable iff (!rst_n)
      rob_rd_en |-> rob_busy_q[rob_rd_slot] && rob_filled_q[rob_rd_slot] && rob_head_now[rob_rd_slot])
  else $error("read of reorder slot %0d before its fill or ahead of its ID", rob_rd_slot);

  a_read_not_fill :
  assert property (@(posedge clk) disable iff (!rst_n) rob_rd_en && rob_fill_valid |-> rob_rd_slot != rob_fill_slot)
  else $error("read and fill of one reorder slot in one cycle");

  a_read_grant :
  assert property (@(posedge clk) disable iff (!rst_n)
      rob_rd_en |-> $onehot(rob_grant) && ((rob_grant & ~rob_eligible) == '0))
  else $error("R grant is not one eligible reorder slot");

  a_head_set_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      rob_head_set |-> rob_head_slot < ROB_SLOTS && !rob_head_now[rob_head_slot] &&
      (rob_busy_q[rob_head_slot] || (rob_alloc && rob_free_slot == rob_head_slot)))
  else $error("head handed to reorder slot %0d that is not held or already a head", rob_head_slot);

  // Round robin: each grant is the first eligible slot after the one before,
  // counting from slot 0 after reset
  logic [ROB_W-1:0] chk_last_q;
  logic [ROB_W-1:0] chk_expect;
  logic             chk_found;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) chk_last_q <= ROB_W'(ROB_SLOTS - 1);
    else if (rob_rd_en) chk_last_q <= rob_rd_slot;
  end

  always_comb begin
    chk_expect = '0;
    chk_found  = 1'b0;
    for (int k = 1; k <= ROB_SLOTS; k++) begin
      if (!chk_found && rob_eligible[(chk_last_q+k)%ROB_SLOTS]) begin
        chk_expect = ROB_W'((chk_last_q + k) % ROB_SLOTS);
        chk_found  = 1'b1;
      end
    end
  end

  a_round_robin :
  assert property (@(posedge clk) disable iff (!rst_n) rob_rd_en |-> rob_grant == (ROB_SLOTS'(1) << chk_expect))
  else $error("R grant %0d, the round-robin order gives %0d", $sampled(rob_rd_slot), $sampled(chk_expect));

  a_tail_one :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(rob_tail_match))
  else $error("two tail beats of one ID in a reorder bank");

  a_state_busy :
  assert property (@(posedge clk) disable iff (!rst_n) ((rob_filled_q | rob_head_q | rob_tail_q) & ~rob_busy_q) == '0)
  else $error("filled, head or tail flag on a reorder slot that is not allocated");

  // ==========================================================================
  // Kept lines
  // ==========================================================================

  a_keep_fill :
  assert property (@(posedge clk) disable iff (!rst_n) rob_fill_keep |-> rob_fill_valid)
  else $error("keep without a fill");

  a_back_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      rob_back_valid |-> rob_back_slot < ROB_SLOTS && rob_kept_q[rob_back_slot])
  else $error("read-back of reorder slot %0d, which holds no kept line", rob_back_slot);

  a_back_no_issue :
  assert property (@(posedge clk) disable iff (!rst_n) rob_back_valid |-> !rob_rd_en)
  else $error("R read of reorder slot %0d in a read-back cycle", rob_rd_slot);

  // The RAM does not bypass a write to a read of the same word
  a_back_not_fill :
  assert property (@(posedge clk) disable iff (!rst_n)
      rob_back_valid && rob_fill_valid |-> rob_back_slot != rob_fill_slot)
  else $error("read-back and fill of reorder slot %0d in one cycle", rob_back_slot);

  a_kept_filled :
  assert property (@(posedge clk) disable iff (!rst_n) (rob_kept_q & rob_busy_q & ~rob_filled_q) == '0)
  else $error("kept reorder slot still waits for its line");

endmodule

bind snd_axi_front snd_axi_front_chk #(
    .ROB_SLOTS(ROB_SLOTS),
    .ROB_W    (ROB_W)
) u_axi_front_chk (.*);

bind snd_axi_rob snd_axi_rob_chk #(
    .ROB_SLOTS(ROB_SLOTS),
    .ROB_W    (ROB_W)
) u_axi_rob_chk (.*);
