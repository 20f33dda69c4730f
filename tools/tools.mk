# ============================================================================
# tools.mk : commands of the installed simulator and synthesis tools
# ============================================================================

# Simulator: compile and run one test
SIM          ?= poppy sim
SIM_FLAGS    ?= --timescale 1ns/1ps
SIM_SEED_OPT ?= --seed
SIM_RANDOM_INIT ?= --two-state=random:$(SEED) --two-state-module snd_top

# Synthesis read of the whole design for latches, loops and drivers
ELAB         ?= gatesyn lint
ELAB_FLAGS   ?= --top snd_top --rules chip --no-latches
