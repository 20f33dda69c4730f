// ============================================================================
// snd_sched_if.v : credited command and return channels to the scheduler
// ============================================================================

module snd_sched_if (
    clk,
    rst_n,
    rd_valid,
    rd_ready,
    rd_line,
    rd_id,
    rd_patrol,
    rd_held,
    lk_valid,
    lk_line,
    lk_id,
    lk_hit,
    lk_hold,
    lk_take,
    lk_lookup,
    srv_codeword,
    wr_valid,
    wr_ready,
    wr_line,
    wr_id,
    wr_codeword,
    fill_valid,
    fill_id,
    fill_codeword,
    srv_fill_valid,
    srv_fill_id,
    srv_fill_held,
    done_valid,
    done_id,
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

  input wire clk;
  input wire rst_n;

  // Read commands from the tracker
  input wire rd_valid;
  output wire rd_ready;
  input wire [SUB_LINE_W-1:0] rd_line;
  input wire [SCH_ID_W-1:0] rd_id;
  input wire rd_patrol;
  input wire rd_held;

  // Lookup of the head read in the retained line cache, and the codeword
  // of a served read, one cycle after its lookup. The store is not read
  // for a read while the cache checks a patrol fill (lk_hold).
  output wire lk_valid;
  output wire [SUB_LINE_W-1:0] lk_line;
  output wire [SCH_ID_W-1:0] lk_id;
  input wire lk_hit;
  input wire lk_hold;
  output wire lk_take;
  output wire lk_lookup;
  input wire [CW_W-1:0] srv_codeword;

  // Write commands from the encoder
  input wire wr_valid;
  output wire wr_ready;
  input wire [SUB_LINE_W-1:0] wr_line;
  input wire [SCH_ID_W-1:0] wr_id;
  input wire [CW_W-1:0] wr_codeword;

  // Returns, never held back, and served codewords in cycles without a read
  // data return. The codeword is that of either. A held read is served as a
  // codeword of zeros, its line following from its reorder slot.
  output wire fill_valid;
  output wire [SCH_ID_W-1:0] fill_id;
  output wire [CW_W-1:0] fill_codeword;
  output wire srv_fill_valid;
  output wire [SCH_ID_W-1:0] srv_fill_id;
  output wire srv_fill_held;
  output wire done_valid;
  output wire [SCH_ID_W-1:0] done_id;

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

  localparam RDQ_DEPTH = 4;
  localparam RDQ_W = SUB_LINE_W + SCH_ID_W + 2;
  localparam WRQ_W = SUB_LINE_W + SCH_ID_W + CW_W;
  localparam SRVQ_W = SCH_ID_W + 1 + CW_W;
  localparam RDQ_CNT_W = $clog2(RDQ_DEPTH + 1);
  localparam WRQ_CNT_W = $clog2(WRQ_DEPTH + 1);

  // ==========================================================================
  // Read commands
  // ==========================================================================

  wire                  sif_rdq_valid;
  wire [     RDQ_W-1:0] sif_rdq_data;
  wire [ RDQ_CNT_W-1:0] sif_rdq_count;
  wire                  sif_rd_push;
  wire                  sif_rd_pop;
  wire                  sif_rd_bypass;
  wire                  sif_rd_issue;
  wire                  sif_rd_serve;
  wire                  sif_rd_serve_held;
  wire                  sif_rd_leave;
  wire                  sif_rd_credit_held;
  wire                  sif_srvq_valid;
  wire                  sif_srv_wait;

  reg  [  CREDIT_W-1:0] sif_rd_credit_q;
  reg                   sif_rd_cmd_valid_q;
  reg  [SUB_LINE_W-1:0] sif_rd_cmd_addr_q;
  reg  [  SCH_ID_W-1:0] sif_rd_cmd_id_q;

  // The head read is the queue head or, with the queue empty, the tracker's
  // pick register, which goes straight to the output register to keep read
  // issue at one cycle. It is looked up in the retained line cache in every
  // cycle and leaves in its lookup cycle: served when the cache holds its
  // line and no served codeword waits, else sent when a read credit is held
  // and no served codeword waits or arrives. A hit that finds the return
  // path busy, or the store held by a patrol check, waits rather than go
  // to DRAM. A held read is served by the same rule without a lookup, and
  // it does not wait for a patrol check because it reads no store.
  wire                  sif_rd_head_valid = sif_rdq_valid || rd_valid;
  wire [SUB_LINE_W-1:0] sif_rd_head_line;
  wire [  SCH_ID_W-1:0] sif_rd_head_id;
  wire                  sif_rd_head_patrol;
  wire                  sif_rd_head_held;

  assign {sif_rd_head_line, sif_rd_head_id, sif_rd_head_patrol, sif_rd_head_held} = sif_rdq_valid ? sif_rdq_data :
      {rd_line, rd_id, rd_patrol, rd_held};

  assign lk_valid = sif_rd_head_valid && !sif_rd_head_patrol && !sif_rd_head_held;
  assign lk_line = sif_rd_head_line;
  assign lk_id = sif_rd_head_id;

  assign sif_rd_credit_held = (sif_rd_credit_q != {CREDIT_W{1'b0}});
  assign sif_rd_serve = lk_valid && lk_hit && !sif_srvq_valid && !lk_hold;
  assign sif_rd_serve_held = sif_rd_head_valid && sif_rd_head_held && !sif_srvq_valid;
  assign sif_rd_issue = sif_rd_head_valid && !sif_rd_head_held && !(lk_valid && lk_hit) && sif_rd_credit_held &&
      !sif_srv_wait;
  assign sif_rd_leave = sif_rd_serve || sif_rd_serve_held || sif_rd_issue;
  assign sif_rd_pop = sif_rdq_valid && sif_rd_leave;
  assign sif_rd_bypass = !sif_rdq_valid && rd_valid && sif_rd_leave;
  assign sif_rd_push = rd_valid && !sif_rd_bypass;

  assign lk_take = sif_rd_serve;
  assign lk_lookup = sif_rd_leave && lk_valid;

  snd_fifo #(
      .WIDTH(RDQ_W),
      .DEPTH(RDQ_DEPTH)
  ) u_rdq (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (sif_rd_push),
      .in_ready (rd_ready),
      .in_data  ({rd_line, rd_id, rd_patrol, rd_held}),
      .out_valid(sif_rdq_valid),
      .out_ready(sif_rd_pop),
      .out_data (sif_rdq_data),
      .count    (sif_rdq_count)
  );

  // Read credits, spent by commands and not by served reads
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sif_rd_credit_q <= {CREDIT_W{1'b0}};
    end else if (sch_rd_credit && !sif_rd_issue) begin
      sif_rd_credit_q <= sif_rd_credit_q + 1'b1;
    end else if (!sch_rd_credit && sif_rd_issue) begin
      sif_rd_credit_q <= sif_rd_credit_q - 1'b1;
    end
  end

  // ==========================================================================
  // Read command register load
  // ==========================================================================

  wire sif_rd_load = sif_rd_issue;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sif_rd_cmd_valid_q <= 1'b0;
    end else begin
      sif_rd_cmd_valid_q <= sif_rd_load;
    end
  end

  always @(posedge clk) begin
    if (sif_rd_load) begin
      sif_rd_cmd_addr_q <= sif_rd_head_line;
      sif_rd_cmd_id_q   <= sif_rd_head_id;
    end
  end

  assign sch_rd_cmd_valid = sif_rd_cmd_valid_q;
  assign sch_rd_cmd_addr  = sif_rd_cmd_addr_q;
  assign sch_rd_cmd_id    = sif_rd_cmd_id_q;

  // ==========================================================================
  // Write commands
  // ==========================================================================

  wire                  sif_wrq_valid;
  wire [     WRQ_W-1:0] sif_wrq_data;
  wire [ WRQ_CNT_W-1:0] sif_wrq_count;
  wire                  sif_wr_push;
  wire                  sif_wr_pop;
  wire                  sif_wr_bypass;
  wire                  sif_wr_issue;
  wire                  sif_wr_credit_held;

  reg  [  CREDIT_W-1:0] sif_wr_credit_q;
  reg                   sif_wr_cmd_valid_q;
  reg  [SUB_LINE_W-1:0] sif_wr_cmd_addr_q;
  reg  [  SCH_ID_W-1:0] sif_wr_cmd_id_q;
  reg  [      CW_W-1:0] sif_wr_cmd_data_q;

  assign sif_wr_credit_held = (sif_wr_credit_q != {CREDIT_W{1'b0}});
  assign sif_wr_pop         = sif_wrq_valid && sif_wr_credit_held;
  assign sif_wr_bypass      = !sif_wrq_valid && wr_valid && sif_wr_credit_held;
  assign sif_wr_issue       = sif_wr_pop || sif_wr_bypass;
  assign sif_wr_push        = wr_valid && !sif_wr_bypass;

  snd_fifo #(
      .WIDTH(WRQ_W),
      .DEPTH(WRQ_DEPTH)
  ) u_wrq (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (sif_wr_push),
      .in_ready (wr_ready),
      .in_data  ({wr_line, wr_id, wr_codeword}),
      .out_valid(sif_wrq_valid),
      .out_ready(sif_wr_pop),
      .out_data (sif_wrq_data),
      .count    (sif_wrq_count)
  );

  // Write credits
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sif_wr_credit_q <= {CREDIT_W{1'b0}};
    end else if (sch_wr_credit && !sif_wr_issue) begin
      sif_wr_credit_q <= sif_wr_credit_q + 1'b1;
    end else if (!sch_wr_credit && sif_wr_issue) begin
      sif_wr_credit_q <= sif_wr_credit_q - 1'b1;
    end
  end

  // Write command register
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sif_wr_cmd_valid_q <= 1'b0;
    end else begin
      sif_wr_cmd_valid_q <= sif_wr_issue;
    end
  end

  always @(posedge clk) begin
    if (sif_wr_issue) begin
      {sif_wr_cmd_addr_q, sif_wr_cmd_id_q, sif_wr_cmd_data_q} <= sif_wrq_valid ? sif_wrq_data :
          {wr_line, wr_id, wr_codeword};
    end
  end

  assign sch_wr_cmd_valid = sif_wr_cmd_valid_q;
  assign sch_wr_cmd_addr  = sif_wr_cmd_addr_q;
  assign sch_wr_cmd_id    = sif_wr_cmd_id_q;
  assign sch_wr_cmd_data  = sif_wr_cmd_data_q;

  // ==========================================================================
  // Returns
  // ==========================================================================

  // A served codeword leaves the store in the cycle after its lookup.
  // Scheduler read data cannot be held, so it keeps the decoder input, and a
  // served codeword that meets it waits behind the ones already waiting.
  // Reads are served only while none waits, which bounds the queue at two.
  wire                  sif_srvq_ready;
  wire [    SRVQ_W-1:0] sif_srvq_data;
  wire [SRVQ_CNT_W-1:0] sif_srvq_count;
  wire                  sif_srv_push;
  wire                  sif_srv_pop;

  reg                   sif_srv_valid_q;
  reg                   sif_srv_held_q;
  reg  [  SCH_ID_W-1:0] sif_srv_id_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sif_srv_valid_q <= 1'b0;
      sif_srv_held_q  <= 1'b0;
    end else begin
      sif_srv_valid_q <= sif_rd_serve || sif_rd_serve_held;
      sif_srv_held_q  <= sif_rd_serve_held;
    end
  end

  always @(posedge clk) begin
    if (sif_rd_serve || sif_rd_serve_held) begin
      sif_srv_id_q <= sif_rd_head_id;
    end
  end

  // A held read's codeword is forced to zeros by its registered flag
  wire [CW_W-1:0] sif_srv_word = sif_srv_held_q ? {CW_W{1'b0}} : srv_codeword;

  assign sif_srv_pop  = sif_srvq_valid && !sch_rd_data_valid;
  assign sif_srv_push = sif_srv_valid_q && (sch_rd_data_valid || sif_srvq_valid);
  assign sif_srv_wait = sif_srvq_valid || sif_srv_valid_q;

  snd_fifo #(
      .WIDTH(SRVQ_W),
      .DEPTH(SRVQ_DEPTH)
  ) u_srvq (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (sif_srv_push),
      .in_ready (sif_srvq_ready),
      .in_data  ({sif_srv_id_q, sif_srv_held_q, sif_srv_word}),
      .out_valid(sif_srvq_valid),
      .out_ready(sif_srv_pop),
      .out_data (sif_srvq_data),
      .count    (sif_srvq_count)
  );

  // The return's valid and ID pass straight through, and the served ID
  // comes from registers, so that no ID passes a select on the return's
  // valid before the tracker's decisions at the decoder input.
  wire [SCH_ID_W-1:0] sif_srvq_id;
  wire                sif_srvq_held;
  wire [    CW_W-1:0] sif_srvq_codeword;

  assign {sif_srvq_id, sif_srvq_held, sif_srvq_codeword} = sif_srvq_data;

  assign fill_valid = sch_rd_data_valid;
  assign fill_id = sch_rd_data_id;
  assign fill_codeword = sch_rd_data_valid ? sch_rd_data : sif_srvq_valid ? sif_srvq_codeword : sif_srv_word;
  assign srv_fill_valid = !sch_rd_data_valid && sif_srv_wait;
  assign srv_fill_id = sif_srvq_valid ? sif_srvq_id : sif_srv_id_q;
  assign srv_fill_held = sif_srvq_valid ? sif_srvq_held : sif_srv_held_q;

  assign done_valid = sch_wr_done_valid;
  assign done_id = sch_wr_done_id;

endmodule
