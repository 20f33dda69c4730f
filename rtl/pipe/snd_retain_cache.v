// ============================================================================
// snd_retain_cache.v : codewords of recently hot lines
// ============================================================================

module snd_retain_cache (
    clk,
    rst_n,
    cfg_enable,
    lk_valid,
    lk_line,
    lk_hit,
    lk_take,
    rd_valid,
    rd_codeword,
    patrol_valid,
    patrol_line,
    held_valid,
    held_poison,
    wr_valid,
    wr_line,
    wr_alloc,
    wr_poison,
    wr_codeword
);

  `include "snd_params.vh"

  input wire clk;
  input wire rst_n;

  // Configuration
  input wire cfg_enable;

  // Lookup of the read command
  input wire lk_valid;
  input wire [SUB_LINE_W-1:0] lk_line;
  output wire lk_hit;
  input wire lk_take;

  // Store read data
  output wire rd_valid;
  output wire [CW_W-1:0] rd_codeword;

  // Check of a patrol fill one cycle before it leaves the decoder, and
  // whether the cache held its line, with the codeword on rd_codeword in
  // the next cycle
  input wire patrol_valid;
  input wire [SUB_LINE_W-1:0] patrol_line;
  output wire held_valid;
  output wire held_poison;

  // Codewords from the encoder
  input wire wr_valid;
  input wire [SUB_LINE_W-1:0] wr_line;
  input wire wr_alloc;
  input wire wr_poison;
  input wire [CW_W-1:0] wr_codeword;

  localparam RANKS_W = RETAIN_LINES * RETAIN_W;
  localparam LAST_ENTRY = RETAIN_LINES - 1;

  function [RETAIN_W-1:0] index_of;
    input [RETAIN_LINES-1:0] vec;
    integer i;
    begin
      index_of = {RETAIN_W{1'b0}};
      for (i = 0; i < RETAIN_LINES; i = i + 1) begin
        if (vec[i]) begin
          index_of = index_of | i[RETAIN_W-1:0];
        end
      end
    end
  endfunction

  function [RETAIN_W-1:0] rank_of;
    input [RETAIN_LINES-1:0] vec;
    input [RANKS_W-1:0] ranks;
    integer i;
    begin
      rank_of = {RETAIN_W{1'b0}};
      for (i = 0; i < RETAIN_LINES; i = i + 1) begin
        if (vec[i]) begin
          rank_of = rank_of | ranks[i*RETAIN_W+:RETAIN_W];
        end
      end
    end
  endfunction

  // Tags. Rank 0 is the most recently used entry and LAST_ENTRY the least.
  reg     [RETAIN_LINES-1:0] ret_valid_q;
  reg     [  SUB_LINE_W-1:0] ret_line_q        [0:RETAIN_LINES-1];
  reg     [RETAIN_LINES-1:0] ret_poison_q;
  reg     [     RANKS_W-1:0] ret_rank_q;
  reg                        ret_rd_valid_q;
  reg                        ret_held_q;
  reg                        ret_held_poison_q;

  // ==========================================================================
  // Tag compare
  // ==========================================================================

  reg     [RETAIN_LINES-1:0] ret_lk_match;
  reg     [RETAIN_LINES-1:0] ret_wr_match;
  reg     [RETAIN_LINES-1:0] ret_patrol_match;
  reg     [RETAIN_LINES-1:0] ret_oldest;

  integer                    e;
  always @(*) begin
    for (e = 0; e < RETAIN_LINES; e = e + 1) begin
      ret_lk_match[e]     = ret_valid_q[e] && (ret_line_q[e] == lk_line);
      ret_wr_match[e]     = ret_valid_q[e] && (ret_line_q[e] == wr_line);
      ret_patrol_match[e] = ret_valid_q[e] && (ret_line_q[e] == patrol_line);
      ret_oldest[e]       = (ret_rank_q[e*RETAIN_W+:RETAIN_W] == LAST_ENTRY[RETAIN_W-1:0]);
    end
  end

  // ==========================================================================
  // Victim and write
  // ==========================================================================

  // The victim comes from registers alone: the lowest invalid entry, else
  // the least recently used one.
  wire [RETAIN_LINES-1:0] ret_invalid = ~ret_valid_q;
  wire [RETAIN_LINES-1:0] ret_first_invalid = ret_invalid & (~ret_invalid + 1'b1);
  wire ret_any_invalid = (ret_invalid != {RETAIN_LINES{1'b0}});
  wire [RETAIN_LINES-1:0] ret_victim = ret_any_invalid ? ret_first_invalid : ret_oldest;

  // Every tag write tests the enable in its own cycle
  wire ret_wr_enabled = wr_valid && cfg_enable;
  wire ret_wr_present = (ret_wr_match != {RETAIN_LINES{1'b0}});
  wire ret_wr_through = ret_wr_enabled && ret_wr_present;
  wire ret_alloc = ret_wr_enabled && wr_alloc && !ret_wr_present;
  wire [RETAIN_LINES-1:0] ret_written = ({RETAIN_LINES{ret_wr_through}} & ret_wr_match) |
      ({RETAIN_LINES{ret_alloc}} & ret_victim);
  wire ret_store_wr_en = ret_wr_through || ret_alloc;
  wire [RETAIN_W-1:0] ret_store_wr_addr = index_of(ret_written);

  // ==========================================================================
  // Lookup and store read
  // ==========================================================================

  // The entry written in this cycle never hits, so the store is never read
  // and written at one address, and a lookup of this cycle's victim misses.
  // lk_hit is formed beside the write decision rather than behind it, to
  // keep the output path short. A write-through of the looked-up entry is a
  // write of the same line, and the victim is taken only when the written
  // line is absent, which is tested last.
  wire ret_lk_enabled = lk_valid && cfg_enable;
  wire ret_lk_present = (ret_lk_match != {RETAIN_LINES{1'b0}});
  wire ret_lk_victim = ((ret_lk_match & ret_victim) != {RETAIN_LINES{1'b0}});
  wire ret_same_line = (wr_line == lk_line);
  wire ret_lk_kept = ret_lk_enabled && ret_lk_present && !(ret_wr_enabled && ret_same_line);
  wire ret_victim_wanted = ret_lk_victim && ret_wr_enabled && wr_alloc;

  assign lk_hit = ret_lk_kept && (!ret_victim_wanted || ret_wr_present);

  wire [RETAIN_LINES-1:0] ret_lk_hit_v = {RETAIN_LINES{ret_lk_enabled}} & ret_lk_match & ~ret_written;

  // A patrol fill is checked by the same rule as a lookup, and its entry is
  // read at once, whatever the fill's status. No read is taken in a check
  // cycle, so the read port is free and the address follows patrol_valid,
  // which comes from a register. A check is not a use of the entry.
  wire [RETAIN_LINES-1:0] ret_held_v = {RETAIN_LINES{patrol_valid && cfg_enable}} & ret_patrol_match & ~ret_written;
  wire ret_held = (ret_held_v != {RETAIN_LINES{1'b0}});

  wire ret_store_rd_en = lk_take || ret_held;
  wire [RETAIN_W-1:0] ret_store_rd_addr = patrol_valid ? index_of(ret_patrol_match) : index_of(ret_lk_match);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ret_rd_valid_q <= 1'b0;
      ret_held_q     <= 1'b0;
    end else begin
      ret_rd_valid_q <= lk_take;
      ret_held_q     <= ret_held;
    end
  end

  always @(posedge clk) begin
    ret_held_poison_q <= ((ret_held_v & ret_poison_q) != {RETAIN_LINES{1'b0}});
  end

  snd_ram_1r1w #(
      .DEPTH (RETAIN_LINES),
      .WIDTH (CW_W),
      .MASK_W(1)
  ) u_store (
      .clk    (clk),
      .wr_en  (ret_store_wr_en),
      .wr_addr(ret_store_wr_addr),
      .wr_data(wr_codeword),
      .wr_mask(1'b1),
      .rd_en  (ret_store_rd_en),
      .rd_addr(ret_store_rd_addr),
      .rd_data(rd_codeword)
  );

  assign rd_valid    = ret_rd_valid_q;
  assign held_valid  = ret_held_q;
  assign held_poison = ret_held_poison_q;

  // ==========================================================================
  // Replacement order
  // ==========================================================================

  // A take and a write in one cycle touch different entries. The take is
  // applied first and the write second, so the written entry ends at rank 0
  // and the taken one at rank 1. Any other entry ages by one rank for each
  // touched entry older than itself. The rank of the hit is found without
  // lk_take, which comes late, and lk_take gates only the last step.
  wire [RETAIN_W-1:0] ret_hit_rank = rank_of(ret_lk_hit_v, ret_rank_q);
  wire [RETAIN_W-1:0] ret_written_rank = rank_of(ret_written, ret_rank_q);

  reg [RANKS_W-1:0] ret_rank_next;
  reg [RETAIN_W-1:0] ret_rank;
  reg ret_older_take;
  reg ret_older_write;

  integer r;
  always @(*) begin
    for (r = 0; r < RETAIN_LINES; r = r + 1) begin
      ret_rank        = ret_rank_q[r*RETAIN_W+:RETAIN_W];
      ret_older_take  = lk_take && (ret_rank < ret_hit_rank);
      ret_older_write = ret_store_wr_en && (ret_rank < ret_written_rank);
      if (ret_written[r]) begin
        ret_rank_next[r*RETAIN_W+:RETAIN_W] = {RETAIN_W{1'b0}};
      end else if (lk_take && ret_lk_hit_v[r]) begin
        ret_rank_next[r*RETAIN_W+:RETAIN_W] = {{(RETAIN_W - 1) {1'b0}}, ret_store_wr_en};
      end else begin
        ret_rank_next[r*RETAIN_W+:RETAIN_W] = ret_rank + {{(RETAIN_W - 1) {1'b0}}, ret_older_take} +
            {{(RETAIN_W - 1) {1'b0}}, ret_older_write};
      end
    end
  end

  // ==========================================================================
  // State
  // ==========================================================================

  integer s;

  // Clearing the enable clears every valid bit at the next edge
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ret_valid_q <= {RETAIN_LINES{1'b0}};
      for (s = 0; s < RETAIN_LINES; s = s + 1) begin
        ret_rank_q[s*RETAIN_W+:RETAIN_W] <= s[RETAIN_W-1:0];
      end
    end else begin
      ret_valid_q <= {RETAIN_LINES{cfg_enable}} & (ret_valid_q | ({RETAIN_LINES{ret_alloc}} & ret_victim));
      ret_rank_q  <= ret_rank_next;
    end
  end

  // Lines and poison flags, meaningful only while valid
  always @(posedge clk) begin
    for (s = 0; s < RETAIN_LINES; s = s + 1) begin
      if (ret_alloc && ret_victim[s]) begin
        ret_line_q[s] <= wr_line;
      end
      if (ret_written[s]) begin
        ret_poison_q[s] <= wr_poison;
      end
    end
  end

endmodule
