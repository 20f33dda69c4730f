// ============================================================================
// snd_regs_chk.sv : bound checks of the APB register port
// ============================================================================

module snd_regs_chk #(
    parameter int                ADDR_W    = 12,
    parameter int                DATA_W    = 32,
    parameter logic [ADDR_W-1:0] MODE_ADDR = 12'h004,
    parameter int                MODE_X8   = 3
) (
    input logic              clk,
    input logic              rst_n,
    input logic              apb_psel,
    input logic              apb_penable,
    input logic              apb_pwrite,
    input logic [ADDR_W-1:0] apb_paddr,
    input logic [DATA_W-1:0] apb_pwdata,
    input logic [       3:0] apb_pstrb,
    input logic              apb_pready,
    input logic [DATA_W-1:0] apb_prdata,
    input logic              apb_pslverr,
    input logic              cfg_ecc_x8
);

  wire access = apb_psel && apb_penable;

  // --------------------------------------------------------------------------
  // Requester side
  // --------------------------------------------------------------------------

  a_setup_first : assert property (@(posedge clk) disable iff (!rst_n)
      access |-> $past(apb_psel && !apb_penable) || $past(access && !apb_pready) || !$past(rst_n))
  else $error("snd_regs_chk %m: access phase without a setup phase");

  a_setup_then_access : assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && apb_psel && !apb_penable |=> access)
  else $error("snd_regs_chk %m: setup phase not followed by its access phase");

  a_stable : assert property (@(posedge clk) disable iff (!rst_n)
      access |-> $stable(apb_paddr) && $stable(apb_pwrite) && $stable(apb_pwdata) && $stable(apb_pstrb))
  else $error("snd_regs_chk %m: address, direction or data changed between setup and access");

  a_request_known : assert property (@(posedge clk) disable iff (!rst_n)
      !$isunknown({apb_psel, apb_penable}) && (!apb_psel || !$isunknown({apb_pwrite, apb_paddr})))
  else $error("snd_regs_chk %m: unknown select, enable, direction or address");

  // --------------------------------------------------------------------------
  // Completer side
  // --------------------------------------------------------------------------

  a_no_wait : assert property (@(posedge clk) disable iff (!rst_n) access |-> apb_pready)
  else $error("snd_regs_chk %m: wait state inserted");

  a_error_in_access : assert property (@(posedge clk) disable iff (!rst_n) apb_pslverr |-> access)
  else $error("snd_regs_chk %m: PSLVERR outside an access phase");

  a_error_data_zero : assert property (@(posedge clk) disable iff (!rst_n)
      access && !apb_pwrite && apb_pslverr |-> apb_prdata == '0)
  else $error("snd_regs_chk %m: read error with PRDATA %h", apb_prdata);

  a_response_known : assert property (@(posedge clk) disable iff (!rst_n)
      !$isunknown({apb_pready, apb_pslverr}) && (!access || apb_pwrite || !$isunknown(apb_prdata)))
  else $error("snd_regs_chk %m: unknown ready, error or read data");

  // Checked with the clock alone, since the reset is what is under test
  a_ready_low_in_reset : assert property (@(posedge clk) !rst_n |-> !apb_pready)
  else $error("snd_regs_chk %m: PREADY high in reset");

  // PREADY leaves a flop, so it is low in the first cycle after reset
  a_ready_first_cycle : assert property (@(posedge clk) rst_n && !$past(rst_n) |-> !apb_pready)
  else $error("snd_regs_chk %m: PREADY high in the first cycle after reset");

  a_ready_after_reset : assert property (@(posedge clk) rst_n && $past(rst_n) |-> apb_pready)
  else $error("snd_regs_chk %m: PREADY low after the first cycle after reset");

  // --------------------------------------------------------------------------
  // ECC mode
  // --------------------------------------------------------------------------

  // MODE.ECC_X8 reaches the pipelines and the error log from the cycle after
  // the access phase of its write, and changes at no other time
  wire mode_write = access && apb_pwrite && apb_paddr == MODE_ADDR && apb_pstrb[0];

  a_ecc_x8_write : assert property (@(posedge clk) disable iff (!rst_n)
      mode_write |=> cfg_ecc_x8 == $past(apb_pwdata[MODE_X8]))
  else $error("snd_regs_chk %m: ECC_X8 output %b after a write of %b", cfg_ecc_x8, $past(apb_pwdata[MODE_X8]));

  a_ecc_x8_hold : assert property (@(posedge clk) disable iff (!rst_n) !mode_write |=> $stable(cfg_ecc_x8))
  else $error("snd_regs_chk %m: ECC_X8 output changed without a MODE write");

  a_ecc_x8_reset : assert property (@(posedge clk) !rst_n |-> !cfg_ecc_x8)
  else $error("snd_regs_chk %m: ECC_X8 output set in reset");

endmodule
