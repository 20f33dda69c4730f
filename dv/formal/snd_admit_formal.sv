// ============================================================================
// snd_admit_formal.sv : formal wrapper of the admission unit
// ============================================================================

module snd_admit_formal #(
    parameter int N_REQ   = 4,
    parameter int N_SRC_W = 2,
    parameter int N_CNT_W = 3,
    parameter int N_DEPTH = 2,
    parameter int HELD_W  = 32,
    localparam int CLASSES = 4,
    localparam int CLASS_W = 2
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       cfg_enable,
    input logic [CLASSES*N_CNT_W-1:0] cfg_limit_req,
    input logic [CLASSES*N_CNT_W-1:0] cfg_limit_class,
    input logic [  N_REQ*CLASS_W-1:0] cfg_class,
    input logic [        N_SRC_W-1:0] look_src,
    input logic                       hold_valid,
    input logic [        N_SRC_W-1:0] hold_src,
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
    input logic [        CLASSES-1:0] held_clear,
    input logic [        N_SRC_W-1:0] query_src
);

  localparam int PLACE_W = $clog2(N_DEPTH + 2);
  localparam logic [N_CNT_W-1:0] COUNT_MAX = '1;
  localparam logic [HELD_W-1:0] HELD_MAX = '1;

  logic                       look_admit;
  logic [        CLASS_W-1:0] look_class;
  logic                       look_fenced;
  logic                       hold_admit;
  logic [        CLASS_W-1:0] hold_class;
  logic                       hold_fenced;
  logic [          N_REQ-1:0] admit;
  logic [        CLASSES-1:0] room;
  logic [CLASSES*N_CNT_W-1:0] class_count;
  logic [ CLASSES*HELD_W-1:0] held_count;
  logic [        N_CNT_W-1:0] query_count;
  logic [        CLASS_W-1:0] query_class;

  snd_admit #(
      .N_REQ  (N_REQ),
      .N_SRC_W(N_SRC_W),
      .N_CNT_W(N_CNT_W),
      .N_DEPTH(N_DEPTH)
  ) u_admit (
      .clk            (clk),
      .rst_n          (rst_n),
      .cfg_enable     (cfg_enable),
      .cfg_limit_req  (cfg_limit_req),
      .cfg_limit_class(cfg_limit_class),
      .cfg_class      (cfg_class),
      .look_src       (look_src),
      .look_admit     (look_admit),
      .look_class     (look_class),
      .look_fenced    (look_fenced),
      .hold_valid     (hold_valid),
      .hold_src       (hold_src),
      .hold_admit     (hold_admit),
      .hold_class     (hold_class),
      .hold_fenced    (hold_fenced),
      .adm_valid      (adm_valid),
      .adm_src        (adm_src),
      .adm_class      (adm_class),
      .adm_counted    (adm_counted),
      .adm_legal      (adm_legal),
      .adm_pipe       (adm_pipe),
      .pop0           (pop0),
      .pop1           (pop1),
      .done_valid     (done_valid),
      .done_src       (done_src),
      .done_class     (done_class),
      .admit          (admit),
      .room           (room),
      .class_count    (class_count),
      .held_count     (held_count),
      .held_clear     (held_clear),
      .query_src      (query_src),
      .query_count    (query_count),
      .query_class    (query_class)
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
  // Shadow counts, effective classes, places and held cycles
  // --------------------------------------------------------------------------

  logic [  N_REQ*N_CNT_W-1:0] req_count_q;
  logic [CLASSES*N_CNT_W-1:0] class_count_q;
  logic [  N_REQ*CLASS_W-1:0] eff_q;
  logic [CLASSES*PLACE_W-1:0] places0_q;
  logic [CLASSES*PLACE_W-1:0] places1_q;
  logic [ CLASSES*HELD_W-1:0] held_q;
  logic                       enable_q;
  logic [CLASSES*N_CNT_W-1:0] limit_req_q;
  logic [CLASSES*N_CNT_W-1:0] limit_class_q;
  logic [CLASSES*N_CNT_W-1:0] class_prev_q;

  wire                        admit_counted = adm_valid && adm_counted;
  wire                        admit_legal = admit_counted && adm_legal;
  // Selects by compare, which stay small where an indexed part-select of a
  // flattened table becomes a wide shifter
  function automatic logic [CLASS_W-1:0] class_of(input logic [N_REQ*CLASS_W-1:0] classes,
                                                  input logic [N_SRC_W-1:0] index);
    class_of = '0;
    for (int r = 0; r < N_REQ; r++) if (index == N_SRC_W'(r)) class_of = classes[r*CLASS_W+:CLASS_W];
  endfunction

  function automatic logic [N_CNT_W-1:0] requester_count(input logic [N_REQ*N_CNT_W-1:0] counts,
                                                         input logic [N_SRC_W-1:0] index);
    requester_count = '0;
    for (int r = 0; r < N_REQ; r++) if (index == N_SRC_W'(r)) requester_count = counts[r*N_CNT_W+:N_CNT_W];
  endfunction

  function automatic logic [N_CNT_W-1:0] class_value(input logic [CLASSES*N_CNT_W-1:0] values,
                                                     input logic [CLASS_W-1:0] index);
    class_value = '0;
    for (int c = 0; c < CLASSES; c++) if (index == CLASS_W'(c)) class_value = values[c*N_CNT_W+:N_CNT_W];
  endfunction

  wire  [        CLASS_W-1:0] adm_eff = class_of(eff_q, adm_src);
  wire  [        CLASS_W-1:0] done_eff = class_of(eff_q, done_src);
  wire  [        CLASS_W-1:0] hold_eff = class_of(eff_q, hold_src);
  wire  [        CLASS_W-1:0] look_eff = class_of(eff_q, look_src);
  wire  [        CLASS_W-1:0] query_eff = class_of(eff_q, query_src);
  wire  [        N_CNT_W-1:0] adm_req_count = requester_count(req_count_q, adm_src);
  wire  [        N_CNT_W-1:0] done_req_count = requester_count(req_count_q, done_src);
  wire  [        N_CNT_W-1:0] query_req_count = requester_count(req_count_q, query_src);
  wire  [        N_CNT_W-1:0] adm_class_count = class_value(class_count_q, adm_class);
  wire  [        N_CNT_W-1:0] done_class_count = class_value(class_count_q, done_class);
  wire  [        N_CNT_W-1:0] adm_limit_req = class_value(limit_req_q, adm_class);
  wire  [        N_CNT_W-1:0] adm_limit_class = class_value(limit_class_q, adm_class);
  wire                        req_rise = admit_counted && !(done_valid && done_src == adm_src);
  wire                        class_rise = admit_counted && !(done_valid && done_class == adm_class);

  logic [  N_REQ*N_CNT_W-1:0] req_count_next;
  logic [CLASSES*N_CNT_W-1:0] class_count_next;
  logic [  N_REQ*CLASS_W-1:0] eff_next;
  logic [CLASSES*PLACE_W-1:0] places0_next;
  logic [CLASSES*PLACE_W-1:0] places1_next;
  logic [ CLASSES*HELD_W-1:0] held_next;
  logic [        N_CNT_W+1:0] total;

  always @(*) begin
    total = '0;
    for (int r = 0; r < N_REQ; r++) begin
      logic [N_CNT_W-1:0] count;
      count = req_count_q[r*N_CNT_W+:N_CNT_W];
      if (admit_counted && adm_src == N_SRC_W'(r)) count = count + 1'b1;
      if (done_valid && done_src == N_SRC_W'(r)) count = count - 1'b1;
      req_count_next[r*N_CNT_W+:N_CNT_W] = count;
      eff_next[r*CLASS_W+:CLASS_W] = (count == '0) ? cfg_class[r*CLASS_W+:CLASS_W] : eff_q[r*CLASS_W+:CLASS_W];
    end
    for (int c = 0; c < CLASSES; c++) begin
      logic [N_CNT_W-1:0] count;
      logic [PLACE_W-1:0] place0;
      logic [PLACE_W-1:0] place1;
      logic [ HELD_W-1:0] held;
      count = class_count_q[c*N_CNT_W+:N_CNT_W];
      total = total + count;
      if (admit_counted && adm_class == CLASS_W'(c)) count = count + 1'b1;
      if (done_valid && done_class == CLASS_W'(c)) count = count - 1'b1;
      class_count_next[c*N_CNT_W+:N_CNT_W] = count;
      place0 = places0_q[c*PLACE_W+:PLACE_W];
      place1 = places1_q[c*PLACE_W+:PLACE_W];
      if (admit_legal && !adm_pipe && adm_class == CLASS_W'(c)) place0 = place0 + 1'b1;
      if (admit_legal && adm_pipe && adm_class == CLASS_W'(c)) place1 = place1 + 1'b1;
      if (pop0[c]) place0 = place0 - 1'b1;
      if (pop1[c]) place1 = place1 - 1'b1;
      places0_next[c*PLACE_W+:PLACE_W] = place0;
      places1_next[c*PLACE_W+:PLACE_W] = place1;
      held = held_clear[c] ? '0 : held_q[c*HELD_W+:HELD_W];
      if (hold_valid && hold_eff == CLASS_W'(c) && held != HELD_MAX) held = held + 1'b1;
      held_next[c*HELD_W+:HELD_W] = held;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_count_q   <= '0;
      class_count_q <= '0;
      eff_q         <= '0;
      places0_q     <= '0;
      places1_q     <= '0;
      held_q        <= '0;
      enable_q      <= 1'b0;
      limit_req_q   <= '1;
      limit_class_q <= '1;
    end else begin
      req_count_q   <= req_count_next;
      class_count_q <= class_count_next;
      eff_q         <= eff_next;
      places0_q     <= places0_next;
      places1_q     <= places1_next;
      held_q        <= held_next;
      enable_q      <= cfg_enable;
      limit_req_q   <= cfg_limit_req;
      limit_class_q <= cfg_limit_class;
    end
  end

  // Counts of the previous cycle, for the wrap check
  logic check_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) check_q <= 1'b0;
    else check_q <= 1'b1;
  end

  always @(posedge clk) class_prev_q <= class_count;

  // --------------------------------------------------------------------------
  // Rules
  // --------------------------------------------------------------------------

  logic [  N_REQ-1:0] rule_admit;
  logic [CLASSES-1:0] rule_room;
  logic [CLASSES-1:0] rule_fenced;
  logic [CLASSES-1:0] places_over;
  logic [CLASSES-1:0] class_full_rise;
  logic [CLASSES-1:0] class_step_bad;
  logic [CLASSES-1:0] places0_held;
  logic [CLASSES-1:0] places1_held;

  always @(*) begin
    for (int c = 0; c < CLASSES; c++) begin
      logic [PLACE_W-1:0] place0;
      logic [PLACE_W-1:0] place1;
      logic [N_CNT_W-1:0] this_count;
      logic [N_CNT_W-1:0] last_count;
      place0 = places0_q[c*PLACE_W+:PLACE_W];
      place1 = places1_q[c*PLACE_W+:PLACE_W];
      rule_room[c] = (int'(place0) < N_DEPTH) && (int'(place1) < N_DEPTH);
      places_over[c] = (int'(place0) > N_DEPTH) || (int'(place1) > N_DEPTH);
      places0_held[c] = place0 != '0;
      places1_held[c] = place1 != '0;
      rule_fenced[c] = enable_q && (limit_req_q[c*N_CNT_W+:N_CNT_W] == '0 ||
                                    limit_class_q[c*N_CNT_W+:N_CNT_W] == '0);
      class_full_rise[c] = enable_q && class_rise && adm_class == CLASS_W'(c) &&
          class_count_q[c*N_CNT_W+:N_CNT_W] >= limit_class_q[c*N_CNT_W+:N_CNT_W];
      this_count = class_count[c*N_CNT_W+:N_CNT_W];
      last_count = class_prev_q[c*N_CNT_W+:N_CNT_W];
      class_step_bad[c] = (last_count == COUNT_MAX && this_count == '0) ||
          (last_count == '0 && this_count == COUNT_MAX);
    end
    for (int r = 0; r < N_REQ; r++) begin
      logic [CLASS_W-1:0] e;
      e = eff_q[r*CLASS_W+:CLASS_W];
      rule_admit[r] = rule_room[e] && (!enable_q ||
          (req_count_q[r*N_CNT_W+:N_CNT_W] < class_value(limit_req_q, e) &&
           class_value(class_count_q, e) < class_value(limit_class_q, e)));
    end
  end

  // --------------------------------------------------------------------------
  // Environment: the port, the pipelines and the response merge
  // --------------------------------------------------------------------------

  // The port admits with the admit bit it captured, in the effective class,
  // and fences only a fenced class. A pipeline gives back only places its
  // classes hold, one a cycle. A response lowers an outstanding request of
  // the class it was admitted in. The engine holds fewer than 2^N_CNT_W
  // atomics, so the counts cannot wrap.
  always @(*) begin
    if (rst_n) begin
      if (admit_counted) assume (admit[adm_src]);
      if (adm_valid) assume (adm_class == adm_eff);
      if (adm_valid && !adm_counted) assume (!adm_legal && rule_fenced[adm_class]);
      assume ((pop0 & (pop0 - 1'b1)) == '0 && (pop1 & (pop1 - 1'b1)) == '0);
      assume ((pop0 & ~places0_held) == '0 && (pop1 & ~places1_held) == '0);
      if (done_valid) assume (done_req_count != '0 && done_class == done_eff);
      if (admit_counted && !done_valid) assume (total < (N_CNT_W + 2)'(COUNT_MAX));
    end
  end

  // --------------------------------------------------------------------------
  // Strengthening invariants
  // --------------------------------------------------------------------------

  // The unit's own counts, classes, places and fences equal the shadow state,
  // and every class count is the sum of the counts of the requesters in it.
  // The induction step starts from any state that meets the properties, so
  // without these it starts from states that no trace from reset reaches.
  localparam int SUM_W = N_CNT_W + $clog2(N_REQ) + 1;

  logic [  N_REQ-1:0] req_match;
  logic [CLASSES-1:0] places_match;
  logic [CLASSES-1:0] sum_match;

  for (genvar r = 0; r < N_REQ; r++) begin : g_req_state
    assign req_match[r] = u_admit.g_req[r].count_q == req_count_q[r*N_CNT_W+:N_CNT_W] &&
        u_admit.g_req[r].class_q == eff_q[r*CLASS_W+:CLASS_W];
  end

  for (genvar c = 0; c < CLASSES; c++) begin : g_class_state
    assign places_match[c] =
        PLACE_W'(u_admit.g_class[c].places0_q) == places0_q[c*PLACE_W+:PLACE_W] &&
        PLACE_W'(u_admit.g_class[c].places1_q) == places1_q[c*PLACE_W+:PLACE_W];
  end

  always @(*) begin
    for (int c = 0; c < CLASSES; c++) begin
      logic [SUM_W-1:0] sum;
      sum = '0;
      for (int r = 0; r < N_REQ; r++)
        if (eff_q[r*CLASS_W+:CLASS_W] == CLASS_W'(c)) sum = sum + SUM_W'(req_count_q[r*N_CNT_W+:N_CNT_W]);
      sum_match[c] = sum == SUM_W'(class_count_q[c*N_CNT_W+:N_CNT_W]);
    end
  end

  // --------------------------------------------------------------------------
  // Properties
  // --------------------------------------------------------------------------

  f_adm_rule : assert property (@(posedge clk) !rst_n || !(admit_counted && enable_q) ||
      (adm_req_count < adm_limit_req && adm_class_count < adm_limit_class));
  f_adm_no_rise : assert property (@(posedge clk) !rst_n || (class_full_rise == '0 &&
      !(enable_q && req_rise && adm_req_count >= adm_limit_req)));
  f_adm_class_count : assert property (@(posedge clk) !rst_n || class_count == class_count_q);
  f_adm_req_count : assert property (@(posedge clk) !rst_n ||
      query_count == query_req_count);
  f_adm_eff_class : assert property (@(posedge clk) !rst_n || query_class == query_eff);
  f_adm_vector : assert property (@(posedge clk) !rst_n || admit == rule_admit);
  f_adm_reset_ones : assert property (@(posedge clk) rst_n || admit == '1);
  f_adm_room : assert property (@(posedge clk) !rst_n || room == rule_room);
  f_adm_places : assert property (@(posedge clk) !rst_n || places_over == '0);
  f_adm_look : assert property (@(posedge clk) !rst_n || (look_admit == rule_admit[look_src] &&
      look_class == look_eff && look_fenced == rule_fenced[look_eff]));
  f_adm_hold : assert property (@(posedge clk) !rst_n || !hold_valid || (hold_admit == rule_admit[hold_src] &&
      hold_class == hold_eff && hold_fenced == rule_fenced[hold_eff]));
  f_adm_held : assert property (@(posedge clk) !rst_n || held_count == held_q);
  f_adm_no_wrap : assert property (@(posedge clk) !rst_n || !check_q || (class_step_bad == '0 &&
      !(req_rise && adm_req_count == COUNT_MAX) && !(class_rise && adm_class_count == COUNT_MAX)));
  f_adm_inv_req : assert property (@(posedge clk) !rst_n || req_match == '1);
  f_adm_inv_places : assert property (@(posedge clk) !rst_n || places_match == '1);
  f_adm_inv_fenced : assert property (@(posedge clk) !rst_n || u_admit.adu_fenced_q == rule_fenced);
  f_adm_inv_sum : assert property (@(posedge clk) !rst_n || (sum_match == '1 &&
      total <= (N_CNT_W + 2)'(COUNT_MAX)));

endmodule
