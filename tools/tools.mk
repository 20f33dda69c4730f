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

# ----------------------------------------------------------------------------
# Place and route (laypnr under the stock flow)
# ----------------------------------------------------------------------------

# The stock flow of FLOW_HOME runs each of its steps in laypnr, which takes
# OpenROAD's commands. PNR_FLOW is the flow's make command, to which the
# Makefile adds the design's variables and targets.
PNR_EXE         ?= $(shell command -v laypnr)
PNR_CORES       ?= 4

# The clock tree's skew limit defaults to 10% of the period, which left the
# RAM macros' clock pins 450 ps ahead of the registers. At 100 ps they come
# within about 100 ps of the registers after routing.
PNR_CTS_ARGS    ?= -max_skew 100

PNR_FLOW         = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile OPENROAD_EXE='$(PNR_EXE)' \
                   NUM_CORES=$(PNR_CORES) CTS_ARGS='$(PNR_CTS_ARGS)'

# ----------------------------------------------------------------------------
# Equivalence (eqcheck)
# ----------------------------------------------------------------------------

# tools/equiv.sh has gatesyn ref write the reference of the RTL and proves
# each netlist against it with eqcheck, in a folder of its own. A proof
# passes on exit 0 with the verdict EQUIVALENT in the report, and nothing else.
EQUIV           ?= eqcheck
EQUIV_REF       ?= gatesyn ref
EQUIV_BUDGET    ?= 3600
EQUIV_THREADS   ?= 2
EQUIV_RUN        = EQUIV='$(EQUIV)' EQUIV_REF='$(EQUIV_REF)' EQUIV_BUDGET='$(EQUIV_BUDGET)' \
                   EQUIV_THREADS='$(EQUIV_THREADS)' sh tools/equiv.sh

# ----------------------------------------------------------------------------
# Gate-level simulation (Poppy)
# ----------------------------------------------------------------------------

# Netlists run in four states from unknown, with the platform's cell models
# and their specify blocks off. The cell and RAM macro models are read as
# libraries, so that their unused modules never become tops. The test runner
# fills in {filelist}, {top} and {seed} as for the RTL tests.
GATE_SIM        ?= poppy sim
GATE_SIM_FLAGS  ?= --timescale 1ns/1ps -nospecify
GATE_SIM_ARGS   ?= -f {filelist} --top {top} --seed {seed}
gate_libraries   = $(foreach file,$(1),-v $(file))
