# ============================================================================
# Makefile : lint, test, elab and model targets
# ============================================================================

include tools/tools.mk

BUILD        ?= build
RTL_F        := rtl/snd_top.f
SYN_F        := rtl/snd_syn.f
WAIVERS      := rtl/lint_waivers.vlt
TEST_LIST    := $(sort $(wildcard dv/lists/*.list))
RTL_SRC      := $(shell sed -n 's/^\([^+#/-].*\.v\)$$/\1/p' $(RTL_F))

# RAM macros of the platform and their simulation models
MACRO_NAMES  := fakeregfile_32x46 fakeregfile_64x64 fakeregfile_128x64
MACRO_MODELS := $(patsubst %,dv/models/%.v,$(MACRO_NAMES))

.PHONY: all lint lint-verilator-sim lint-verilator-syn lint-slang-sim lint-slang-syn lint-format header-check test \
        elab model clean

all: lint test elab

# ----------------------------------------------------------------------------
# Lint of the simulation build and of the synthesis build
# ----------------------------------------------------------------------------

lint: lint-verilator-sim lint-verilator-syn lint-slang-sim lint-slang-syn lint-format

lint-verilator-sim:
	verilator --lint-only -Wall -Irtl/include $(WAIVERS) -f $(RTL_F) --top-module snd_top

lint-verilator-syn:
	verilator --lint-only -Wall -Irtl/include -DSYNTHESIS $(WAIVERS) $(MACRO_MODELS) -f $(SYN_F) --top-module snd_top

lint-slang-sim:
	slang -q -Irtl/include -f $(RTL_F) --top snd_top

lint-slang-syn:
	slang -q -Irtl/include -DSYNTHESIS $(MACRO_MODELS) -f $(SYN_F) --top snd_top

lint-format:
	@command -v verible-verilog-format > /dev/null || { echo "lint-format: verible-verilog-format not found"; exit 1; }
	@status=0; \
	for file in $(RTL_SRC); do \
	  verible-verilog-format --verify --flagfile=rtl/.verible-format $$file > /dev/null 2>&1 || \
	    { echo "lint-format: $$file is not in the house format"; status=1; }; \
	done; \
	echo "lint-format: $(words $(RTL_SRC)) files checked"; \
	exit $$status

# ----------------------------------------------------------------------------
# Register header against the RTL register map
# ----------------------------------------------------------------------------

header-check:
	mkdir -p $(BUILD)/sw
	cc -std=c99 -Wall -Wextra -Werror -pedantic -O1 -Isw -o $(BUILD)/sw/snd_regs_dump sw/snd_regs_dump.c
	$(BUILD)/sw/snd_regs_dump > $(BUILD)/sw/snd_regs_dump.txt
	python3 scripts/check_regs_header.py rtl/include/snd_regs.vh rtl/include/snd_params.vh sw/snd_regs.h \
	    $(BUILD)/sw/snd_regs_dump.txt

# ----------------------------------------------------------------------------
# Simulation tests
# ----------------------------------------------------------------------------

test: header-check
	SIM_CMD='$(SIM) $(SIM_FLAGS)' SIM_ARGS='$(SIM_ARGS)' SIM_RANDOM_INIT='$(SIM_RANDOM_INIT)' \
	    BUILD=$(BUILD)/test TESTS='$(TESTS)' python3 scripts/run_tests.py $(TEST_LIST)

# ----------------------------------------------------------------------------
# Structural read of the synthesis build by synthesis
# ----------------------------------------------------------------------------

elab:
	mkdir -p $(BUILD)/elab
	$(ELAB) $(ELAB_FLAGS) $(ELAB_MACROS) $(ELAB_FILELIST) $(SYN_F) > $(BUILD)/elab/elab.log 2>&1; \
	    status=$$?; cat $(BUILD)/elab/elab.log; echo "elab: exit $$status"; exit $$status

# ----------------------------------------------------------------------------
# Protocol models, outside CI
# ----------------------------------------------------------------------------

model:
	$(MAKE) -C model

clean:
	rm -rf $(BUILD)

# ============================================================================
# Synthesis and early timing
# ============================================================================

# Slow corner of the ASAP7 platform of the open flow, RVT cells. The RAM
# macros come last because the first library sets the units.
FLOW_HOME      ?= /opt/orfs/flow
SYN_PLATFORM   ?= $(FLOW_HOME)/platforms/asap7
SYN_CELL_GROUPS = AO_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz OA_RVT_SS_nldm_211120.lib.gz \
                  SEQ_RVT_SS_nldm_220123.lib SIMPLE_RVT_SS_nldm_211120.lib.gz
SYN_MACROS      = fakeregfile_32x46 fakeregfile_64x64 fakeregfile_128x64
SYN_LIBS        = $(patsubst %,$(SYN_PLATFORM)/lib/NLDM/asap7sc7p5t_%,$(SYN_CELL_GROUPS)) \
                  $(patsubst %,$(SYN_PLATFORM)/lib/NLDM/%.lib,$(SYN_MACROS))
SYN_LEFS        = $(SYN_PLATFORM)/lef/asap7_tech_1x_201209.lef $(SYN_PLATFORM)/lef/asap7sc7p5t_28_R_1x_220121a.lef \
                  $(patsubst %,$(SYN_PLATFORM)/lef/%.lef,$(SYN_MACROS))
SYN_DONT_USE    = *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*
SYN_SDC         = syn/snd_top.sdc
SYN_FILELIST    = rtl/snd_syn.f
SYN_DIR         = $(BUILD)/syn

# Largest array that may be built from flops, the RAM wrapper's own limit
SYN_MEMORY_BITS = 4096

# A unit with a timing wrapper in syn/ is synthesized inside it. Modules
# below the unit are found by name in the RTL folders.
SYN_UNITS      ?= snd_amo_alu snd_fp_add snd_ecc_encoder snd_ecc_decoder snd_amo_port snd_resp_return snd_axi_front \
                  snd_axi_read snd_axi_write snd_axi_rob
UNIT_WRAP       = $(wildcard syn/$(UNIT)_wrap.v)
UNIT_TOP        = $(if $(UNIT_WRAP),$(UNIT)_wrap,$(UNIT))
UNIT_SRC        = $(if $(UNIT_WRAP),$(UNIT_WRAP),$(wildcard rtl/*/$(UNIT).v))
UNIT_LIBDIRS    = $(filter-out rtl/include,$(patsubst %/,%,$(wildcard rtl/*/)))

SYN_ENV = SYN_SDC='$(SYN_SDC)' SYN_LIBS='$(SYN_LIBS)' SYN_LEFS='$(SYN_LEFS)' SYN_DONT_USE='$(SYN_DONT_USE)' \
          SYN_EFFORT='$(SYN_EFFORT)' SYN_THREADS='$(SYN_THREADS)' SYN_INCDIRS='rtl/include' \
          SYN_MEMORY_MAX_BITS='$(SYN_MEMORY_BITS)'

# The summary of a run, or the end of its log where the run stopped early
syn_show = if [ $$status -ne 0 ]; then tail -n 30 $(1)/synth.log; fi; \
           if [ -f $(1)/summary.txt ]; then cat $(1)/summary.txt; fi

.PHONY: synth synth-unit synth-units

synth:
	@echo "synth: snd_top into $(SYN_DIR)/snd_top"
	@$(SYN_ENV) SYN_TOP=snd_top SYN_FILELIST='$(SYN_FILELIST)' SYN_OUT='$(SYN_DIR)/snd_top' $(SYN_RUN); \
	    status=$$?; $(call syn_show,$(SYN_DIR)/snd_top); echo "synth: exit $$status"; exit $$status

synth-unit:
	@test -n "$(UNIT)" || { echo "synth-unit: give UNIT=module"; exit 1; }
	@test -n "$(UNIT_SRC)" || { echo "synth-unit: no source for $(UNIT)"; exit 1; }
	@echo "synth-unit: $(UNIT_TOP) into $(SYN_DIR)/$(UNIT)"
	@$(SYN_ENV) SYN_TOP=$(UNIT_TOP) SYN_SOURCES='$(UNIT_SRC)' SYN_LIBDIRS='$(UNIT_LIBDIRS)' \
	    SYN_OUT='$(SYN_DIR)/$(UNIT)' $(SYN_RUN); \
	    status=$$?; $(call syn_show,$(SYN_DIR)/$(UNIT)); echo "synth-unit $(UNIT): exit $$status"; exit $$status

# Every unit of SYN_UNITS in turn, then one summary line each
synth-units:
	@status=0; \
	for unit in $(SYN_UNITS); do \
	  $(MAKE) --no-print-directory synth-unit UNIT=$$unit > /dev/null 2>&1 || status=1; \
	done; \
	for unit in $(SYN_UNITS); do \
	  summary=$(SYN_DIR)/$$unit/summary.txt; \
	  if [ -f $$summary ]; then \
	    awk -v unit=$$unit '{ value[$$1] = $$2 } END { printf "%-18s %7s cells %6s ps %5s ps  %s -> %s\n", unit, \
	        value["cells"], value["clock_slack"], value["speed_spare"], value["latest_from"], \
	        value["latest_to"] }' $$summary; \
	  else \
	    echo "$$unit: no summary, see $(SYN_DIR)/$$unit/synth.log"; \
	  fi; \
	done; \
	exit $$status

# ============================================================================
# Mutants: deliberate one-line faults, each applied to a copy of the RTL
# ============================================================================

MUTANT_TABLE   ?= dv/mutants/mutants.tsv
MUTANT_ENABLED ?= dv/mutants/enabled.txt
MUTANT_OPEN    ?= dv/mutants/open.txt
MUTANT_JOBS    ?= $(or $(JOBS),$(shell nproc))

# MUTANTS=<ids> runs those rows only. mutants-relocate writes each row's
# located file, line and text back into the table and runs nothing.
.PHONY: mutants mutants-relocate
mutants:
	SIM_CMD='$(SIM) $(SIM_FLAGS)' SIM_ARGS='$(SIM_ARGS)' SIM_RANDOM_INIT='$(SIM_RANDOM_INIT)' \
	    JOBS='$(MUTANT_JOBS)' MUTANTS='$(MUTANTS)' BUILD=$(abspath $(BUILD))/mutants \
	    python3 scripts/run_mutants.py $(MUTANT_TABLE) $(MUTANT_ENABLED) $(MUTANT_OPEN)

mutants-relocate:
	python3 scripts/run_mutants.py --relocate $(MUTANT_TABLE) $(MUTANT_ENABLED)

# ============================================================================
# Coverage and formal proofs
# ============================================================================

# Line, branch and cover-point coverage of every test list, measured in
# Verilator. Each testbench is built once and its tests run in parallel.
VERILATOR          ?= verilator
VERILATOR_COVERAGE ?= verilator_coverage
COV_BUILD          ?= $(BUILD)/coverage
COV_JOBS           ?= $(shell nproc)
COV_TARGET         ?= 90
COV_EXCLUDE        ?= dv/coverage/exclusions.txt
COV_PLAN           ?= doc/test_plan.rst
COV_VFLAGS         ?= --cc --exe --main --timing --assert --coverage-line --coverage-user dv/coverage/testbench.vlt \
                      --timescale 1ns/1ps --x-assign unique --x-initial unique -fno-inline \
                      --output-split 20000 --output-split-cfuncs 2000 -Irtl/include \
                      -Wno-fatal -Wno-lint -Wno-style -Wno-TIMESCALEMOD
COV_OPT            ?= OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1

# SymbiYosys proofs, one .sby file per property group. A task that runs past
# FORMAL_TIMEOUT seconds fails.
FORMAL_BUILD       ?= $(BUILD)/formal
FORMAL_SBY         := $(sort $(wildcard dv/formal/*.sby))
FORMAL_JOBS        ?= $(shell nproc)
FORMAL_TIMEOUT     ?= 900

.PHONY: coverage formal

coverage:
	COV_VERILATOR='$(VERILATOR)' COV_VFLAGS='$(COV_VFLAGS)' COV_OPT='$(COV_OPT)' \
	    COV_MERGE='$(VERILATOR_COVERAGE)' COV_BUILD='$(COV_BUILD)' COV_JOBS='$(COV_JOBS)' \
	    COV_TARGET='$(COV_TARGET)' COV_EXCLUDE='$(COV_EXCLUDE)' COV_PLAN='$(COV_PLAN)' TESTS='$(TESTS)' \
	    python3 scripts/run_coverage.py $(TEST_LIST)

formal:
	FORMAL_BUILD='$(FORMAL_BUILD)' FORMAL_JOBS='$(FORMAL_JOBS)' FORMAL_TIMEOUT='$(FORMAL_TIMEOUT)' \
	    python3 scripts/run_formal.py $(FORMAL_SBY)
