// ============================================================================
// snd_regs_chk.sv : bound checks of the APB register port
// ============================================================================

module snd_regs_chk #(
    parameter int                ADDR_W    = 12,
    parameter int                DATA_W    = 32,
    parameter logic [ADDR_W-1:0] MODE_ADDR = 12'h004,
    parameter int                MODE_X8   = 3,
    parameter logic [ADDR_W-1:0] CTRL_ADDR  = 12'h090,
    parameter logic [ADDR_W-1:0] QUERY_ADDR = 12'h094,
    parameter logic [ADDR_W-1:0] LIMIT_ADDR = 12'h0a0,
    parameter logic [ADDR_W-1:0] HELD_ADDR  = 12'h0c0,
    parameter logic [ADDR_W-1:0] CLASS_ADDR = 12'h1c0,
    parameter int                CLASSES    = 4,
    parameter int                CNT_W      = 11,
    parameter int                LINES_W    = 8,
    parameter int                YIELD_W    = 7,
    parameter int                SRC_W      = 8,
    parameter int                TABLE_W    = 512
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
    input logic                       cfg_ecc_x8,
    input logic                       cfg_admit_enable,
    input logic [        YIELD_W-1:0] cfg_yield_ops,
    input logic [CLASSES*CNT_W-1:0]   cfg_limit_req,
    input logic [CLASSES*CNT_W-1:0]   cfg_limit_class,
    input logic [CLASSES*LINES_W-1:0] cfg_limit_lines,
    input logic [        TABLE_W-1:0] cfg_class,
    input logic [        CLASSES-1:0] admit_held_clear,
    input logic [          SRC_W-1:0] admit_query_src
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

  // --------------------------------------------------------------------------
  // Admission settings
  // --------------------------------------------------------------------------

  // Each setting changes only in the cycle after the access phase of a write
  // to its own bytes, and resets to the reset value of its register
  wire write_access = access && apb_pwrite && apb_pready;
  wire ctrl_write = write_access && apb_paddr == CTRL_ADDR;
  wire query_write = write_access && apb_paddr == QUERY_ADDR && apb_pstrb[0];
  wire limit_write = write_access && apb_paddr[1:0] == 2'b00 && apb_paddr >= LIMIT_ADDR &&
      apb_paddr < LIMIT_ADDR + 4 * CLASSES && apb_pstrb != '0;
  wire class_write = write_access && apb_paddr[1:0] == 2'b00 && apb_paddr >= CLASS_ADDR &&
      apb_paddr < CLASS_ADDR + TABLE_W / 8 && apb_pstrb != '0;

  a_enable_write : assert property (@(posedge clk) disable iff (!rst_n)
      ctrl_write && apb_pstrb[0] |=> cfg_admit_enable == $past(apb_pwdata[0]))
  else $error("snd_regs_chk %m: ADMIT_CTRL.ENABLE output %b after a write of %b", cfg_admit_enable,
              $past(apb_pwdata[0]));

  a_enable_hold : assert property (@(posedge clk) disable iff (!rst_n)
      !(ctrl_write && apb_pstrb[0]) |=> $stable(cfg_admit_enable))
  else $error("snd_regs_chk %m: ADMIT_CTRL.ENABLE output changed without a write");

  a_yield_write : assert property (@(posedge clk) disable iff (!rst_n)
      ctrl_write && apb_pstrb[1] |=> cfg_yield_ops == $past(apb_pwdata[8+:YIELD_W]))
  else $error("snd_regs_chk %m: YIELD_OPS output %0d after a write of %0d", cfg_yield_ops,
              $past(apb_pwdata[8+:YIELD_W]));

  a_yield_hold : assert property (@(posedge clk) disable iff (!rst_n)
      !(ctrl_write && apb_pstrb[1]) |=> $stable(cfg_yield_ops))
  else $error("snd_regs_chk %m: YIELD_OPS output changed without a write");

  a_query_write : assert property (@(posedge clk) disable iff (!rst_n)
      query_write |=> admit_query_src == $past(apb_pwdata[SRC_W-1:0]))
  else $error("snd_regs_chk %m: ADMIT_QUERY.REQUESTER output %0d after a write of %0d", admit_query_src,
              $past(apb_pwdata[SRC_W-1:0]));

  a_query_hold : assert property (@(posedge clk) disable iff (!rst_n) !query_write |=> $stable(admit_query_src))
  else $error("snd_regs_chk %m: ADMIT_QUERY.REQUESTER output changed without a write");

  a_limits_hold : assert property (@(posedge clk) disable iff (!rst_n)
      !limit_write |=> $stable({cfg_limit_req, cfg_limit_class, cfg_limit_lines}))
  else $error("snd_regs_chk %m: a limit output changed without an ADMIT_LIMIT write");

  a_class_hold : assert property (@(posedge clk) disable iff (!rst_n) !class_write |=> $stable(cfg_class))
  else $error("snd_regs_chk %m: the class table changed without an ADMIT_CLASS write");

  // A clear pulse of ADMIT_HELDn for exactly each write to it with a strobe
  genvar n;
  for (n = 0; n < CLASSES; n++) begin : g_held
    a_held_clear : assert property (@(posedge clk) disable iff (!rst_n)
        admit_held_clear[n] == (write_access && apb_paddr == HELD_ADDR + 4 * n && apb_pstrb != '0))
    else $error("snd_regs_chk %m: ADMIT_HELD%0d clear is %b in a cycle without its write", n, admit_held_clear[n]);
  end

  // Checked with the clock alone, since the reset is what is under test
  a_admit_reset : assert property (@(posedge clk)
      !rst_n |-> !cfg_admit_enable && cfg_yield_ops == 64 && admit_query_src == '0 && cfg_limit_req == '1 &&
      cfg_limit_class == '1 && cfg_limit_lines == '1 && cfg_class == '0 && admit_held_clear == '0)
  else $error("snd_regs_chk %m: an admission setting away from its reset value in reset");

  a_admit_known : assert property (@(posedge clk) disable iff (!rst_n)
      !$isunknown({cfg_admit_enable, cfg_yield_ops, cfg_limit_req, cfg_limit_class, cfg_limit_lines, cfg_class,
                   admit_held_clear, admit_query_src}))
  else $error("snd_regs_chk %m: unknown admission setting or clear");

endmodule
