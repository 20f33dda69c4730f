# ============================================================================
# config.mk : stock flow settings of the reduced engine
# ============================================================================

# Read by the stock flow as DESIGN_CONFIG from make pnr, which gives the
# netlist of the reduced engine in SYNTH_NETLIST_FILES and the include
# folder of its sizes in VERILOG_INCLUDE_DIRS.

# ----------------------------------------------------------------------------
# Design
# ----------------------------------------------------------------------------

export PLATFORM             = asap7
export DESIGN_NAME          = snd_top
export DESIGN_NICKNAME      = snd_top
export VERILOG_FILES        = $(wildcard $(dir $(DESIGN_CONFIG))../rtl/*/*.v)
export SDC_FILE             = $(dir $(DESIGN_CONFIG))snd_top.sdc

# ----------------------------------------------------------------------------
# RAM macros
# ----------------------------------------------------------------------------

export ADDITIONAL_LEFS      = $(foreach macro,fakeregfile_32x46 fakeregfile_64x64 fakeregfile_128x64,$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS      = $(foreach macro,fakeregfile_32x46 fakeregfile_64x64 fakeregfile_128x64,$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY      = fake.*
export MACRO_PLACE_HALO     = 2 2

# ----------------------------------------------------------------------------
# Corners
# ----------------------------------------------------------------------------

export CORNER               = WC
export CORNERS              = WC BC
export WC_LIB_FILES         = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES         = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# ----------------------------------------------------------------------------
# Floorplan and placement
# ----------------------------------------------------------------------------

export CORE_UTILIZATION     = 40
export PLACE_DENSITY        = 0.60

# ----------------------------------------------------------------------------
# Timing repair
# ----------------------------------------------------------------------------

# Hold is repaired on global route estimates. The margin covers the change
# to the parasitics extracted after detailed routing.
export HOLD_SLACK_MARGIN    = 20

# rst_n reaches every reset pin without a buffer until placement buffers it.
# Its paths are cut for the timing repair of the floorplan and restored
# before the floorplan is written.
export PRE_FLOORPLAN_TCL    = $(dir $(DESIGN_CONFIG))pnr_unplaced.tcl
export POST_FLOORPLAN_TCL   = $(dir $(DESIGN_CONFIG))pnr_placed.tcl

# The port budgets follow the clock tree at each corner
export PRE_CTS_TCL          = $(dir $(DESIGN_CONFIG))pnr_ports.tcl

# ----------------------------------------------------------------------------
# Slew and load repair
# ----------------------------------------------------------------------------

# Share of the slew and capacitance limits, in percent, that each repair
# keeps in hand for the growth from estimated to extracted wires
export SLEW_MARGIN          = 20
export CAP_MARGIN           = 20

# Buffers of the timing repair in global route are held to the limits again
export POST_GLOBAL_ROUTE_TCL = $(dir $(DESIGN_CONFIG))pnr_limits.tcl

# ----------------------------------------------------------------------------
# Reports
# ----------------------------------------------------------------------------

# Worst slack, slew and load limits of each corner and the routing counts,
# for the report reader
export POST_FINAL_REPORT_TCL = $(dir $(DESIGN_CONFIG))pnr_final.tcl
