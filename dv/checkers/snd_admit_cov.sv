// ============================================================================
// snd_admit_cov.sv : cover points of the admission outcomes
// ============================================================================

module snd_admit_cov #(
    parameter int N_REQ   = 256,
    parameter int N_SRC_W = 8,
    parameter int N_CNT_W = 11,
    parameter int CLASSES = 4,
    parameter int CLASS_W = 2
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       cfg_enable,
    input logic [CLASSES*N_CNT_W-1:0] cfg_limit_req,
    input logic [CLASSES*N_CNT_W-1:0] cfg_limit_class,
    input logic [  N_REQ*CLASS_W-1:0] cfg_class,
    input logic                       hold_valid,
    input logic [        CLASS_W-1:0] hold_class,
    input logic                       adm_valid,
    input logic [        N_SRC_W-1:0] adm_src,
    input logic [        CLASS_W-1:0] adm_class,
    input logic                       adm_counted,
    input logic                       done_valid,
    input logic [        N_SRC_W-1:0] done_src,
    input logic [        CLASS_W-1:0] done_class,
    input logic [        CLASSES-1:0] room,
    input logic [CLASSES*N_CNT_W-1:0] class_count
);

  // Register values of the cycle before
  logic                       enable_q;
  logic [CLASSES*N_CNT_W-1:0] limit_req_q;
  logic [CLASSES*N_CNT_W-1:0] limit_class_q;
  logic [  N_REQ*CLASS_W-1:0] table_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enable_q      <= 1'b0;
      limit_req_q   <= '1;
      limit_class_q <= '1;
      table_q       <= '0;
    end else begin
      enable_q      <= cfg_enable;
      limit_req_q   <= cfg_limit_req;
      limit_class_q <= cfg_limit_class;
      table_q       <= cfg_class;
    end
  end

  wire admitted = adm_valid && adm_counted;
  wire fenced = adm_valid && !adm_counted;

  logic [CLASSES-1:0] over_limit;
  logic [CLASSES-1:0] req_fence;
  logic [CLASSES-1:0] class_fence;

  always_comb begin
    for (int c = 0; c < CLASSES; c++) begin
      over_limit[c]  = enable_q && class_count[c*N_CNT_W+:N_CNT_W] > limit_class_q[c*N_CNT_W+:N_CNT_W];
      req_fence[c]   = limit_req_q[c*N_CNT_W+:N_CNT_W] == '0;
      class_fence[c] = limit_class_q[c*N_CNT_W+:N_CNT_W] == '0;
    end
  end

  // ==========================================================================
  // Outcomes of a request at the port
  // ==========================================================================

  c_admit_at_once : cover property (@(posedge clk) disable iff (!rst_n) admitted && !hold_valid);
  c_admit_after_hold : cover property (@(posedge clk) disable iff (!rst_n) admitted && hold_valid);
  c_admit_fenced : cover property (@(posedge clk) disable iff (!rst_n) fenced && !hold_valid);
  c_admit_fenced_held : cover property (@(posedge clk) disable iff (!rst_n) fenced && hold_valid);
  c_admit_fenced_req : cover property (@(posedge clk) disable iff (!rst_n) fenced && req_fence[adm_class]);
  c_admit_fenced_class : cover property (@(posedge clk) disable iff (!rst_n) fenced && class_fence[adm_class]);

  // A request counted under the class of its outstanding requests, not the
  // table entry that was written meanwhile
  c_admit_class_deferred : cover property (@(posedge clk) disable iff (!rst_n)
      admitted && adm_class != table_q[adm_src*CLASS_W+:CLASS_W]);

  // ==========================================================================
  // Counts and room
  // ==========================================================================

  c_admit_room_low : cover property (@(posedge clk) disable iff (!rst_n) room != '1);
  c_admit_held_room : cover property (@(posedge clk) disable iff (!rst_n) hold_valid && !room[hold_class]);
  c_admit_over_limit : cover property (@(posedge clk) disable iff (!rst_n) over_limit != '0);
  c_admit_same_requester : cover property (@(posedge clk) disable iff (!rst_n)
      admitted && done_valid && adm_src == done_src);
  c_admit_same_class : cover property (@(posedge clk) disable iff (!rst_n)
      admitted && done_valid && adm_src != done_src && adm_class == done_class);

endmodule
