// ============================================================================
// snd_tracker_alloc_chk.sv : bound checks of buffer allocation and event targets
// ============================================================================

module snd_tracker_alloc_chk #(
    parameter int ENTRIES  = 128,
    parameter int ENTRY_W  = 7,
    parameter int BUFFERS  = 64,
    parameter int BUF_W    = 6,
    parameter int CONTEXTS = 4
) (
    input logic                        clk,
    input logic                        rst_n,
    input logic [                 1:0] bank_has,
    input logic [           BUF_W-1:0] pick0,
    input logic [           BUF_W-1:0] pick1,
    input logic                        lone_ok,
    input logic                        lone_bank,
    input logic [           BUF_W-1:0] lone_buf,
    input logic                        save_ok,
    input logic                        save_bank,
    input logic [           BUF_W-1:0] save_buf,
    input logic                        reread_ok,
    input logic                        reread_bank,
    input logic [           BUF_W-1:0] reread_buf,
    input logic                        req_ok,
    input logic                        req_bank,
    input logic [           BUF_W-1:0] req_buf,
    input logic [         BUFFERS-1:0] alloc_mask,

    // Events and the state of the entry each one names
    input logic [                 2:0] ent_state   [0:ENTRIES-1],
    input logic                        fill_valid,
    input logic [         ENTRY_W-1:0] fill_id,
    input logic                        dec_valid,
    input logic [         ENTRY_W-1:0] dec_entry,
    input logic [        CONTEXTS-1:0] seq_end_req,
    input logic [CONTEXTS*ENTRY_W-1:0] seq_entry,
    input logic                        wb_go,
    input logic [         ENTRY_W-1:0] wb_entry
);

  localparam logic [2:0] ENT_FILL = 3'd1;
  localparam logic [2:0] ENT_RUN = 3'd3;
  localparam logic [2:0] ENT_IDLE = 3'd4;

  // --------------------------------------------------------------------------
  // Allocation
  // --------------------------------------------------------------------------

  wire [3:0] taken = {req_ok, reread_ok, save_ok, lone_ok};
  wire [3:0] banks = {req_bank, reread_bank, save_bank, lone_bank};
  wire [BUF_W-1:0] bufs[4] = '{lone_buf, save_buf, reread_buf, req_buf};
  wire [3:0] on_bank0 = taken & ~banks;
  wire [3:0] on_bank1 = taken & banks;

  a_bank0_once : assert property (@(posedge clk) disable iff (!rst_n) $countones(on_bank0) <= 1)
  else $error("snd_tracker_alloc_chk %m: %0d allocations in bank 0 in one cycle", $countones($sampled(on_bank0)));

  a_bank1_once : assert property (@(posedge clk) disable iff (!rst_n) $countones(on_bank1) <= 1)
  else $error("snd_tracker_alloc_chk %m: %0d allocations in bank 1 in one cycle", $countones($sampled(on_bank1)));

  a_bank_has : assert property (@(posedge clk) disable iff (!rst_n)
      ((on_bank0 == '0) || bank_has[0]) && ((on_bank1 == '0) || bank_has[1]))
  else $error("snd_tracker_alloc_chk %m: allocation from a bank with no free buffer (free banks %b)",
                $sampled(bank_has));

  a_mask_count : assert property (@(posedge clk) disable iff (!rst_n) $countones(alloc_mask) == $countones(taken))
  else $error("snd_tracker_alloc_chk %m: %0d allocations for %0d buffers", $countones($sampled(taken)),
                $countones($sampled(alloc_mask)));

  for (genvar k = 0; k < 4; k++) begin : g_alloc
    a_buf_bank : assert property (@(posedge clk) disable iff (!rst_n)
        taken[k] |-> (bufs[k][0] == banks[k]) && (bufs[k] == (banks[k] ? pick1 : pick0)))
    else $error("snd_tracker_alloc_chk %m: allocation %0d takes buffer %0d outside its bank pick", k + 1,
                $sampled(bufs[k]));
  end

  // --------------------------------------------------------------------------
  // Events name entries in the matching state
  // --------------------------------------------------------------------------

  a_fill_target : assert property (@(posedge clk) disable iff (!rst_n) fill_valid |-> ent_state[fill_id] == ENT_FILL)
  else $error("snd_tracker_alloc_chk %m: fill for entry %0d in state %0d", $sampled(fill_id),
                $sampled(ent_state[fill_id]));

  a_dec_target : assert property (@(posedge clk) disable iff (!rst_n)
      dec_valid |-> ent_state[dec_entry] inside {ENT_FILL, ENT_RUN})
  else $error("snd_tracker_alloc_chk %m: decoded fill for entry %0d in state %0d", $sampled(dec_entry),
                $sampled(ent_state[dec_entry]));

  a_wb_target : assert property (@(posedge clk) disable iff (!rst_n) wb_go |-> ent_state[wb_entry] == ENT_IDLE)
  else $error("snd_tracker_alloc_chk %m: write-back of entry %0d in state %0d", $sampled(wb_entry),
                $sampled(ent_state[wb_entry]));

  for (genvar c = 0; c < CONTEXTS; c++) begin : g_end
    a_end_target : assert property (@(posedge clk) disable iff (!rst_n)
        seq_end_req[c] |-> ent_state[seq_entry[ENTRY_W*c+:ENTRY_W]] == ENT_RUN)
    else $error("snd_tracker_alloc_chk %m: context %0d ends entry %0d in state %0d", c,
                $sampled(seq_entry[ENTRY_W*c+:ENTRY_W]), $sampled(ent_state[seq_entry[ENTRY_W*c+:ENTRY_W]]));
  end

endmodule
