// ============================================================================
// snd_axi_read_formal.sv : formal wrapper of the AXI read path
// ============================================================================

module snd_axi_read_formal (
    clk,
    rst_n,
    axi_arid,
    axi_araddr,
    axi_arlen,
    axi_arsize,
    axi_arburst,
    axi_arvalid,
    axi_rready,
    rd0_ready,
    rd1_ready,
    rob0_wr_valid,
    rob0_wr_slot,
    rob0_wr_data,
    rob0_wr_poison,
    rob0_wr_error,
    rob0_wr_keep,
    rob0_back_valid,
    rob0_back_slot,
    rob1_wr_valid,
    rob1_wr_slot,
    rob1_wr_data,
    rob1_wr_poison,
    rob1_wr_error,
    rob1_wr_keep,
    rob1_back_valid,
    rob1_back_slot
);

  `include "snd_params.vh"
  `include "snd_ops.vh"

  localparam SEQ_W = 4;

  input logic clk;
  input logic rst_n;
  input logic [AXI_ID_W-1:0] axi_arid;
  input logic [ADDR_W-1:0] axi_araddr;
  input logic [AXI_LEN_W-1:0] axi_arlen;
  input logic [AXI_SIZE_W-1:0] axi_arsize;
  input logic [AXI_BURST_W-1:0] axi_arburst;
  input logic axi_arvalid;
  input logic axi_rready;
  input logic rd0_ready;
  input logic rd1_ready;
  input logic rob0_wr_valid;
  input logic [ROB_W-1:0] rob0_wr_slot;
  input logic rob0_wr_poison;
  input logic rob0_wr_error;
  input logic [LINE_W-1:0] rob0_wr_data;
  input logic rob0_wr_keep;
  input logic rob0_back_valid;
  input logic [ROB_W-1:0] rob0_back_slot;
  input logic rob1_wr_valid;
  input logic [ROB_W-1:0] rob1_wr_slot;
  input logic rob1_wr_poison;
  input logic rob1_wr_error;
  input logic [LINE_W-1:0] rob1_wr_data;
  input logic rob1_wr_keep;
  input logic rob1_back_valid;
  input logic [ROB_W-1:0] rob1_back_slot;

  logic axi_arready;
  logic [AXI_ID_W-1:0] axi_rid;
  logic [AXI_DATA_W-1:0] axi_rdata;
  logic [AXI_RESP_W-1:0] axi_rresp;
  logic axi_rlast;
  logic axi_ruser;
  logic axi_rvalid;
  logic rd0_valid;
  logic [SUB_LINE_W-1:0] rd0_line;
  logic [ROB_W-1:0] rd0_rob;
  logic rd1_valid;
  logic [SUB_LINE_W-1:0] rd1_line;
  logic [ROB_W-1:0] rd1_rob;
  logic [LINE_W-1:0] rob0_back_data;
  logic [LINE_W-1:0] rob1_back_data;

  snd_axi_read u_read (
      .clk            (clk),
      .rst_n          (rst_n),
      .axi_arid       (axi_arid),
      .axi_araddr     (axi_araddr),
      .axi_arlen      (axi_arlen),
      .axi_arsize     (axi_arsize),
      .axi_arburst    (axi_arburst),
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

  // --------------------------------------------------------------------------
  // Start in reset
  // --------------------------------------------------------------------------

  logic first_q = 1'b1;

  always @(posedge clk) first_q <= 1'b0;

  always @(*) begin
    if (first_q) assume (!rst_n);
  end

  // --------------------------------------------------------------------------
  // Obligations of the pipelines
  // --------------------------------------------------------------------------

  // A line fills only a slot that holds a beat and has no line yet
  wire rob0_open = u_read.u_rob0.rob_busy_q[rob0_wr_slot] && !u_read.u_rob0.rob_filled_q[rob0_wr_slot];
  wire rob1_open = u_read.u_rob1.rob_busy_q[rob1_wr_slot] && !u_read.u_rob1.rob_filled_q[rob1_wr_slot];

  always @(*) begin
    if (rst_n && rob0_wr_valid) assume (int'(rob0_wr_slot) < ROB_SLOTS && rob0_open);
    if (rst_n && rob1_wr_valid) assume (int'(rob1_wr_slot) < ROB_SLOTS && rob1_open);
  end

  // Lines kept at their fill and not yet read back, as the pipelines count
  // them. Keep is left free, because the banks ignore it without a fill.
  logic [ROB_SLOTS-1:0] held0_q;
  logic [ROB_SLOTS-1:0] held1_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held0_q <= '0;
      held1_q <= '0;
    end else begin
      for (int k = 0; k < ROB_SLOTS; k++) begin
        if (rob0_wr_valid && rob0_wr_keep && (int'(rob0_wr_slot) == k)) held0_q[k] <= 1'b1;
        else if (rob0_back_valid && (int'(rob0_back_slot) == k)) held0_q[k] <= 1'b0;
        if (rob1_wr_valid && rob1_wr_keep && (int'(rob1_wr_slot) == k)) held1_q[k] <= 1'b1;
        else if (rob1_back_valid && (int'(rob1_back_slot) == k)) held1_q[k] <= 1'b0;
      end
    end
  end

  // A read-back only of a held line, the slot free in other cycles
  always @(*) begin
    if (rst_n && rob0_back_valid) assume (int'(rob0_back_slot) < ROB_SLOTS && held0_q[rob0_back_slot]);
    if (rst_n && rob1_back_valid) assume (int'(rob1_back_slot) < ROB_SLOTS && held1_q[rob1_back_slot]);
  end

  // --------------------------------------------------------------------------
  // One beat of one ID, both of any value and fixed over the trace
  // --------------------------------------------------------------------------

  logic [AXI_ID_W-1:0] watch_id;
  logic [SEQ_W-1:0] watch_seq;

  always @(posedge clk) begin
    watch_id  <= watch_id;
    watch_seq <= watch_seq;
  end

  // Beats of the ID given a slot, and beats of it sent to the R queue
  wire                 gen_hit = u_read.axr_gen_go && (u_read.axr_gen_id_q == watch_id);
  wire [AXI_ID_W-1:0] issue_id = u_read.axr_sel_pipe ? u_read.rob1_issue_id : u_read.rob0_issue_id;
  wire                 issue_hit = u_read.axr_issue && (issue_id == watch_id);
  wire [ ROB_REF_W-1:0] issue_ref = {
    u_read.axr_sel_pipe, u_read.axr_sel_pipe ? u_read.u_rob1.rob_rd_slot : u_read.u_rob0.rob_rd_slot
  };

  logic [SEQ_W-1:0] gen_seq_q;
  logic [SEQ_W-1:0] out_seq_q;
  logic watched_q;
  logic [ROB_REF_W-1:0] watched_ref_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gen_seq_q <= '0;
      out_seq_q <= '0;
      watched_q <= 1'b0;
    end else begin
      if (gen_hit) gen_seq_q <= gen_seq_q + 1'b1;
      if (issue_hit) out_seq_q <= out_seq_q + 1'b1;
      if (gen_hit && (gen_seq_q == watch_seq)) begin
        watched_q     <= 1'b1;
        watched_ref_q <= u_read.axr_gen_ref;
      end else if (issue_hit && (out_seq_q == watch_seq)) begin
        watched_q <= 1'b0;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Lines written into the slots, and the lines due out of the RAM
  // --------------------------------------------------------------------------

  logic [LINE_W-1:0] line0_q[ROB_SLOTS];
  logic [LINE_W-1:0] line1_q[ROB_SLOTS];

  always @(posedge clk) begin
    if (rob0_wr_valid) line0_q[rob0_wr_slot] <= rob0_wr_data;
    if (rob1_wr_valid) line1_q[rob1_wr_slot] <= rob1_wr_data;
  end

  // R read-out, checked one cycle later at the R output queue
  logic [LINE_W-1:0] fly_line_q;

  always @(posedge clk) begin
    if (u_read.axr_issue) begin
      fly_line_q <= u_read.axr_sel_pipe ? line1_q[u_read.u_rob1.rob_rd_slot] : line0_q[u_read.u_rob0.rob_rd_slot];
    end
  end

  // Read-back, checked two cycles later on rob_back_data
  logic [1:0] back0_due_q;
  logic [1:0] back1_due_q;
  logic [LINE_W-1:0] back0_read_q;
  logic [LINE_W-1:0] back0_line_q;
  logic [LINE_W-1:0] back1_read_q;
  logic [LINE_W-1:0] back1_line_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      back0_due_q <= '0;
      back1_due_q <= '0;
    end else begin
      back0_due_q <= {back0_due_q[0], rob0_back_valid};
      back1_due_q <= {back1_due_q[0], rob1_back_valid};
    end
  end

  always @(posedge clk) begin
    back0_read_q <= line0_q[rob0_back_slot];
    back0_line_q <= back0_read_q;
    back1_read_q <= line1_q[rob1_back_slot];
    back1_line_q <= back1_read_q;
  end

  // --------------------------------------------------------------------------
  // Properties
  // --------------------------------------------------------------------------

  // The beat that leaves as the n-th of its ID is the n-th that was given a
  // slot, and it leaves no earlier
  f_rd_order : assert property (@(posedge clk) !rst_n || !issue_hit ||
      ((out_seq_q == watch_seq) == (watched_q && (issue_ref == watched_ref_q))));

  // A slot whose kept line is not yet read back is never given to a new beat
  f_kept_not_reused : assert property (@(posedge clk) !rst_n || !u_read.axr_gen_go ||
      !(u_read.axr_gen_pipe ? held1_q[u_read.rob1_free_slot] : held0_q[u_read.rob0_free_slot]));

  // A bank offers the lowest slot that holds neither a beat nor a kept line,
  // so a slot is released once both have left and not before
  wire [ROB_SLOTS-1:0] open0 = ~(u_read.u_rob0.rob_busy_q | held0_q);
  wire [ROB_SLOTS-1:0] open1 = ~(u_read.u_rob1.rob_busy_q | held1_q);

  function automatic logic [ROB_W-1:0] lowest(logic [ROB_SLOTS-1:0] bits);
    lowest = '0;
    for (int k = ROB_SLOTS - 1; k >= 0; k--) if (bits[k]) lowest = k[ROB_W-1:0];
  endfunction

  f_slot_free : assert property (@(posedge clk) !rst_n ||
      ((u_read.rob0_free_valid == |open0) && (!u_read.rob0_free_valid || u_read.rob0_free_slot == lowest(open0)) &&
       (u_read.rob1_free_valid == |open1) && (!u_read.rob1_free_valid || u_read.rob1_free_slot == lowest(open1))));

  // No bank is read for R in a cycle of its own read-back
  f_back_no_issue : assert property (@(posedge clk) !rst_n || !u_read.axr_issue ||
      !(u_read.axr_sel_pipe ? rob1_back_valid : rob0_back_valid));

  // The line read out for R is the one written into its slot
  f_r_line : assert property (@(posedge clk) !rst_n || !u_read.axr_fly_q ||
      ((u_read.axr_fly_pipe_q ? u_read.rob1_rd_data : u_read.rob0_rd_data) == fly_line_q));

  // A read-back returns the kept line in the second cycle after it
  f_back_line : assert property (@(posedge clk) !rst_n ||
      ((!back0_due_q[1] || (rob0_back_data == back0_line_q)) &&
       (!back1_due_q[1] || (rob1_back_data == back1_line_q))));

endmodule
