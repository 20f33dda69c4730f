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

.PHONY: all lint lint-verilator-sim lint-verilator-syn lint-slang-sim lint-slang-syn lint-format \
        header-check test ecc-sweep elab model clean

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
	    BUILD=$(BUILD)/test TESTS='$(TESTS)' SEEDS='$(SEEDS)' python3 scripts/run_tests.py $(TEST_LIST)

# ----------------------------------------------------------------------------
# Faults of one x8 device against the stated miscorrection cases
# ----------------------------------------------------------------------------

# Needs the Python packages galois and reedsolo, which .ci/run installs
ecc-sweep:
	python3 dv/tests/cases/sweep_x8_faults.py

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
SYN_UNITS      ?= snd_amo_alu snd_fp_add snd_vec_fp_add snd_ecc_encoder snd_ecc_decoder snd_amo_port snd_resp_return snd_axi_front \
                  snd_axi_read snd_axi_write snd_axi_rob snd_retain_cache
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
MUTANT_WAIVED  ?= dv/mutants/waived.txt
MUTANT_JOBS    ?= $(or $(JOBS),$(shell nproc))

# MUTANTS=<ids> runs those rows only. mutants-relocate writes each row's
# located file, line and text back into the table and runs nothing.
.PHONY: mutants mutants-relocate
mutants:
	SIM_CMD='$(SIM) $(SIM_FLAGS)' SIM_ARGS='$(SIM_ARGS)' SIM_RANDOM_INIT='$(SIM_RANDOM_INIT)' \
	    JOBS='$(MUTANT_JOBS)' MUTANTS='$(MUTANTS)' BUILD=$(abspath $(BUILD))/mutants \
	    python3 scripts/run_mutants.py $(MUTANT_TABLE) $(MUTANT_ENABLED) $(MUTANT_OPEN) $(MUTANT_WAIVED)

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

# The coverage build must give the same cycle stamps as the simulator. One
# test with fixed stimulus runs in the simulator and its stamp lines are
# compared with those of its run in the coverage build.
STAMP_TEST         ?= cycle_stamps
STAMP_LOG           = $(COV_BUILD)/logs/$(STAMP_TEST).log

coverage:
	rm -f $(STAMP_LOG)
	status=0; \
	COV_VERILATOR='$(VERILATOR)' COV_VFLAGS='$(COV_VFLAGS)' COV_OPT='$(COV_OPT)' \
	    COV_MERGE='$(VERILATOR_COVERAGE)' COV_BUILD='$(COV_BUILD)' COV_JOBS='$(COV_JOBS)' \
	    COV_TARGET='$(COV_TARGET)' COV_EXCLUDE='$(COV_EXCLUDE)' COV_PLAN='$(COV_PLAN)' TESTS='$(TESTS)' \
	    python3 scripts/run_coverage.py $(TEST_LIST) || status=1; \
	SIM_CMD='$(SIM) $(SIM_FLAGS)' SIM_ARGS='$(SIM_ARGS)' SIM_RANDOM_INIT='$(SIM_RANDOM_INIT)' \
	    BUILD='$(COV_BUILD)/stamps' python3 scripts/compare_stamps.py $(STAMP_TEST) $(STAMP_LOG) $(TEST_LIST) || status=1; \
	exit $$status

formal:
	FORMAL_BUILD='$(FORMAL_BUILD)' FORMAL_JOBS='$(FORMAL_JOBS)' FORMAL_TIMEOUT='$(FORMAL_TIMEOUT)' \
	    python3 scripts/run_formal.py $(FORMAL_SBY)

# ============================================================================
# Layout of the reduced engine (make pnr), outside CI
# ============================================================================

# The whole engine (520,000 cells) is laid out at reduced sizes, with every
# unit kept. PNR_SIZES holds the reduced values, which scripts/reduce_sizes.py
# writes into copies of the include files. SCH_ID_W goes down with the entry
# and write-pending indices, although any width that holds both counts builds.
# VEC_STORE_MAX keeps its share of the store (96 of 128 at full size).
PNR_SIZES    ?= ENTRIES=32 ENTRY_W=5 ENT_CNT_W=6 BUFFERS=32 BUF_W=5 FREE_CNT_W=6 SLOTS=64 SLOT_W=6 QLEN_W=7 \
                STORE_ENTRIES=16 STORE_W=4 VEC_STORE_MAX=12 VEC_CNT_W=4 ROB_SLOTS=16 ROB_W=4 WP_SLOTS=32 WP_W=5 \
                SCH_ID_W=5 BUF_LOW_MARK=4
PNR_DIR       = $(BUILD)/layout
PNR_INCLUDE   = $(PNR_DIR)/include
PNR_SYN_DIR   = $(PNR_DIR)/syn
PNR_NETLIST   = $(PNR_SYN_DIR)/snd_top.v
PNR_FLOW_DIR  = $(abspath $(PNR_DIR))/flow
PNR_RESULTS   = $(PNR_FLOW_DIR)/results/asap7/snd_top/base
PNR_REPORTS   = $(PNR_FLOW_DIR)/reports/asap7/snd_top/base
PNR_FLOW_VARS = DESIGN_CONFIG=$(abspath syn/config.mk) WORK_HOME=$(PNR_FLOW_DIR) \
                SYNTH_NETLIST_FILES=$(abspath $(PNR_NETLIST)) VERILOG_INCLUDE_DIRS=$(abspath $(PNR_INCLUDE))

# The flow takes the netlist and the constraints as the results of its own
# synthesis, which -o keeps it from running again.
PNR_SKIP_SYNTH = -o $(PNR_RESULTS)/1_2_yosys.v -o $(PNR_RESULTS)/1_2_yosys.sdc

.PHONY: pnr pnr-sizes pnr-synth pnr-flow pnr-report

pnr-sizes:
	python3 scripts/reduce_sizes.py $(PNR_INCLUDE) $(PNR_SIZES)

pnr-synth: pnr-sizes
	@rm -rf $(PNR_SYN_DIR)
	@echo "pnr-synth: snd_top at reduced sizes into $(PNR_SYN_DIR)"
	@$(SYN_ENV) SYN_INCDIRS='$(PNR_INCLUDE) rtl/include' SYN_TOP=snd_top SYN_FILELIST='$(SYN_FILELIST)' \
	    SYN_OUT='$(PNR_SYN_DIR)' SYN_STAGES='$(PNR_SYN_DIR)/stages' $(SYN_RUN); \
	    status=$$?; $(call syn_show,$(PNR_SYN_DIR)); \
	    if [ $$status -eq 2 ]; then \
	      echo "pnr-synth: the estimate of synthesis misses the clock, the layout judges timing"; status=0; \
	    fi; \
	    echo "pnr-synth: exit $$status"; exit $$status

# Every step runs again on each call, from a clean folder
pnr-flow:
	@rm -rf $(PNR_FLOW_DIR)
	@mkdir -p $(PNR_RESULTS)
	@cp $(PNR_NETLIST) $(PNR_RESULTS)/1_2_yosys.v
	@cp syn/snd_top.sdc $(PNR_RESULTS)/1_2_yosys.sdc
	@echo "pnr-flow: layout into $(PNR_FLOW_DIR), log $(PNR_DIR)/flow.log"
	@$(PNR_FLOW) $(PNR_FLOW_VARS) $(PNR_SKIP_SYNTH) finish > $(PNR_DIR)/flow.log 2>&1; \
	    status=$$?; if [ $$status -ne 0 ]; then tail -n 30 $(PNR_DIR)/flow.log; fi; \
	    echo "pnr-flow: exit $$status"; exit $$status

pnr-report:
	python3 scripts/pnr_report.py $(PNR_REPORTS)

# The verdict is that of the layout. A netlist whose only fault in synthesis
# is an estimate that misses the clock is laid out and judged by its routed
# timing. Any other synthesis failure fails the run, and a netlist that was
# still written is laid out so that its figures are seen.
pnr:
	@status=0; \
	$(MAKE) --no-print-directory pnr-synth || status=1; \
	if [ -f $(PNR_NETLIST) ]; then $(MAKE) --no-print-directory pnr-flow || status=1; fi; \
	$(MAKE) --no-print-directory pnr-report || status=1; \
	echo "pnr: exit $$status"; exit $$status

# ============================================================================
# Equivalence of the routed netlist (make equiv), outside CI
# ============================================================================

# The netlists and the stages of their synthesis are read from the folder of
# make pnr, EQUIV_FROM. The RTL is read with the reduced include files of that
# run ahead of rtl/include, so that both sides have the same sizes. The routed
# netlist is proved against the RTL and, register by register, against the
# synthesized netlist, which is quick and still stands where the first proof
# runs out of time.
EQUIV_FROM     ?= $(PNR_DIR)
EQUIV_DIR       = $(BUILD)/equiv
EQUIV_CLOCKS    = clk
EQUIV_SYNTH     = $(EQUIV_FROM)/syn/snd_top.v
EQUIV_ROUTED    = $(EQUIV_FROM)/flow/results/asap7/snd_top/base/6_final.v
EQUIV_NETLISTS  = routed_vs_synthesized=$(EQUIV_ROUTED),$(EQUIV_SYNTH) synthesized=$(EQUIV_SYNTH) \
                  routed=$(EQUIV_ROUTED)

EQUIV_ENV = EQUIV_OUT='$(EQUIV_DIR)' EQUIV_TOP=snd_top EQUIV_FILELIST='$(SYN_FILELIST)' EQUIV_LIBS='$(SYN_LIBS)' \
            EQUIV_INCDIRS='$(EQUIV_FROM)/include rtl/include' EQUIV_STAGES='$(EQUIV_FROM)/syn/stages' \
            EQUIV_CLOCKS='$(EQUIV_CLOCKS)'

.PHONY: equiv

equiv:
	@$(EQUIV_ENV) $(EQUIV_RUN) $(EQUIV_NETLISTS); status=$$?; echo "equiv: exit $$status"; exit $$status

# ============================================================================
# Gate-level simulation of the synthesized netlist (make gate), outside CI
# ============================================================================

# The netlist of make synth in the same BUILD, its top renamed so that the RTL
# copy of the top-level testbench can sit beside it. The tests run one at a
# time, because one netlist run takes about 2 GB. GATE_TESTS=<names> runs
# those lines of the list only.
GATE_NETLIST  = $(SYN_DIR)/snd_top/snd_top.v
GATE_SUMMARY  = $(SYN_DIR)/snd_top/summary.txt
GATE_DIR      = $(BUILD)/gate
GATE_RENAMED  = $(GATE_DIR)/snd_top_gate.v
GATE_LIST    ?= dv/gate/gate.list
GATE_CELLS    = $(sort $(wildcard $(SYN_PLATFORM)/verilog/stdcell/*RVT*.v)) $(SYN_PLATFORM)/verilog/stdcell/empty.v
GATE_TIMEOUT ?= 3600

# In "make synth gate" a synthesis run that misses timing still hands on its
# netlist. The gate target refuses a netlist that is missing, from a run that
# did not finish, or older than the RTL.
ifneq ($(filter gate,$(MAKECMDGOALS)),)
.IGNORE: synth
endif

.PHONY: gate

gate: | $(filter synth,$(MAKECMDGOALS))
	@test -f $(GATE_NETLIST) || { echo "gate: no netlist $(GATE_NETLIST), run make synth BUILD=$(BUILD)"; exit 1; }
	@test -f $(GATE_SUMMARY) || { echo "gate: the synthesis run of $(GATE_NETLIST) did not finish"; exit 1; }
	@newer=$$(find $(RTL_SRC) rtl/include -type f -newer $(GATE_NETLIST) | sort); \
	    test -z "$$newer" || { echo "gate: $(GATE_NETLIST) is older than $$(echo "$$newer" | wc -l) RTL files," \
	    "$$(echo "$$newer" | head -n 1) among them"; exit 1; }
	@mkdir -p $(GATE_DIR)
	@sed '1,/^module snd_top[ (]/ s/^module snd_top\([ (]\)/module snd_top_gate\1/' $(GATE_NETLIST) > $(GATE_RENAMED)
	@test "$$(grep -c '^module ' $(GATE_RENAMED))" = 1 && grep -q '^module snd_top_gate[ (]' $(GATE_RENAMED) || \
	    { echo "gate: $(GATE_NETLIST) does not hold snd_top alone"; exit 1; }
	@test -n "$(filter-out %/empty.v,$(GATE_CELLS))" || { echo "gate: no RVT cell models under $(SYN_PLATFORM)"; exit 1; }
	@for file in $(GATE_CELLS) $(MACRO_MODELS); do \
	  test -f $$file || { echo "gate: no cell or macro model $$file"; exit 1; }; \
	done
	@echo "gate: $(GATE_NETLIST), $$(awk '$$1 == "cells" { print $$2 }' $(GATE_SUMMARY)) cells"
	SIM_CMD='$(GATE_SIM) $(GATE_SIM_FLAGS) $(call gate_libraries,$(GATE_CELLS) $(MACRO_MODELS)) $(GATE_RENAMED)' \
	    SIM_ARGS='$(GATE_SIM_ARGS)' SIM_RANDOM_INIT='$(SIM_RANDOM_INIT)' JOBS=1 TEST_TIMEOUT=$(GATE_TIMEOUT) \
	    BUILD=$(GATE_DIR)/test TESTS='$(GATE_TESTS)' python3 scripts/run_tests.py $(GATE_LIST)

# ============================================================================
# Equivalence of units to a released revision (make equiv-release), outside CI
# ============================================================================

# Each unit of RELEASE_UNITS is synthesized from the RTL of the revision
# RELEASE, taken with git into RELEASE_DIR so that its submodules are found
# there and not in rtl/. The netlist is then proved equal to the unit in the
# RTL of the work tree, read as make equiv reads it. A rename of internal
# signals or of submodule ports keeps the proof, a change of behaviour at the
# unit's ports fails it, and so does a port of the unit added or removed.
# RELEASE_SIZES, in the form of PNR_SIZES, reads both sides at reduced sizes.
RELEASE       ?= v1.0
RELEASE_UNITS ?= snd_hazard_tracker snd_wr_pending
RELEASE_SIZES ?=
RELEASE_DIR    = $(BUILD)/release
RELEASE_RTL    = $(RELEASE_DIR)/rtl
RELEASE_SIZED  = $(if $(RELEASE_SIZES),$(RELEASE_DIR)/include)

.PHONY: equiv-release

equiv-release:
	@rm -rf $(RELEASE_DIR)
	@mkdir -p $(RELEASE_DIR)
	@git archive --format=tar $(RELEASE) rtl | tar -x -C $(RELEASE_DIR) || \
	    { echo "equiv-release: no RTL of $(RELEASE)"; exit 1; }
	@if [ -n "$(RELEASE_SIZES)" ]; then python3 scripts/reduce_sizes.py $(RELEASE_SIZED) $(RELEASE_SIZES); fi
	@status=0; \
	libdirs=$$(find $(RELEASE_RTL) -mindepth 1 -maxdepth 1 -type d ! -name include | sort | tr '\n' ' '); \
	for unit in $(RELEASE_UNITS); do \
	  source=$$(find $(RELEASE_RTL) -name $$unit.v); \
	  if [ -z "$$source" ]; then echo "equiv-release: $$unit is not in $(RELEASE)"; status=1; continue; fi; \
	  echo "equiv-release: $$unit of $(RELEASE) into $(RELEASE_DIR)/syn/$$unit"; \
	  $(SYN_ENV) SYN_INCDIRS='$(RELEASE_SIZED) $(RELEASE_RTL)/include' SYN_TOP=$$unit SYN_SOURCES="$$source" \
	      SYN_LIBDIRS="$$libdirs" SYN_OUT=$(RELEASE_DIR)/syn/$$unit SYN_STAGES=$(RELEASE_DIR)/syn/$$unit/stages \
	      $(SYN_RUN); \
	  synth=$$?; \
	  if [ $$synth -ne 0 ] && [ $$synth -ne 2 ]; then \
	    tail -n 30 $(RELEASE_DIR)/syn/$$unit/synth.log; echo "equiv-release: synthesis of $$unit failed"; \
	    status=1; continue; \
	  fi; \
	  EQUIV_OUT='$(EQUIV_DIR)-release/'$$unit EQUIV_TOP=$$unit EQUIV_FILELIST='$(SYN_FILELIST)' \
	      EQUIV_LIBS='$(SYN_LIBS)' EQUIV_INCDIRS='$(RELEASE_SIZED) rtl/include' EQUIV_STAGES=$(RELEASE_DIR)/syn/$$unit/stages \
	      EQUIV_CLOCKS='$(EQUIV_CLOCKS)' $(EQUIV_RUN) $$unit=$(RELEASE_DIR)/syn/$$unit/$$unit.v || status=1; \
	done; \
	echo "equiv-release: exit $$status"; exit $$status
