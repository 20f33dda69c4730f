// ============================================================================
// snd_retain_cache_chk.sv : bound checks of the retained line cache
// ============================================================================

module snd_retain_cache_chk #(
    parameter int LINES   = 16,
    parameter int INDEX_W = 4,
    parameter int LINE_W  = 33,
    parameter int DATA_W  = 640
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       cfg_enable,
    input logic                       lk_valid,
    input logic [         LINE_W-1:0] lk_line,
    input logic                       lk_hit,
    input logic                       lk_take,
    input logic                       rd_valid,
    input logic [         DATA_W-1:0] rd_codeword,
    input logic                       patrol_valid,
    input logic [         LINE_W-1:0] patrol_line,
    input logic                       held_valid,
    input logic                       held_poison,
    input logic                       wr_valid,
    input logic [         LINE_W-1:0] wr_line,
    input logic                       wr_alloc,
    input logic                       wr_poison,
    input logic [         DATA_W-1:0] wr_codeword,
    input logic [          LINES-1:0] valid,
    input logic [         LINE_W-1:0] tag_line     [LINES],
    input logic [LINES*INDEX_W-1:0]   ranks,
    input logic                       store_wr_en,
    input logic [        INDEX_W-1:0] store_wr_addr,
    input logic                       store_rd_en,
    input logic [        INDEX_W-1:0] store_rd_addr
);

  // --------------------------------------------------------------------------
  // Tags as seen from the ports
  // --------------------------------------------------------------------------

  logic [LINES-1:0] lk_match;
  logic [LINES-1:0] patrol_match;
  logic [LINES-1:0] wr_match;
  logic             duplicate;
  logic             rank_clash;
  logic             store_stale;

  // The line each store entry was last written for, and the last codeword of
  // every line that left the encoder, whether the cache kept it or not
  logic [LINE_W-1:0] store_line_q[LINES];
  logic [DATA_W-1:0] last_codeword[logic [LINE_W-1:0]];
  logic              last_poison  [logic [LINE_W-1:0]];

  always_comb begin
    duplicate   = 1'b0;
    rank_clash  = 1'b0;
    store_stale = 1'b0;
    for (int i = 0; i < LINES; i++) begin
      lk_match[i] = valid[i] && (tag_line[i] == lk_line) && !(store_wr_en && (store_wr_addr == INDEX_W'(i)));
      patrol_match[i] = valid[i] && (tag_line[i] == patrol_line) &&
          !(store_wr_en && (store_wr_addr == INDEX_W'(i)));
      wr_match[i] = valid[i] && (tag_line[i] == wr_line);
      if (valid[i] && (tag_line[i] !== store_line_q[i])) store_stale = 1'b1;
      if (int'(ranks[i*INDEX_W+:INDEX_W]) >= LINES) rank_clash = 1'b1;
      for (int j = i + 1; j < LINES; j++) begin
        if (valid[i] && valid[j] && (tag_line[i] == tag_line[j])) duplicate = 1'b1;
        if (ranks[i*INDEX_W+:INDEX_W] == ranks[j*INDEX_W+:INDEX_W]) rank_clash = 1'b1;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Shadow of the store
  // --------------------------------------------------------------------------


  logic              enable_q;
  logic              take_q;
  logic [LINE_W-1:0] take_line_q;
  logic [LINE_W-1:0] take_entry_line_q;
  logic              take_known_q;
  logic [DATA_W-1:0] take_codeword_q;
  logic              held_expect_q;
  logic [LINE_W-1:0] held_line_q;
  logic [LINE_W-1:0] held_entry_line_q;
  logic              held_known_q;
  logic [DATA_W-1:0] held_codeword_q;
  logic              held_poison_q;

  always @(posedge clk) begin
    if (store_wr_en) store_line_q[store_wr_addr] <= wr_line;
  end

  // The expected codeword is read before this cycle's write, which can never
  // be for the line taken
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enable_q      <= 1'b0;
      take_q        <= 1'b0;
      held_expect_q <= 1'b0;
    end else begin
      enable_q      <= cfg_enable;
      take_q        <= lk_take;
      held_expect_q <= patrol_valid && cfg_enable && (patrol_match != '0);
      if (patrol_valid) begin
        held_line_q       <= patrol_line;
        held_entry_line_q <= store_line_q[store_rd_addr];
        held_known_q      <= last_codeword.exists(patrol_line);
        held_codeword_q   <= last_codeword.exists(patrol_line) ? last_codeword[patrol_line] : 'x;
        held_poison_q     <= last_poison.exists(patrol_line) ? last_poison[patrol_line] : 1'bx;
      end
      if (lk_take) begin
        take_line_q       <= lk_line;
        take_entry_line_q <= store_line_q[store_rd_addr];
        take_known_q      <= last_codeword.exists(lk_line);
        take_codeword_q   <= last_codeword.exists(lk_line) ? last_codeword[lk_line] : 'x;
      end
      if (wr_valid) begin
        last_codeword[wr_line] = wr_codeword;
        last_poison[wr_line]   = wr_poison;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Obligation of the scheduler interface
  // --------------------------------------------------------------------------

  a_rc_take_hit : assert property (@(posedge clk) disable iff (!rst_n) lk_take |-> lk_hit)
  else $error("snd_retain_cache_chk %m: store read of %h without a hit", lk_line);

  a_rc_check_alone : assert property (@(posedge clk) disable iff (!rst_n) patrol_valid |-> !lk_take)
  else $error("snd_retain_cache_chk %m: lookup of %h taken in a patrol check", lk_line);

  // --------------------------------------------------------------------------
  // Tags
  // --------------------------------------------------------------------------

  a_rc_unique : assert property (@(posedge clk) disable iff (!rst_n) !duplicate)
  else $error("snd_retain_cache_chk %m: two valid entries hold one line");

  a_rc_tag_store : assert property (@(posedge clk) disable iff (!rst_n) !store_stale)
  else $error("snd_retain_cache_chk %m: a valid tag names a line that its store entry was not written for");

  a_rc_rank_perm : assert property (@(posedge clk) disable iff (!rst_n) !rank_clash)
  else $error("snd_retain_cache_chk %m: replacement ranks %h are not a permutation", ranks);

  a_rc_disabled : assert property (@(posedge clk) disable iff (!rst_n) !enable_q |-> (valid == '0))
  else $error("snd_retain_cache_chk %m: valid entries %h after a cycle with the enable clear", valid);

  a_rc_no_write_disabled : assert property (@(posedge clk) disable iff (!rst_n) !cfg_enable |-> !store_wr_en)
  else $error("snd_retain_cache_chk %m: store written with the enable clear");

  a_rc_write_valid : assert property (@(posedge clk) disable iff (!rst_n) store_wr_en |-> wr_valid)
  else $error("snd_retain_cache_chk %m: store written without a codeword from the encoder");

  // A present line is written through in its own entry, and an absent one
  // takes an entry only with wr_alloc
  a_rc_write_rule : assert property (@(posedge clk) disable iff (!rst_n) wr_valid && cfg_enable |->
      (store_wr_en == ((wr_match != '0) || wr_alloc)) && (!(store_wr_en && (wr_match != '0)) ||
      wr_match[store_wr_addr]))
  else $error("snd_retain_cache_chk %m: write of %h, alloc %b, present %h, store write %b to entry %0d", wr_line,
      wr_alloc, wr_match, store_wr_en, store_wr_addr);

  // --------------------------------------------------------------------------
  // Lookup and read
  // --------------------------------------------------------------------------

  // The entry written in a cycle, by write-through or allocation, never hits
  a_rc_lookup : assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({lk_valid, cfg_enable}) |->
      lk_hit == (lk_valid && cfg_enable && (lk_match != '0)))
  else $error("snd_retain_cache_chk %m: lookup of %h gave %b, matching entries %h", lk_line, lk_hit, lk_match);

  a_rc_take_entry : assert property (@(posedge clk) disable iff (!rst_n) lk_take |->
      store_rd_en && lk_match[store_rd_addr])
  else $error("snd_retain_cache_chk %m: take of %h reads entry %0d", lk_line, store_rd_addr);

  a_rc_apart : assert property (@(posedge clk) disable iff (!rst_n)
      store_rd_en && store_wr_en |-> store_rd_addr != store_wr_addr)
  else $error("snd_retain_cache_chk %m: entry %0d read and written in one cycle", store_rd_addr);

  a_rc_rd_valid : assert property (@(posedge clk) disable iff (!rst_n) rd_valid == take_q)
  else $error("snd_retain_cache_chk %m: read data valid %b, take in the previous cycle %b", rd_valid, take_q);

  a_rc_hit_line : assert property (@(posedge clk) disable iff (!rst_n) take_q |-> take_entry_line_q == take_line_q)
  else $error("snd_retain_cache_chk %m: hit on %h read an entry written for %h", take_line_q, take_entry_line_q);

  a_rc_hit_data : assert property (@(posedge clk) disable iff (!rst_n)
      take_q |-> take_known_q && (rd_codeword === take_codeword_q))
  else $error("snd_retain_cache_chk %m: hit on %h returned a codeword other than the last written", take_line_q);

  // --------------------------------------------------------------------------
  // Patrol checks
  // --------------------------------------------------------------------------

  // A check holds its line by the rule of a lookup, reads the entry that
  // holds it, and returns the line's last codeword and poison flag
  a_rc_held : assert property (@(posedge clk) disable iff (!rst_n) held_valid == held_expect_q)
  else $error("snd_retain_cache_chk %m: held %b after a check that expected %b", held_valid, held_expect_q);

  a_rc_check_entry : assert property (@(posedge clk) disable iff (!rst_n)
      patrol_valid && cfg_enable && (patrol_match != '0) |-> store_rd_en && patrol_match[store_rd_addr])
  else $error("snd_retain_cache_chk %m: check of %h reads entry %0d", patrol_line, store_rd_addr);

  a_rc_held_line : assert property (@(posedge clk) disable iff (!rst_n) held_valid |-> held_entry_line_q == held_line_q)
  else $error("snd_retain_cache_chk %m: check of %h read an entry written for %h", held_line_q, held_entry_line_q);

  a_rc_held_data : assert property (@(posedge clk) disable iff (!rst_n)
      held_valid |-> held_known_q && (rd_codeword === held_codeword_q) && (held_poison === held_poison_q))
  else $error("snd_retain_cache_chk %m: check of %h returned a codeword or poison flag other than the last written",
      held_line_q);

  a_rc_known : assert property (@(posedge clk) disable iff (!rst_n)
      !$isunknown({lk_valid, lk_take, wr_valid, cfg_enable, patrol_valid}) |->
      !$isunknown({lk_hit, rd_valid, held_valid, store_wr_en}))
  else $error("snd_retain_cache_chk %m: unknown hit, read valid or store write");

  // --------------------------------------------------------------------------
  // Cover points
  // --------------------------------------------------------------------------

  c_rc_take_and_write : cover property (@(posedge clk) disable iff (!rst_n) lk_take && store_wr_en);

  c_rc_lookup_written : cover property (@(posedge clk) disable iff (!rst_n)
      lk_valid && cfg_enable && store_wr_en && valid[store_wr_addr] && (tag_line[store_wr_addr] == lk_line) &&
      (wr_line == lk_line));

  c_rc_check_victim : cover property (@(posedge clk) disable iff (!rst_n)
      patrol_valid && cfg_enable && store_wr_en && valid[store_wr_addr] && (tag_line[store_wr_addr] == patrol_line));

  c_rc_lookup_victim : cover property (@(posedge clk) disable iff (!rst_n)
      lk_valid && cfg_enable && store_wr_en && valid[store_wr_addr] && (tag_line[store_wr_addr] == lk_line) &&
      (wr_line != lk_line));

endmodule
