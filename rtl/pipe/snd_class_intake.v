// ============================================================================
// snd_class_intake.v : class intakes and class pick of the atomic source
// ============================================================================

module snd_class_intake (
    clk,
    rst_n,
    in_valid,
    in_class,
    in_req,
    in_room,
    any_valid,
    elig,
    elig_next,
    shown,
    shown_next,
    accept,
    head,
    head_class,
    stall_entry,
    stall_buf,
    stall_lines,
    vec_stall,
    entry_free,
    buf_free,
    buf_free_next,
    vec_room_next,
    store_valid_next,
    lines_room,
    amo_pop
);

  `include "snd_params.vh"

  localparam CLASS_CNT_W = $clog2(CLASS_DEPTH + 1);
  localparam AMO_REQ_W = SUB_LINE_W + OFFSET_W + OP_W + SIZE_W + TAG_W + 4 * OPND_W;
  localparam CLASS_REQ_W = AMO_REQ_W + SRC_W;

  input wire clk;
  input wire rst_n;

  // Request from the atomic port, pushed into the intake of its class
  input wire in_valid;
  input wire [CLASS_W-1:0] in_class;
  input wire [CLASS_REQ_W-1:0] in_req;
  output wire in_room;

  // The intakes as one source of the source arbiter
  output wire any_valid;
  output wire elig;
  output wire elig_next;
  input wire shown;
  input wire shown_next;
  input wire accept;
  output reg [CLASS_REQ_W-1:0] head;
  output wire [CLASS_W-1:0] head_class;

  // Refusals of the shown request, and the frees that end the waits
  input wire stall_entry;
  input wire stall_buf;
  input wire stall_lines;
  input wire vec_stall;
  input wire entry_free;
  input wire buf_free;
  input wire buf_free_next;
  input wire vec_room_next;
  input wire store_valid_next;
  input wire [CLASSES-1:0] lines_room;

  // Places given back to the port, one cycle after acceptance
  output wire [CLASSES-1:0] amo_pop;

  // ==========================================================================
  // Class intakes
  // ==========================================================================

  wire [            CLASSES-1:0] cl_push;
  wire [            CLASSES-1:0] cl_ready;
  wire [            CLASSES-1:0] cl_valid;
  wire [            CLASSES-1:0] cl_pop;
  wire [CLASSES*CLASS_REQ_W-1:0] cl_head;
  wire [CLASSES*CLASS_CNT_W-1:0] cl_count;

  // The port counts the places of each class and gives a request only to an
  // intake with room, so the room of the class presented never gates a
  // handshake
  genvar k;
  generate
    for (k = 0; k < CLASSES; k = k + 1) begin : g_class_intake
      localparam [CLASS_W-1:0] CLASS = k;

      assign cl_push[k] = in_valid && (in_class == CLASS);

      snd_fifo #(
          .WIDTH(CLASS_REQ_W),
          .DEPTH(CLASS_DEPTH)
      ) u_amo_fifo (
          .clk      (clk),
          .rst_n    (rst_n),
          .in_valid (cl_push[k]),
          .in_ready (cl_ready[k]),
          .in_data  (in_req),
          .out_valid(cl_valid[k]),
          .out_ready(cl_pop[k]),
          .out_data (cl_head[k*CLASS_REQ_W+:CLASS_REQ_W]),
          .count    (cl_count[k*CLASS_CNT_W+:CLASS_CNT_W])
      );
    end
  endgenerate

  assign any_valid = (cl_valid != {CLASSES{1'b0}});
  assign in_room   = cl_ready[in_class];

  // ==========================================================================
  // Class waits
  // ==========================================================================

  // A class held up by a missing entry or buffer sits out until one frees,
  // as the other sources do at the source arbiter
  reg [CLASSES-1:0] cl_wait_entry_q;
  reg [CLASSES-1:0] cl_wait_buf_q;
  reg [CLASSES-1:0] cl_wait_vec_q;
  reg [CLASSES-1:0] cl_wait_lines_q;
  reg [CLASSES-1:0] cl_grant_q;
  reg [CLASS_W-1:0] cl_index_q;

  wire [CLASSES-1:0] cl_grant = cl_grant_q;
  wire [CLASSES-1:0] cl_shown = cl_grant & {CLASSES{shown}};

  wire [CLASSES-1:0] cl_elig = cl_valid & ~cl_wait_entry_q & ~(cl_wait_buf_q & {CLASSES{!buf_free}}) &
      ~cl_wait_vec_q & ~cl_wait_lines_q;

  wire [CLASSES-1:0] cl_wait_entry_next = entry_free ? {CLASSES{1'b0}} :
      (cl_wait_entry_q | ({CLASSES{stall_entry}} & cl_shown));
  wire [CLASSES-1:0] cl_wait_buf_next = buf_free ? {CLASSES{1'b0}} :
      (cl_wait_buf_q | ({CLASSES{stall_buf}} & cl_shown));

  // A vector op that finds its pipeline's vector ops at their store limit,
  // or no store entry free, holds back its class intake until one retires
  wire cl_vec_room_next = vec_room_next && store_valid_next;
  wire [CLASSES-1:0] cl_wait_vec_next = {CLASSES{!cl_vec_room_next}} &
      (cl_wait_vec_q | ({CLASSES{vec_stall}} & cl_shown));

  // A class refused at its LINES limit waits until it holds fewer entries,
  // or the limit or the enable changes
  wire [CLASSES-1:0] cl_wait_lines_next = ~lines_room & (cl_wait_lines_q | ({CLASSES{stall_lines}} & cl_shown));

  // ==========================================================================
  // Class pick
  // ==========================================================================

  // The pick for the next cycle is made from the next values of its inputs,
  // as the source grant is, so the shown head starts from a flop
  reg [CLASSES-1:0] cl_valid_next;
  integer cls;
  always @(*) begin
    for (cls = 0; cls < CLASSES; cls = cls + 1) begin
      cl_valid_next[cls] = (cl_push[cls] && cl_ready[cls]) ||
          (cl_count[cls*CLASS_CNT_W+:CLASS_CNT_W] > {{(CLASS_CNT_W - 1) {1'b0}}, 1'b1}) ||
          (cl_valid[cls] && !cl_pop[cls]);
    end
  end

  wire [CLASSES-1:0] cl_elig_next = cl_valid_next & ~cl_wait_entry_next &
      ~(cl_wait_buf_next & {CLASSES{!buf_free_next}}) & ~cl_wait_vec_next & ~cl_wait_lines_next;
  wire [CLASSES-1:0] cl_grant_next;

  assign elig      = (cl_elig != {CLASSES{1'b0}});
  assign elig_next = (cl_elig_next != {CLASSES{1'b0}});

  // The class pointer moves only when the atomic source is shown, so the
  // classes take turns at the atomic source however often it is granted
  snd_rr_arbiter #(
      .N(CLASSES)
  ) u_class_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (cl_elig_next),
      .advance(shown_next),
      .grant  (cl_grant_next)
  );

  reg [CLASS_W-1:0] cl_index_next;
  always @(*) begin
    cl_index_next = {CLASS_W{1'b0}};
    for (cls = 0; cls < CLASSES; cls = cls + 1) begin
      if (cl_grant_next[cls]) begin
        cl_index_next = cl_index_next | cls[CLASS_W-1:0];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cl_wait_entry_q <= {CLASSES{1'b0}};
      cl_wait_buf_q   <= {CLASSES{1'b0}};
      cl_wait_vec_q   <= {CLASSES{1'b0}};
      cl_wait_lines_q <= {CLASSES{1'b0}};
      cl_grant_q      <= {CLASSES{1'b0}};
      cl_index_q      <= {CLASS_W{1'b0}};
    end else begin
      cl_wait_entry_q <= cl_wait_entry_next;
      cl_wait_buf_q   <= cl_wait_buf_next;
      cl_wait_vec_q   <= cl_wait_vec_next;
      cl_wait_lines_q <= cl_wait_lines_next;
      cl_grant_q      <= cl_grant_next;
      cl_index_q      <= cl_index_next;
    end
  end

  assign cl_pop = cl_shown & {CLASSES{accept}};

  // ==========================================================================
  // Shown head and returned places
  // ==========================================================================

  // Head of the granted class intake, selected by the registered one-hot
  // class grant
  always @(*) begin
    head = {CLASS_REQ_W{1'b0}};
    for (cls = 0; cls < CLASSES; cls = cls + 1) begin
      if (cl_grant[cls]) begin
        head = head | cl_head[cls*CLASS_REQ_W+:CLASS_REQ_W];
      end
    end
  end

  assign head_class = cl_index_q;

  // A place of a class is given back to the port in the cycle after its
  // request was accepted
  reg [CLASSES-1:0] cl_given_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cl_given_q <= {CLASSES{1'b0}};
    end else begin
      cl_given_q <= cl_pop;
    end
  end

  assign amo_pop = cl_given_q;

endmodule
