// ============================================================================
// snd_resp_return_chk.sv : channel and release checks bound into the merge
// ============================================================================

module snd_resp_return_chk #(
    parameter int TAG_W    = 10,
    parameter int OPND_W   = 128,
    parameter int STATUS_W = 2,
    parameter int SRC_W    = 8,
    parameter int CLASS_W  = 2
) (
    input wire                clk,
    input wire                rst_n,
    input wire                rsp0_valid,
    input wire                rsp0_ready,
    input wire                rsp1_valid,
    input wire                rsp1_ready,
    input wire                decerr_valid,
    input wire                decerr_ready,
    input wire [   TAG_W-1:0] decerr_tag,
    input wire [   SRC_W-1:0] decerr_src,
    input wire [ CLASS_W-1:0] decerr_class,
    input wire                decerr_counted,
    input wire                amo_rsp_valid,
    input wire                amo_rsp_ready,
    input wire [   TAG_W-1:0] amo_rsp_tag,
    input wire [  OPND_W-1:0] amo_rsp_data,
    input wire [STATUS_W-1:0] amo_rsp_status,
    input wire                done_valid,
    input wire [   SRC_W-1:0] done_src,
    input wire [ CLASS_W-1:0] done_class
);

  localparam logic [STATUS_W-1:0] ST_DECERR = STATUS_W'(3);

  a_quiet_in_reset :
  assert property (@(posedge clk) !rst_n && !decerr_valid |-> !amo_rsp_valid)
  else $error("response valid in reset");

  a_flags_known :
  assert property (@(posedge clk) disable iff (!rst_n)
      !$isunknown({rsp0_ready, rsp1_ready, decerr_ready, amo_rsp_valid, done_valid}))
  else $error("response merge ready or valid unknown");

  a_channel_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      amo_rsp_valid && !amo_rsp_ready |=> amo_rsp_valid && $stable({amo_rsp_tag, amo_rsp_data, amo_rsp_status}))
  else $error("response dropped or changed before it was taken");

  a_channel_known :
  assert property (@(posedge clk) disable iff (!rst_n)
      amo_rsp_valid |-> !$isunknown({amo_rsp_tag, amo_rsp_data, amo_rsp_status}))
  else $error("response unknown while valid");

  // A decode error leaves only by being on the channel as it is taken
  a_decerr_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
      decerr_valid && decerr_ready |->
      amo_rsp_valid && amo_rsp_ready && amo_rsp_tag == decerr_tag && amo_rsp_data == '0 && amo_rsp_status == ST_DECERR)
  else $error("decode error taken without its response on the channel");

  a_decerr_ready_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) decerr_ready |-> amo_rsp_ready)
  else $error("decode error ready while the channel stalls");

  // A pipeline response reaches the channel queue head in the next cycle
  a_pipe0_next :
  assert property (@(posedge clk) disable iff (!rst_n) rsp0_valid && rsp0_ready |=> amo_rsp_valid)
  else $error("channel idle in the cycle after a pipeline 0 response");

  a_pipe1_next :
  assert property (@(posedge clk) disable iff (!rst_n) rsp1_valid && rsp1_ready |=> amo_rsp_valid)
  else $error("channel idle in the cycle after a pipeline 1 response");

  // ==========================================================================
  // Release of the outstanding counts
  // ==========================================================================

  a_done_on_handshake :
  assert property (@(posedge clk) disable iff (!rst_n) done_valid |-> amo_rsp_valid && amo_rsp_ready)
  else $error("count released without a response handshake");

  a_done_known :
  assert property (@(posedge clk) disable iff (!rst_n) done_valid |-> !$isunknown({done_src, done_class}))
  else $error("released requester or class unknown");

  // Every pipeline response was counted, and a decode error was counted
  // unless it was fenced
  a_done_pipeline :
  assert property (@(posedge clk) disable iff (!rst_n)
      amo_rsp_valid && amo_rsp_ready && amo_rsp_status != ST_DECERR |-> done_valid)
  else $error("pipeline response taken without releasing its count");

  a_done_decerr :
  assert property (@(posedge clk) disable iff (!rst_n)
      decerr_valid && decerr_ready |->
      done_valid == decerr_counted && (!decerr_counted || (done_src == decerr_src && done_class == decerr_class)))
  else $error("decode error released the wrong count");

endmodule
