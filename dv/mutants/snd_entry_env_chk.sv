// ============================================================================
// snd_entry_env_chk.sv : entry table events that name a live entry
// ============================================================================

module snd_entry_env_chk (
    input logic       clk,
    input logic       rst_n,
    input logic       acc_go,
    input logic       hit,
    input logic [6:0] acc_entry,
    input logic       fill_load,
    input logic [6:0] fill_id,
    input logic       dec_valid,
    input logic [6:0] dec_entry,
    input logic [2:0] ent_state[0:127]
);

  localparam logic [2:0] ENT_FREE = 3'd0;

  // The M22 equivalence proof assumes these three at the table's inputs
  a_hit_live : assert property (@(posedge clk) disable iff (!rst_n)
      acc_go && hit |-> ent_state[acc_entry] != ENT_FREE)
  else $error("snd_entry_env_chk %m: accepted hit names FREE entry %0d", $sampled(acc_entry));

  a_fill_load_live : assert property (@(posedge clk) disable iff (!rst_n)
      fill_load |-> ent_state[fill_id] != ENT_FREE)
  else $error("snd_entry_env_chk %m: fill loads FREE entry %0d into a context", $sampled(fill_id));

  a_dec_live : assert property (@(posedge clk) disable iff (!rst_n)
      dec_valid |-> ent_state[dec_entry] != ENT_FREE)
  else $error("snd_entry_env_chk %m: decoded fill for FREE entry %0d", $sampled(dec_entry));

endmodule

bind snd_entry_table snd_entry_env_chk u_snd_entry_env_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .acc_go   (acc_go),
    .hit      (hit),
    .acc_entry(acc_entry),
    .fill_load(fill_load),
    .fill_id  (fill_id),
    .dec_valid(dec_valid),
    .dec_entry(dec_entry),
    .ent_state(ent_state_q)
);
