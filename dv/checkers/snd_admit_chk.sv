// ============================================================================
// snd_admit_chk.sv : admission rule, counts and admit vector
// ============================================================================

module snd_admit_chk #(
    parameter int N_REQ   = 256,
    parameter int N_SRC_W = 8,
    parameter int N_CNT_W = 11,
    parameter int N_DEPTH = 4,
    parameter int CLASSES = 4,
    parameter int CLASS_W = 2,
    parameter int HELD_W  = 32
) (
    input logic                       clk,
    input logic                       rst_n,

    // Registers
    input logic                       cfg_enable,
    input logic [CLASSES*N_CNT_W-1:0] cfg_limit_req,
    input logic [CLASSES*N_CNT_W-1:0] cfg_limit_class,
    input logic [  N_REQ*CLASS_W-1:0] cfg_class,

    // Port look-ups
    input logic [        N_SRC_W-1:0] look_src,
    input logic                       look_admit,
    input logic [        CLASS_W-1:0] look_class,
    input logic                       look_fenced,
    input logic                       hold_valid,
    input logic [        N_SRC_W-1:0] hold_src,
    input logic                       hold_admit,
    input logic [        CLASS_W-1:0] hold_class,
    input logic                       hold_fenced,

    // Admissions, intake places and responses
    input logic                       adm_valid,
    input logic [        N_SRC_W-1:0] adm_src,
    input logic [        CLASS_W-1:0] adm_class,
    input logic                       adm_counted,
    input logic                       adm_legal,
    input logic                       adm_pipe,
    input logic [        CLASSES-1:0] pop0,
    input logic [        CLASSES-1:0] pop1,
    input logic                       done_valid,
    input logic [        N_SRC_W-1:0] done_src,
    input logic [        CLASS_W-1:0] done_class,

    // Outputs of the unit
    input logic [          N_REQ-1:0] admit,
    input logic [        CLASSES-1:0] room,
    input logic [CLASSES*N_CNT_W-1:0] class_count,
    input logic [ CLASSES*HELD_W-1:0] held_count,
    input logic [        CLASSES-1:0] held_clear,
    input logic [        N_SRC_W-1:0] query_src,
    input logic [        N_CNT_W-1:0] query_count,
    input logic [        CLASS_W-1:0] query_class
);

  localparam int PLACE_W = $clog2(N_DEPTH + 2);
  localparam logic [N_CNT_W-1:0] COUNT_MAX = '1;
  localparam logic [HELD_W-1:0] HELD_MAX = '1;

  // ==========================================================================
  // Shadow state
  // ==========================================================================

  logic [N_CNT_W-1:0] req_count_q  [  N_REQ];
  logic [N_CNT_W-1:0] class_count_q[CLASSES];
  logic [CLASS_W-1:0] eff_q        [  N_REQ];
  logic [PLACE_W-1:0] places_q     [2][CLASSES];
  logic [ HELD_W-1:0] held_q       [CLASSES];

  // Register values of the cycle before
  logic               enable_q;
  logic [N_CNT_W-1:0] limit_req_q  [CLASSES];
  logic [N_CNT_W-1:0] limit_class_q[CLASSES];

  wire                admit_counted = adm_valid && adm_counted;
  wire                admit_legal = admit_counted && adm_legal;

  function automatic logic [CLASS_W-1:0] table_class(input int r);
    return cfg_class[r*CLASS_W+:CLASS_W];
  endfunction

  // Next counts, so that the effective class can follow a count of zero
  logic [N_CNT_W-1:0] req_count_next[N_REQ];

  always_comb begin
    for (int r = 0; r < N_REQ; r++) begin
      req_count_next[r] = req_count_q[r];
      if (admit_counted && adm_src == N_SRC_W'(r)) req_count_next[r] = req_count_next[r] + 1'b1;
      if (done_valid && done_src == N_SRC_W'(r)) req_count_next[r] = req_count_next[r] - 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int r = 0; r < N_REQ; r++) begin
        req_count_q[r] <= '0;
        eff_q[r]       <= '0;
      end
      for (int c = 0; c < CLASSES; c++) begin
        class_count_q[c] <= '0;
        places_q[0][c]   <= '0;
        places_q[1][c]   <= '0;
        held_q[c]        <= '0;
        limit_req_q[c]   <= COUNT_MAX;
        limit_class_q[c] <= COUNT_MAX;
      end
      enable_q <= 1'b0;
    end else begin
      for (int r = 0; r < N_REQ; r++) begin
        req_count_q[r] <= req_count_next[r];
        if (req_count_next[r] == '0) eff_q[r] <= table_class(r);
      end
      for (int c = 0; c < CLASSES; c++) begin
        logic [N_CNT_W-1:0] count;
        logic [ HELD_W-1:0] held;
        count = class_count_q[c];
        if (admit_counted && adm_class == CLASS_W'(c)) count = count + 1'b1;
        if (done_valid && done_class == CLASS_W'(c)) count = count - 1'b1;
        class_count_q[c] <= count;
        for (int p = 0; p < 2; p++) begin
          logic [PLACE_W-1:0] place;
          place = places_q[p][c];
          if (admit_legal && adm_pipe == p[0] && adm_class == CLASS_W'(c)) place = place + 1'b1;
          if ((p == 0) ? pop0[c] : pop1[c]) place = place - 1'b1;
          places_q[p][c] <= place;
        end
        held = held_clear[c] ? '0 : held_q[c];
        if (hold_valid && eff_q[hold_src] == CLASS_W'(c) && held != HELD_MAX) held = held + 1'b1;
        held_q[c]        <= held;
        limit_req_q[c]   <= cfg_limit_req[c*N_CNT_W+:N_CNT_W];
        limit_class_q[c] <= cfg_limit_class[c*N_CNT_W+:N_CNT_W];
      end
      enable_q <= cfg_enable;
    end
  end

  // ==========================================================================
  // Rules
  // ==========================================================================

  logic [  N_REQ-1:0] rule_admit;
  logic [CLASSES-1:0] rule_room;
  logic [CLASSES-1:0] rule_fenced;
  logic [CLASSES-1:0] class_rise;
  logic [CLASSES-1:0] class_full;
  logic [CLASSES-1:0] places_over;
  logic [CLASSES-1:0] places_held  [2];
  logic               counts_match;
  logic               held_match;

  always_comb begin
    for (int c = 0; c < CLASSES; c++) begin
      rule_room[c]   = (int'(places_q[0][c]) < N_DEPTH) && (int'(places_q[1][c]) < N_DEPTH);
      rule_fenced[c] = enable_q && (limit_req_q[c] == '0 || limit_class_q[c] == '0);
      class_rise[c]  = admit_counted && adm_class == CLASS_W'(c) && !(done_valid && done_class == CLASS_W'(c));
      class_full[c]  = enable_q && class_count_q[c] >= limit_class_q[c];
      places_over[c] = (int'(places_q[0][c]) > N_DEPTH) || (int'(places_q[1][c]) > N_DEPTH);
      places_held[0][c] = places_q[0][c] != '0;
      places_held[1][c] = places_q[1][c] != '0;
    end
    for (int r = 0; r < N_REQ; r++) begin
      logic [CLASS_W-1:0] e;
      e = eff_q[r];
      rule_admit[r] = rule_room[e] && (!enable_q || (req_count_q[r] < limit_req_q[e] &&
                                                     class_count_q[e] < limit_class_q[e]));
    end
    counts_match = 1'b1;
    held_match   = 1'b1;
    for (int c = 0; c < CLASSES; c++) begin
      if (class_count[c*N_CNT_W+:N_CNT_W] != class_count_q[c]) counts_match = 1'b0;
      if (held_count[c*HELD_W+:HELD_W] != held_q[c]) held_match = 1'b0;
    end
  end

  wire [CLASS_W-1:0] adm_eff = eff_q[adm_src];
  wire               req_rise = admit_counted && !(done_valid && done_src == adm_src);

  // ==========================================================================
  // Reset
  // ==========================================================================

  a_admit_reset_ones :
  assert property (@(posedge clk) !rst_n |-> admit == '1)
  else $error("snd_admit_chk %m: admit vector not all ones in reset");

  // ==========================================================================
  // Admission rule
  // ==========================================================================

  a_admit_rule :
  assert property (@(posedge clk) disable iff (!rst_n)
      admit_counted && enable_q |->
      req_count_q[adm_src] < limit_req_q[adm_class] && class_count_q[adm_class] < limit_class_q[adm_class])
  else $error("snd_admit_chk %m: requester %0d admitted in class %0d at counts %0d and %0d", adm_src, adm_class,
              req_count_q[adm_src], class_count_q[adm_class]);

  a_admit_req_no_rise :
  assert property (@(posedge clk) disable iff (!rst_n)
      enable_q && req_count_q[adm_src] >= limit_req_q[adm_eff] |-> !req_rise)
  else $error("snd_admit_chk %m: count of requester %0d rose at or above its limit", adm_src);

  a_admit_class_no_rise :
  assert property (@(posedge clk) disable iff (!rst_n) (class_full & class_rise) == '0)
  else $error("snd_admit_chk %m: class count rose at or above its limit, classes %b", class_full & class_rise);

  // ==========================================================================
  // Counts, admit vector and room
  // ==========================================================================

  a_admit_class_count :
  assert property (@(posedge clk) disable iff (!rst_n) counts_match)
  else $error("snd_admit_chk %m: class counts differ from admissions less responses");

  a_admit_query :
  assert property (@(posedge clk) disable iff (!rst_n)
      query_count == req_count_q[query_src] && query_class == eff_q[query_src])
  else $error("snd_admit_chk %m: query of requester %0d gives count %0d class %0d, expected %0d class %0d", query_src,
              query_count, query_class, req_count_q[query_src], eff_q[query_src]);

  a_admit_vector :
  assert property (@(posedge clk) disable iff (!rst_n) admit == rule_admit)
  else $error("snd_admit_chk %m: admit vector differs from the rule in bits %h", admit ^ rule_admit);

  a_admit_room :
  assert property (@(posedge clk) disable iff (!rst_n) room == rule_room)
  else $error("snd_admit_chk %m: room %b, places give %b", room, rule_room);

  a_admit_places :
  assert property (@(posedge clk) disable iff (!rst_n) places_over == '0)
  else $error("snd_admit_chk %m: class intake places above the depth, classes %b", places_over);

  a_admit_held :
  assert property (@(posedge clk) disable iff (!rst_n) held_match)
  else $error("snd_admit_chk %m: held cycle counters differ from the input register");

  a_admit_look :
  assert property (@(posedge clk) disable iff (!rst_n)
      look_admit == rule_admit[look_src] && look_class == eff_q[look_src] &&
      look_fenced == rule_fenced[eff_q[look_src]])
  else $error("snd_admit_chk %m: look-up of requester %0d differs from the rule", look_src);

  a_admit_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      hold_valid |-> hold_admit == rule_admit[hold_src] && hold_class == eff_q[hold_src] &&
      hold_fenced == rule_fenced[eff_q[hold_src]])
  else $error("snd_admit_chk %m: look-up of held requester %0d differs from the rule", hold_src);

  // ==========================================================================
  // No count wraps
  // ==========================================================================

  a_admit_req_no_wrap :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(req_rise && req_count_q[adm_src] == COUNT_MAX) &&
      !(done_valid && req_count_q[done_src] == '0))
  else $error("snd_admit_chk %m: requester count wraps");

  a_admit_class_no_wrap :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(admit_counted && class_rise[adm_class] && class_count_q[adm_class] == COUNT_MAX) &&
      !(done_valid && class_count_q[done_class] == '0))
  else $error("snd_admit_chk %m: class count wraps");

  // ==========================================================================
  // Obligations of the port, the pipelines and the response merge
  // ==========================================================================

  a_admit_counted_bit :
  assert property (@(posedge clk) disable iff (!rst_n) admit_counted |-> admit[adm_src])
  else $error("snd_admit_chk %m: requester %0d admitted with its admit bit low", adm_src);

  a_admit_eff_class :
  assert property (@(posedge clk) disable iff (!rst_n) adm_valid |-> adm_class == adm_eff)
  else $error("snd_admit_chk %m: requester %0d admitted in class %0d, effective class %0d", adm_src, adm_class,
              adm_eff);

  a_admit_fenced :
  assert property (@(posedge clk) disable iff (!rst_n)
      adm_valid && !adm_counted |-> !adm_legal && rule_fenced[adm_class])
  else $error("snd_admit_chk %m: request of requester %0d fenced in class %0d, not fenced", adm_src, adm_class);

  a_admit_pop_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      $onehot0(pop0) && $onehot0(pop1) && (pop0 & ~places_held[0]) == '0 && (pop1 & ~places_held[1]) == '0)
  else $error("snd_admit_chk %m: place given back that no class holds, pops %b %b", pop0, pop1);

  a_admit_done_counted :
  assert property (@(posedge clk) disable iff (!rst_n)
      done_valid |-> req_count_q[done_src] != '0 && done_class == eff_q[done_src])
  else $error("snd_admit_chk %m: response of requester %0d in class %0d not outstanding", done_src, done_class);

endmodule
