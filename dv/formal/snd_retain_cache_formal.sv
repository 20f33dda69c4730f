// ============================================================================
// snd_retain_cache_formal.sv : formal wrapper of the retained line cache
// ============================================================================

module snd_retain_cache_formal (
    clk,
    rst_n,
    cfg_enable,
    lk_valid,
    lk_line,
    lk_take,
    patrol_valid,
    patrol_line,
    wr_valid,
    wr_line,
    wr_alloc,
    wr_poison,
    wr_codeword
);

  `include "snd_params.vh"

  input logic clk;
  input logic rst_n;
  input logic cfg_enable;
  input logic lk_valid;
  input logic [SUB_LINE_W-1:0] lk_line;
  input logic lk_take;
  input logic patrol_valid;
  input logic [SUB_LINE_W-1:0] patrol_line;
  input logic wr_valid;
  input logic [SUB_LINE_W-1:0] wr_line;
  input logic wr_alloc;
  input logic wr_poison;
  input logic [CW_W-1:0] wr_codeword;

  logic lk_hit;
  logic rd_valid;
  logic [CW_W-1:0] rd_codeword;
  logic held_valid;
  logic held_poison;

  snd_retain_cache u_cache (
      .clk        (clk),
      .rst_n      (rst_n),
      .cfg_enable (cfg_enable),
      .lk_valid   (lk_valid),
      .lk_line    (lk_line),
      .lk_hit     (lk_hit),
      .lk_take    (lk_take),
      .rd_valid   (rd_valid),
      .rd_codeword(rd_codeword),
      .patrol_valid(patrol_valid),
      .patrol_line(patrol_line),
      .held_valid (held_valid),
      .held_poison(held_poison),
      .wr_valid   (wr_valid),
      .wr_line    (wr_line),
      .wr_alloc   (wr_alloc),
      .wr_poison  (wr_poison),
      .wr_codeword(wr_codeword)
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
  // Obligation of the scheduler interface
  // --------------------------------------------------------------------------

  always @(*) begin
    if (rst_n && lk_take) assume (lk_hit);
    if (rst_n && patrol_valid) assume (!lk_take);
  end

  // --------------------------------------------------------------------------
  // Two entries and a line of any value, fixed over the trace
  // --------------------------------------------------------------------------

  logic [  RETAIN_W-1:0] entry_i;
  logic [  RETAIN_W-1:0] entry_j;
  logic [SUB_LINE_W-1:0] line_l;

  always @(posedge clk) begin
    entry_i <= entry_i;
    entry_j <= entry_j;
    line_l  <= line_l;
  end

  wire                  valid_i = u_cache.ret_valid_q[entry_i];
  wire                  valid_j = u_cache.ret_valid_q[entry_j];
  wire [SUB_LINE_W-1:0] tag_i = u_cache.ret_line_q[entry_i];
  wire [SUB_LINE_W-1:0] tag_j = u_cache.ret_line_q[entry_j];

  // Ranks by shifts, which fill with zeros where a part-select past the end
  // would give x bits
  wire [RETAIN_LINES*RETAIN_W-1:0] ranks_i = u_cache.ret_rank_q >> (entry_i * RETAIN_W);
  wire [RETAIN_LINES*RETAIN_W-1:0] ranks_j = u_cache.ret_rank_q >> (entry_j * RETAIN_W);
  wire [RETAIN_W-1:0] rank_i = ranks_i[RETAIN_W-1:0];
  wire [RETAIN_W-1:0] rank_j = ranks_j[RETAIN_W-1:0];

  // --------------------------------------------------------------------------
  // Last codeword of the line, and the take of the previous cycle
  // --------------------------------------------------------------------------

  // Every codeword of the line that leaves the encoder counts, whether the
  // cache keeps it or not
  logic [CW_W-1:0] shadow_q;
  logic            shadow_poison_q;

  always @(posedge clk) begin
    if (wr_valid && (wr_line == line_l)) begin
      shadow_q        <= wr_codeword;
      shadow_poison_q <= wr_poison;
    end
  end

  logic            enable_q;
  logic            take_q;
  logic            take_line_q;
  logic [CW_W-1:0] expect_q;
  logic            expect_poison_q;
  logic            held_line_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enable_q    <= 1'b0;
      take_q      <= 1'b0;
      take_line_q <= 1'b0;
      held_line_q <= 1'b0;
    end else begin
      enable_q    <= cfg_enable;
      take_q      <= lk_take;
      take_line_q <= lk_take && (lk_line == line_l);
      held_line_q <= patrol_valid && (patrol_line == line_l);
    end
  end

  always @(posedge clk) begin
    expect_q        <= shadow_q;
    expect_poison_q <= shadow_poison_q;
  end

  // --------------------------------------------------------------------------
  // Properties
  // --------------------------------------------------------------------------

  wire store_rd_en = u_cache.ret_store_rd_en;
  wire store_wr_en = u_cache.ret_store_wr_en;
  wire [RETAIN_W-1:0] store_rd_addr = u_cache.ret_store_rd_addr;
  wire [RETAIN_W-1:0] store_wr_addr = u_cache.ret_store_wr_addr;

  f_rc_unique : assert property (@(posedge clk) !rst_n || (entry_i == entry_j) || !valid_i || !valid_j ||
      (tag_i != tag_j));
  f_rc_hit_data : assert property (@(posedge clk) !rst_n || !take_line_q || (rd_codeword == expect_q));
  f_rc_apart : assert property (@(posedge clk) !rst_n || !(store_rd_en && store_wr_en) ||
      (store_rd_addr != store_wr_addr));
  f_rc_rd_valid : assert property (@(posedge clk) !rst_n || (rd_valid == take_q));
  f_rc_disabled : assert property (@(posedge clk) !rst_n || enable_q || (u_cache.ret_valid_q == '0));
  f_rc_rank_perm : assert property (@(posedge clk) !rst_n || (entry_i == entry_j) || (rank_i != rank_j));

  // A patrol check that held its line returns the line's last codeword and
  // poison flag
  f_rc_held_data : assert property (@(posedge clk) !rst_n || !(held_valid && held_line_q) ||
      ((rd_codeword == expect_q) && (held_poison == expect_poison_q)));

endmodule
