# ============================================================================
# config.mk : open flow settings for ASAP7 at 320 MHz
# ============================================================================

# Read by the stock flow as DESIGN_CONFIG. SND_TOP names the block (the whole
# engine, or one unit or its timing wrapper) and SND_NETLIST its netlist from
# make synth or make synth-unit, which the flow takes in place of its own
# synthesis.

SND_ROOT    := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
SND_TOP     ?= snd_top
SND_NETLIST ?= $(SND_ROOT)/build/syn/$(SND_TOP)/$(SND_TOP).v
SND_MACROS   = fakeregfile_32x46 fakeregfile_64x64 fakeregfile_128x64

# ----------------------------------------------------------------------------
# Design
# ----------------------------------------------------------------------------

export PLATFORM             = asap7
export DESIGN_NAME          = $(SND_TOP)
export DESIGN_NICKNAME      = $(SND_TOP)
export VERILOG_FILES        = $(wildcard $(SND_ROOT)/rtl/*/*.v)
export VERILOG_INCLUDE_DIRS = $(SND_ROOT)/rtl/include
export SYNTH_NETLIST_FILES  = $(SND_NETLIST)
export SDC_FILE             = $(SND_ROOT)/syn/snd_top.sdc

# ----------------------------------------------------------------------------
# RAM macros
# ----------------------------------------------------------------------------

export ADDITIONAL_LEFS      = $(foreach macro,$(SND_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS      = $(foreach macro,$(SND_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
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
# Floorplan
# ----------------------------------------------------------------------------

export CORE_UTILIZATION     = 40
export PLACE_DENSITY        = 0.60
