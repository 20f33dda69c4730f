// ============================================================================
// snd_ecc_decoder_cov.sv : x8 decode outcome cover points
// ============================================================================

module snd_ecc_decoder_cov (
    input logic       clk,
    input logic       rst_n,
    input logic       valid,
    input logic       x8,
    input logic [9:0] mark_onehot,
    input logic [1:0] status,
    input logic       poison,
    input logic [9:0] agree,
    input logic       lone,
    input logic       lone_dq
);

  localparam logic [1:0] DEC_CLEAN = 2'd0;
  localparam logic [1:0] DEC_CORRECTED = 2'd1;
  localparam logic [1:0] DEC_UE = 2'd2;
  localparam logic [1:0] DEC_POISON = 2'd3;

  // ==========================================================================
  // Outcomes in x8 mode
  // ==========================================================================

  wire unmarked = rst_n && valid && x8 && mark_onehot == '0;
  wire marked = rst_n && valid && x8 && mark_onehot != '0;

  c_dec_x8_clean : cover property (@(posedge clk) unmarked && status == DEC_CLEAN);
  c_dec_x8_corrected : cover property (@(posedge clk) unmarked && status == DEC_CORRECTED);
  c_dec_x8_ue : cover property (@(posedge clk) unmarked && status == DEC_UE);
  c_dec_x8_poison : cover property (@(posedge clk) unmarked && status == DEC_POISON);

  c_dec_x8_marked_clean : cover property (@(posedge clk) marked && status == DEC_CLEAN);
  c_dec_x8_marked_corrected : cover property (@(posedge clk) marked && status == DEC_CORRECTED);
  c_dec_x8_marked_ue : cover property (@(posedge clk) marked && status == DEC_UE);
  c_dec_x8_marked_poison : cover property (@(posedge clk) marked && status == DEC_POISON);

  // ==========================================================================
  // Single-codeword condition
  // ==========================================================================

  // One codeword is not clean and points at a position, so only the DQ test
  // of its error value decides the line
  wire lone_points = unmarked && !poison && agree != '0 && lone;

  c_dec_x8_lone_accepted : cover property (@(posedge clk) lone_points && lone_dq && status == DEC_CORRECTED);
  c_dec_x8_lone_rejected : cover property (@(posedge clk) lone_points && !lone_dq && status == DEC_UE);

endmodule
