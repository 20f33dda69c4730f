# ============================================================================
# Makefile : lint, test, elab and model targets
# ============================================================================

include tools/tools.mk

BUILD     ?= build
SEED      ?= 1
RTL_F     := rtl/snd_top.f
TEST_LIST := $(sort $(wildcard dv/lists/*.list))
RTL_SRC   := $(shell sed -n 's/^\([^+#-].*\.v\)$$/\1/p' $(RTL_F))

.PHONY: all lint lint-verilator lint-slang lint-format test elab model clean

all: lint test elab

# ----------------------------------------------------------------------------
# Lint
# ----------------------------------------------------------------------------

lint: lint-verilator lint-slang lint-format

lint-verilator:
	verilator --lint-only -Wall -Irtl/include rtl/lint_waivers.vlt -f $(RTL_F) --top-module snd_top

lint-slang:
	slang -q -Irtl/include -f $(RTL_F) --top snd_top

lint-format:
	verible-verilog-format --verify --flagfile=rtl/.verible-format $(RTL_SRC)

# ----------------------------------------------------------------------------
# Simulation tests
# ----------------------------------------------------------------------------

test:
	SIM_CMD="$(SIM) $(SIM_FLAGS)" BUILD=$(BUILD)/test TESTS="$(TESTS)" python3 scripts/run_tests.py $(TEST_LIST)

# ----------------------------------------------------------------------------
# Structural checks of the whole design
# ----------------------------------------------------------------------------

elab:
	mkdir -p $(BUILD)/elab
	$(ELAB) $(ELAB_FLAGS) -f $(RTL_F) > $(BUILD)/elab/elab.log 2>&1 || (cat $(BUILD)/elab/elab.log; exit 1)
	cat $(BUILD)/elab/elab.log

# ----------------------------------------------------------------------------
# Protocol models, outside CI
# ----------------------------------------------------------------------------

model:
	$(MAKE) -C model

clean:
	rm -rf $(BUILD)
