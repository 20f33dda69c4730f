// ============================================================================
// snd_admit.v : requester counts, classes and admit vector
// ============================================================================

module snd_admit (
    clk,
    rst_n,
    cfg_enable,
    cfg_limit_req,
    cfg_limit_class,
    cfg_class,
    look_src,
    look_admit,
    look_class,
    look_fenced,
    hold_valid,
    hold_src,
    hold_admit,
    hold_class,
    hold_fenced,
    adm_valid,
    adm_src,
    adm_class,
    adm_counted,
    adm_legal,
    adm_pipe,
    pop0,
    pop1,
    done_valid,
    done_src,
    done_class,
    admit,
    room,
    class_count,
    held_count,
    held_clear,
    query_src,
    query_count,
    query_class
);

  // The shared include files hold more constants than this module uses
  /* verilator lint_off UNUSEDPARAM */
  `include "snd_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  // Sizes, reduced for proofs
  parameter N_REQ = REQUESTERS;
  parameter N_SRC_W = SRC_W;
  parameter N_CNT_W = ADMIT_CNT_W;
  parameter N_DEPTH = CLASS_DEPTH;

  input wire clk;
  input wire rst_n;

  // Register values
  input wire cfg_enable;
  input wire [CLASSES*N_CNT_W-1:0] cfg_limit_req;
  input wire [CLASSES*N_CNT_W-1:0] cfg_limit_class;
  input wire [N_REQ*CLASS_W-1:0] cfg_class;

  // Request presented at the port
  input wire [N_SRC_W-1:0] look_src;
  output wire look_admit;
  output wire [CLASS_W-1:0] look_class;
  output wire look_fenced;

  // Request in the port's input register
  input wire hold_valid;
  input wire [N_SRC_W-1:0] hold_src;
  output wire hold_admit;
  output wire [CLASS_W-1:0] hold_class;
  output wire hold_fenced;

  // Admission or fenced request of this cycle
  input wire adm_valid;
  input wire [N_SRC_W-1:0] adm_src;
  input wire [CLASS_W-1:0] adm_class;
  input wire adm_counted;
  input wire adm_legal;
  input wire adm_pipe;

  // Class intake places given back by each pipeline
  input wire [CLASSES-1:0] pop0;
  input wire [CLASSES-1:0] pop1;

  // Response handshake of a counted request
  input wire done_valid;
  input wire [N_SRC_W-1:0] done_src;
  input wire [CLASS_W-1:0] done_class;

  // Admit vector and intake room
  output wire [N_REQ-1:0] admit;
  output wire [CLASSES-1:0] room;

  // Register read values
  output wire [CLASSES*N_CNT_W-1:0] class_count;
  output wire [CLASSES*HELD_W-1:0] held_count;
  input wire [CLASSES-1:0] held_clear;
  input wire [N_SRC_W-1:0] query_src;
  output wire [N_CNT_W-1:0] query_count;
  output wire [CLASS_W-1:0] query_class;

  localparam SPAN = 1 << N_SRC_W;
  localparam PLACE_W = $clog2(N_DEPTH + 1);
  localparam [PLACE_W-1:0] PLACE_FULL = N_DEPTH[PLACE_W-1:0];
  localparam [N_CNT_W-1:0] COUNT_ONE = 1;
  localparam [HELD_W-1:0] HELD_ONE = 1;
  localparam [HELD_W-1:0] HELD_MAX = {HELD_W{1'b1}};

  // ==========================================================================
  // Events of the cycle
  // ==========================================================================

  wire adu_count_up = adm_valid && adm_counted;
  wire adu_take = adm_valid && adm_legal;

  wire [N_REQ-1:0] adu_req_up;
  wire [N_REQ-1:0] adu_req_down;

  genvar r;
  genvar c;

  generate
    for (r = 0; r < N_REQ; r = r + 1) begin : g_decode
      localparam [N_SRC_W-1:0] INDEX = r;
      assign adu_req_up[r]   = adu_count_up && (adm_src == INDEX);
      assign adu_req_down[r] = done_valid && (done_src == INDEX);
    end
  endgenerate

  // ==========================================================================
  // Class counts, intake places and fences
  // ==========================================================================

  // Each class decides go[c], whether a requester of the class with room
  // under its own limit is admitted in the next cycle. The flags below a
  // limit are taken from flops and selected by the events of the cycle, to
  // keep the event decode off the compares.
  wire [CLASSES-1:0] adu_go;
  wire [CLASSES-1:0] adu_req_open;
  wire [CLASSES-1:0] adu_room_next;
  reg  [CLASSES-1:0] adu_room_q;
  reg  [CLASSES-1:0] adu_fenced_q;

  generate
    for (c = 0; c < CLASSES; c = c + 1) begin : g_class
      localparam [CLASS_W-1:0] INDEX = c;

      wire [N_CNT_W-1:0] limit_req = cfg_limit_req[c*N_CNT_W+:N_CNT_W];
      wire [N_CNT_W-1:0] limit_class = cfg_limit_class[c*N_CNT_W+:N_CNT_W];

      // Class count
      reg [N_CNT_W-1:0] count_q;
      wire up = adu_count_up && (adm_class == INDEX);
      wire down = done_valid && (done_class == INDEX);
      wire [N_CNT_W-1:0] count_plus = count_q + COUNT_ONE;
      wire [N_CNT_W-1:0] count_minus = count_q - COUNT_ONE;
      wire below = (count_q < limit_class);
      wire below_plus = (count_plus < limit_class);
      wire below_minus = (count_minus < limit_class);
      wire below_next = (up && !down) ? below_plus : (down && !up) ? below_minus : below;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          count_q <= {N_CNT_W{1'b0}};
        end else if (up && !down) begin
          count_q <= count_plus;
        end else if (down && !up) begin
          count_q <= count_minus;
        end
      end

      assign class_count[c*N_CNT_W+:N_CNT_W] = count_q;

      // Intake places in each pipeline
      reg [PLACE_W-1:0] places0_q;
      reg [PLACE_W-1:0] places1_q;
      wire take0 = adu_take && !adm_pipe && (adm_class == INDEX);
      wire take1 = adu_take && adm_pipe && (adm_class == INDEX);
      wire [PLACE_W-1:0] places0_next = places0_q + {{(PLACE_W - 1) {1'b0}}, take0} - {{(PLACE_W - 1) {1'b0}}, pop0[c]};
      wire [PLACE_W-1:0] places1_next = places1_q + {{(PLACE_W - 1) {1'b0}}, take1} - {{(PLACE_W - 1) {1'b0}}, pop1[c]};

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          places0_q <= {PLACE_W{1'b0}};
          places1_q <= {PLACE_W{1'b0}};
        end else begin
          places0_q <= places0_next;
          places1_q <= places1_next;
        end
      end

      assign adu_room_next[c] = (places0_next < PLACE_FULL) && (places1_next < PLACE_FULL);
      assign adu_go[c]        = adu_room_next[c] && (!cfg_enable || below_next);
      assign adu_req_open[c]  = (limit_req != {N_CNT_W{1'b0}});

      // Fence, from the register values of the cycle before
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          adu_fenced_q[c] <= 1'b0;
        end else begin
          adu_fenced_q[c] <= cfg_enable && (!adu_req_open[c] || (limit_class == {N_CNT_W{1'b0}}));
        end
      end

      // Held cycles, saturating. A clear in the same cycle applies first, so
      // the cycle of the clear is still counted.
      reg [HELD_W-1:0] held_q;
      wire held_up = hold_valid && (hold_class == INDEX);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          held_q <= {HELD_W{1'b0}};
        end else if (held_clear[c]) begin
          held_q <= held_up ? HELD_ONE : {HELD_W{1'b0}};
        end else if (held_up && (held_q != HELD_MAX)) begin
          held_q <= held_q + HELD_ONE;
        end
      end

      assign held_count[c*HELD_W+:HELD_W] = held_q;
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      adu_room_q <= {CLASSES{1'b1}};
    end else begin
      adu_room_q <= adu_room_next;
    end
  end

  assign room = adu_room_q;

  // ==========================================================================
  // Requester counts, effective classes and admit bits
  // ==========================================================================

  // Read views, padded to every value of a requester number
  wire [SPAN-1:0] adu_admit_view;
  wire [SPAN*CLASS_W-1:0] adu_class_view;
  wire [SPAN*N_CNT_W-1:0] adu_count_view;

  generate
    for (r = 0; r < N_REQ; r = r + 1) begin : g_req
      wire [CLASS_W-1:0] class_entry = cfg_class[r*CLASS_W+:CLASS_W];
      reg [N_CNT_W-1:0] count_q;
      reg [CLASS_W-1:0] class_q;
      reg admit_q;

      // Limit of the class held, and the count against it
      wire [N_CNT_W-1:0] limit = cfg_limit_req[class_q*N_CNT_W+:N_CNT_W];
      wire [N_CNT_W-1:0] count_plus = count_q + COUNT_ONE;
      wire [N_CNT_W-1:0] count_minus = count_q - COUNT_ONE;
      wire below = (count_q < limit);
      wire below_plus = (count_plus < limit);
      wire below_minus = (count_minus < limit);
      wire is_zero = (count_q == {N_CNT_W{1'b0}});
      wire is_one = (count_q == COUNT_ONE);

      // Next state from the events of the cycle
      wire up = adu_req_up[r];
      wire down = adu_req_down[r];
      wire zero_next = (up && !down) ? 1'b0 : (down && !up) ? is_one : is_zero;
      wire below_next = (up && !down) ? below_plus : (down && !up) ? below_minus : below;

      // A requester with nothing outstanding takes its table entry, and its
      // count of zero is below any limit but 0
      wire [CLASS_W-1:0] class_next = zero_next ? class_entry : class_q;
      wire req_next = zero_next ? adu_req_open[class_entry] : below_next;
      wire admit_next = adu_go[class_next] && (!cfg_enable || req_next);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          count_q <= {N_CNT_W{1'b0}};
          class_q <= {CLASS_W{1'b0}};
          admit_q <= 1'b1;
        end else begin
          if (up && !down) begin
            count_q <= count_plus;
          end else if (down && !up) begin
            count_q <= count_minus;
          end
          class_q <= class_next;
          admit_q <= admit_next;
        end
      end

      assign admit[r]                           = admit_q;
      assign adu_admit_view[r]                  = admit_q;
      assign adu_class_view[r*CLASS_W+:CLASS_W] = class_q;
      assign adu_count_view[r*N_CNT_W+:N_CNT_W] = count_q;
    end

    if (SPAN > N_REQ) begin : g_pad
      assign adu_admit_view[SPAN-1:N_REQ]                 = {(SPAN - N_REQ) {1'b0}};
      assign adu_class_view[SPAN*CLASS_W-1:N_REQ*CLASS_W] = {((SPAN - N_REQ) * CLASS_W) {1'b0}};
      assign adu_count_view[SPAN*N_CNT_W-1:N_REQ*N_CNT_W] = {((SPAN - N_REQ) * N_CNT_W) {1'b0}};
    end
  endgenerate

  // ==========================================================================
  // Lookups
  // ==========================================================================

  assign look_admit  = adu_admit_view[look_src];
  assign look_class  = adu_class_view[look_src*CLASS_W+:CLASS_W];
  assign look_fenced = adu_fenced_q[look_class];

  assign hold_admit  = adu_admit_view[hold_src];
  assign hold_class  = adu_class_view[hold_src*CLASS_W+:CLASS_W];
  assign hold_fenced = adu_fenced_q[hold_class];

  assign query_count = adu_count_view[query_src*N_CNT_W+:N_CNT_W];
  assign query_class = adu_class_view[query_src*CLASS_W+:CLASS_W];

endmodule
