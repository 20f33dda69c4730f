# ============================================================================
# tools.mk : commands of the installed simulator and synthesis tools
# ============================================================================

# ----------------------------------------------------------------------------
# Simulator (Poppy)
# ----------------------------------------------------------------------------

# One test is SIM SIM_FLAGS followed by SIM_ARGS, in which the test runner
# fills in {filelist}, {top} and {seed}
SIM             ?= poppy sim
SIM_FLAGS       ?= --timescale 1ns/1ps
SIM_ARGS        ?= -f {filelist} --top {top} --seed {seed}
SIM_SEED_OPT    ?= --seed

# Random start state of every instance of {module}
SIM_RANDOM_INIT ?= --two-state=random:{seed} --two-state-module {module}

# ----------------------------------------------------------------------------
# Synthesis read of the whole design (gatesyn)
# ----------------------------------------------------------------------------

# Refuses latches, combinational loops, undriven and multiply driven nets.
# The macro models are read as trusted declarations and stay black boxes.
# SYNTHESIS is defined by the tool itself.
ELAB            ?= gatesyn lint
ELAB_FLAGS      ?= --top snd_top --rules chip --no-latches
ELAB_MACROS     ?= $(foreach model,$(MACRO_MODELS),--ours $(model)) --blackbox '$(MACRO_NAMES)'
ELAB_FILELIST   ?= -f

# ----------------------------------------------------------------------------
# Synthesis and timing at the slow corner (gatesyn)
# ----------------------------------------------------------------------------

# tools/synth.sh runs tools/synth.tcl on the SYN_* variables that the
# Makefile passes in the environment. The netlist, the reports, synth.log and
# summary.txt go into SYN_OUT. The script defines SYNTHESIS for the RAM
# wrapper.
SYN             ?= gatesyn
SYN_EFFORT      ?= high
SYN_THREADS     ?= $(shell nproc)
SYN_RUN          = SYN='$(SYN)' sh tools/synth.sh
