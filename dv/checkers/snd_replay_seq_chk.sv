// ============================================================================
// snd_replay_seq_chk.sv : bound checks of the sequencer's response fields
// ============================================================================

module snd_replay_seq_chk #(
    parameter int TAG_W   = 10,
    parameter int SRC_W   = 8,
    parameter int CLASS_W = 2,
    parameter int KIND_W  = 3
) (
    input logic               clk,
    input logic               rst_n,

    // Execute stage, the op and the fields of its pool payload
    input logic               s1_valid,
    input logic [ KIND_W-1:0] s1_kind,
    input logic               s1_amo,
    input logic [  TAG_W-1:0] s1_ref,
    input logic [  SRC_W-1:0] s1_src,
    input logic [CLASS_W-1:0] s1_class,

    // Responses
    input logic               rsp_valid,
    input logic               rsp_ready,
    input logic [  TAG_W-1:0] rsp_tag,
    input logic [  SRC_W-1:0] rsp_src,
    input logic [CLASS_W-1:0] rsp_class
);

  localparam logic [KIND_W-1:0] KIND_AMO = 3;

  // --------------------------------------------------------------------------
  // Payload fields
  // --------------------------------------------------------------------------

  a_other_kinds_zero : assert property (@(posedge clk) disable iff (!rst_n)
      s1_valid && (s1_kind != KIND_AMO) |-> (s1_src == '0) && (s1_class == '0))
  else $error("snd_replay_seq_chk %m: kind %0d carries requester %0d class %0d", s1_kind, s1_src, s1_class);

  a_known : assert property (@(posedge clk) disable iff (!rst_n) rsp_valid |-> !$isunknown({rsp_src, rsp_class}))
  else $error("snd_replay_seq_chk %m: unknown requester or class on a response");

  // --------------------------------------------------------------------------
  // Responses in push order, with the requester and class of their op
  // --------------------------------------------------------------------------

  typedef struct packed {
    logic [TAG_W-1:0]   tag;
    logic [SRC_W-1:0]   src;
    logic [CLASS_W-1:0] cls;
  } rsp_fields_t;

  rsp_fields_t pushed[$];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pushed.delete();
    end else begin
      if (rsp_valid && rsp_ready) begin
        if (pushed.size() == 0) begin
          $error("snd_replay_seq_chk %m: response of tag %0d with nothing queued", rsp_tag);
        end else begin
          rsp_fields_t head;
          head = pushed.pop_front();
          if (head.tag != rsp_tag || head.src != rsp_src || head.cls != rsp_class) begin
            $error("snd_replay_seq_chk %m: response tag %0d requester %0d class %0d, queued tag %0d requester %0d class %0d",
                   rsp_tag, rsp_src, rsp_class, head.tag, head.src, head.cls);
          end
        end
      end
      if (s1_amo) pushed.push_back('{tag: s1_ref, src: s1_src, cls: s1_class});
    end
  end

endmodule
