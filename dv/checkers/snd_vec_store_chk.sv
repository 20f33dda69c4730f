// ============================================================================
// snd_vec_store_chk.sv : store entries and results of vector ops
// ============================================================================

module snd_vec_store_chk #(
    parameter int STORE_ENTRIES = 128,
    parameter int STORE_W       = 7,
    parameter int VEC_STORE_MAX = 96,
    parameter int VEC_CNT_W     = 7,
    parameter int ENTRY_W       = 7,
    parameter int CONTEXTS      = 4
) (
    input logic                          clk,
    input logic                          rst_n,

    // Store takes at acceptance and returns from the execute stage
    input logic                          take,
    input logic [           STORE_W-1:0] take_idx,
    input logic                          take_vec,
    input logic                          free,
    input logic [           STORE_W-1:0] free_idx,
    input logic                          free_vec,
    input logic [         VEC_CNT_W-1:0] vec_count,

    // Vector adds in and out
    input logic                          vec_in,
    input logic [                   1:0] vec_in_ctx,
    input logic                          vec_out,
    input logic [                   1:0] vec_out_ctx,
    input logic [CONTEXTS*ENTRY_W-1:0]   ctx_entry
);

  // --------------------------------------------------------------------------
  // Entries held, and those held by vector ops
  // --------------------------------------------------------------------------

  logic [STORE_ENTRIES-1:0] held_q;
  logic [STORE_ENTRIES-1:0] vec_held_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q     <= '0;
      vec_held_q <= '0;
    end else begin
      if (free) begin
        held_q[free_idx]     <= 1'b0;
        vec_held_q[free_idx] <= 1'b0;
      end
      if (take) begin
        held_q[take_idx]     <= 1'b1;
        vec_held_q[take_idx] <= take_vec;
      end
    end
  end

  a_take_free :
  assert property (@(posedge clk) disable iff (!rst_n) take |-> !held_q[take_idx])
  else $error("snd_vec_store_chk %m: store entry %0d taken while held", take_idx);

  a_free_held :
  assert property (@(posedge clk) disable iff (!rst_n) free |-> held_q[free_idx])
  else $error("snd_vec_store_chk %m: store entry %0d returned while free", free_idx);

  a_free_kind :
  assert property (@(posedge clk) disable iff (!rst_n) free |-> (vec_held_q[free_idx] == free_vec))
  else $error("snd_vec_store_chk %m: store entry %0d returned by an op of the other kind", free_idx);

  a_vec_count :
  assert property (@(posedge clk) disable iff (!rst_n) vec_count == VEC_CNT_W'($countones(vec_held_q)))
  else $error("snd_vec_store_chk %m: vector count %0d, vector ops hold %0d entries", vec_count,
              $countones(vec_held_q));

  a_vec_limit :
  assert property (@(posedge clk) disable iff (!rst_n) vec_count <= VEC_CNT_W'(VEC_STORE_MAX))
  else $error("snd_vec_store_chk %m: vector ops hold %0d entries, past the limit", vec_count);

  // --------------------------------------------------------------------------
  // A vector result lands in its own context, on the line it was issued for
  // --------------------------------------------------------------------------

  logic [ENTRY_W+1:0] issued_q[$];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issued_q.delete();
    end else begin
      if (vec_out) begin
        if (issued_q.size() == 0) begin
          $error("snd_vec_store_chk %m: vector result with no vector op in the adder");
        end else begin
          logic [ENTRY_W+1:0] issued;
          issued = issued_q.pop_front();
          if (issued[1:0] != vec_out_ctx || issued[ENTRY_W+1:2] != ctx_entry[vec_out_ctx*ENTRY_W+:ENTRY_W]) begin
            $error("snd_vec_store_chk %m: vector result for context %0d entry %0d lands in context %0d entry %0d",
                   issued[1:0], issued[ENTRY_W+1:2], vec_out_ctx, ctx_entry[vec_out_ctx*ENTRY_W+:ENTRY_W]);
          end
        end
      end
      if (vec_in) issued_q.push_back({ctx_entry[vec_in_ctx*ENTRY_W+:ENTRY_W], vec_in_ctx});
    end
  end

  a_vec_latency :
  assert property (@(posedge clk) disable iff (!rst_n) vec_in |-> ##3 vec_out)
  else $error("snd_vec_store_chk %m: vector result not out 3 cycles after its op");

endmodule
