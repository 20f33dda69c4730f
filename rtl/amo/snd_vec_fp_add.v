// ============================================================================
// snd_vec_fp_add.v : three-stage vector FP adder, binary32 and bfloat16
// ============================================================================

module snd_vec_fp_add (
    clk,
    rst_n,
    in_valid,
    in_bf16,
    in_line,
    in_operand,
    in_meta,
    out_valid,
    out_line,
    out_meta
);

  parameter META_W = 2;

  `include "snd_params.vh"

  localparam LANES = 16;
  localparam LANE_W = LINE_W / LANES;

  input wire clk;
  input wire rst_n;
  input wire in_valid;
  input wire in_bf16;
  input wire [LINE_W-1:0] in_line;
  input wire [LINE_W-1:0] in_operand;
  input wire [META_W-1:0] in_meta;
  output wire out_valid;
  output wire [LINE_W-1:0] out_line;
  output wire [META_W-1:0] out_meta;

  // ==========================================================================
  // Valid and meta pipeline
  // ==========================================================================

  reg vec_valid_s1;
  reg vec_valid_s2;
  reg vec_valid_s3;
  reg [META_W-1:0] vec_meta_s1;
  reg [META_W-1:0] vec_meta_s2;
  reg [META_W-1:0] vec_meta_s3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vec_valid_s1 <= 1'b0;
      vec_valid_s2 <= 1'b0;
      vec_valid_s3 <= 1'b0;
    end else begin
      vec_valid_s1 <= in_valid;
      vec_valid_s2 <= vec_valid_s1;
      vec_valid_s3 <= vec_valid_s2;
    end
  end

  always @(posedge clk) begin
    vec_meta_s1 <= in_meta;
    vec_meta_s2 <= vec_meta_s1;
    vec_meta_s3 <= vec_meta_s2;
  end

  // ==========================================================================
  // Lanes
  // ==========================================================================

  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      snd_vec_fp_lane u_lane (
          .clk       (clk),
          .in_bf16   (in_bf16),
          .in_old    (in_line[lane*LANE_W+:LANE_W]),
          .in_operand(in_operand[lane*LANE_W+:LANE_W]),
          .out_result(out_line[lane*LANE_W+:LANE_W])
      );
    end
  endgenerate

  assign out_valid = vec_valid_s3;
  assign out_meta  = vec_meta_s3;

endmodule
