# ============================================================================
# Makefile : protocol models under Rumur
# ============================================================================

RUMUR      ?= rumur
THREADS    ?= 0
CC         ?= cc
CFLAGS     ?= -O2 -mcx16
LDLIBS     ?= -lpthread
TIME_LIMIT ?= 300

ROOT  := $(abspath ..)
BUILD ?= build
OUT   := $(if $(filter /%,$(BUILD)),$(BUILD),$(ROOT)/$(BUILD))/model

# ----------------------------------------------------------------------------
# Models and their sizes
# ----------------------------------------------------------------------------

MODELS := msg_line msg_lines cycle cycle_progress cycle_contexts cycle_wp_full \
          msg_cache cycle_cache cycle_cache_data cycle_cache_progress \
          msg_repair cycle_repair msg_vector cycle_vector cycle_vector_progress \
          msg_admit msg_admit_lines cycle_admit cycle_admit_progress cycle_admit_lines

# Covers of the parts that a run leaves out
NO_NEW := DROP=faults DROP=vector DROP=admit

msg_line_SRC       := snd_msg.m
msg_line_SET       := $(NO_NEW) OTHER_LINES=false REQS=3 SLOTS=3 BUFFERS=1 DROP='other lines' \
                      DROP=cache
msg_lines_SRC      := snd_msg.m
msg_lines_SET      := $(NO_NEW) DROP=cache
cycle_SRC          := snd_cycle.m
cycle_SET          := $(NO_NEW) OTHER_FEW=true DROP='two buffers' DROP='one slot' DROP=cache
cycle_progress_SRC := snd_cycle.m
cycle_progress_SET := $(NO_NEW) DATA_LINES=0 BUFFERS=2 STALL_CHECK=true MAX_STALL=12 \
                      DROP='one buffer' DROP='one slot' DROP=cache
cycle_contexts_SRC := snd_cycle.m
cycle_contexts_SET := $(NO_NEW) CONTEXTS=2 DATA_LINES=0 STALL_CHECK=true MAX_STALL=14 \
                      DROP='two buffers' DROP='one context' DROP='one slot' \
                      DROP=cache
cycle_wp_full_SRC  := snd_cycle.m
cycle_wp_full_SET  := $(NO_NEW) WP_SLOTS=1 WP_IDLE=1 DATA_LINES=0 STALL_CHECK=true \
                      MAX_STALL=15 DROP='two buffers' DROP=cache

# Retained line cache
msg_cache_SRC            := snd_msg.m
msg_cache_SET            := $(NO_NEW) CACHE=true OTHER_LINES=false REQS=2 SLOTS=2 BUFFERS=1 \
                            DROP='other lines'
cycle_cache_SRC          := snd_cycle.m
cycle_cache_SET          := $(NO_NEW) CACHE=true RD_LAT=2 OTHER_FEW=true DATA_LINES=0 \
                            WP_SLOTS=1 WP_IDLE=1 FP_ADDS=false \
                            DROP='two buffers' DROP='one slot' DROP='fp adds'
cycle_cache_data_SRC     := snd_cycle.m
cycle_cache_data_SET     := $(NO_NEW) CACHE=true ENABLE_FIXED=true FULL_LINES=0 WORDS=1 \
                            WP_SLOTS=1 WP_IDLE=1 FP_ADDS=false \
                            DROP='two buffers' DROP='one slot' DROP='fp adds' \
                            DROP='few kinds' DROP='one cycle reads' DROP='fixed enable'
cycle_cache_progress_SRC := snd_cycle.m
cycle_cache_progress_SET := $(NO_NEW) CACHE=true ENABLE_FIXED=true RD_LAT=2 OTHER_FEW=true \
                            DATA_LINES=0 WP_SLOTS=1 WP_IDLE=1 FP_ADDS=false \
                            STALL_CHECK=true MAX_STALL=15 \
                            DROP='two buffers' DROP='one slot' DROP='fp adds' \
                            DROP='fixed enable'

# Repair of a retained line that patrol finds uncorrectable
msg_repair_SET   := CACHE=true FAULTS=true OTHER_LINES=false REQS=2 SLOTS=2 \
                    BUFFERS=1 WORDS=1 DROP='other lines' DROP=vector DROP=admit
cycle_repair_SET := CACHE=true ENABLE_FIXED=true FAULTS=true ONE_READ_UE=false \
                    FIRST_FEW=true WORDS=1 WP_SLOTS=1 WP_IDLE=1 OTHER_FEW=true \
                    FP_ADDS=false DROP='two buffers' DROP='one slot' \
                    DROP='fp adds' DROP='fixed enable' DROP='one cycle reads' \
                    DROP='few kinds' DROP='first few' DROP=vector DROP=admit
msg_repair_SRC   := snd_msg.m
cycle_repair_SRC := snd_cycle.m

# Vector adds, the write data store and the vector limit
msg_vector_SRC            := snd_msg.m
msg_vector_SET            := VECTOR=true OTHER_LINES=false REQS=2 SLOTS=2 BUFFERS=1 INTAKE=2 \
                             WORDS=1 DROP='other lines' DROP=cache DROP=faults \
                             DROP=admit
cycle_vector_SRC          := snd_cycle.m
cycle_vector_SET          := LINES=1 VECTOR=true VECTOR_FEW=true WORDS=1 FP_ADDS=false \
                             WP_SLOTS=1 WP_IDLE=1 DROP='two buffers' DROP='one slot' \
                             DROP=cache DROP='fp adds' DROP=faults \
                             DROP='vector few' DROP='one line' DROP=admit
cycle_vector_progress_SRC := snd_cycle.m
cycle_vector_progress_SET := $(cycle_vector_SET) DATA_LINES=0 STALL_CHECK=true MAX_STALL=20

# Requester classes, class intakes, the LINES limit and admission at the port
MSG_ADMIT_SET              := ADMIT=true VECTOR=true OTHER_LINES=false REQS=2 SLOTS=2 \
                              BUFFERS=1 INTAKE=1 WORDS=1 MOVER=false REQ_LIMIT0=1 \
                              DROP='other lines' DROP=cache DROP=faults DROP='at zero' \
                              DROP='fixed classes'
msg_admit_SRC              := snd_msg.m
msg_admit_SET              := $(MSG_ADMIT_SET) OTHER_ENTRIES=false KIND_BY_SRC=true \
                              FOLLOW=true DROP='other entries' DROP=held
msg_admit_lines_SRC        := snd_msg.m
msg_admit_lines_SET        := $(MSG_ADMIT_SET) VADDS=false REQ_LIMIT1=1 DROP=vector

CYCLE_ADMIT_SET            := ADMIT=true VECTOR=true VECTOR_FEW=true WORDS=1 FP_ADDS=false \
                              WP_SLOTS=1 WP_IDLE=1 DROP='two buffers' DROP='one slot' \
                              DROP=cache DROP='fp adds' DROP=faults DROP='vector few' \
                              DROP='at zero'
cycle_admit_SRC            := snd_cycle.m
cycle_admit_SET            := $(CYCLE_ADMIT_SET) LINES=1 KIND_BY_SRC=true DROP='one line'
cycle_admit_progress_SRC   := snd_cycle.m
cycle_admit_progress_SET   := $(cycle_admit_SET) DATA_LINES=0 MOVER=false REQ_LIMIT0=1 \
                              STALL_CHECK=true MAX_STALL=20 CLASS_CHECK=true CLASS_BOUND=1 \
                              DROP='fixed classes'
cycle_admit_lines_SRC      := snd_cycle.m
cycle_admit_lines_SET      := $(CYCLE_ADMIT_SET) OTHER_FEW=true FIRST_FEW=true DATA_LINES=0 \
                              VADDS=false MOVER=false REQ_LIMIT0=1 REQ_LIMIT1=1 \
                              STALL_CHECK=true MAX_STALL=20 CLASS_CHECK=true CLASS_BOUND=1 \
                              DROP=vector DROP='fixed classes' DROP='first few'

# Time limits of the long runs. Under nice on a shared host, with a load
# average near 45 on 8 cores, cycle took 932 s and msg_cache 324 s, so these
# runs have their own limit. A run that ends past it still fails.
RUN_LIMIT := 1800

msg_line_LIMIT             := $(RUN_LIMIT)
msg_lines_LIMIT            := $(RUN_LIMIT)
msg_cache_LIMIT            := $(RUN_LIMIT)
cycle_LIMIT                := $(RUN_LIMIT)
cycle_progress_LIMIT       := $(RUN_LIMIT)
cycle_contexts_LIMIT       := $(RUN_LIMIT)
cycle_wp_full_LIMIT        := $(RUN_LIMIT)
cycle_cache_LIMIT          := $(RUN_LIMIT)
cycle_cache_data_LIMIT     := $(RUN_LIMIT)
cycle_cache_progress_LIMIT := $(RUN_LIMIT)
cycle_repair_LIMIT         := $(RUN_LIMIT)

# Rules that each give a counterexample when taken out
MSG_RULES         := RULE_LONE_READ_AHEAD RULE_FULL_BEATS_FILL
CYCLE_RULES       := RULE_LONE_READ_AHEAD RULE_FULL_BEATS_FILL \
                     RULE_QUEUE_AT_RETURN RULE_FREE_SEES_ACCEPT RULE_WP_DONE_STALL \
                     RULE_DR2_REFUSE RULE_DR3_RETIRE RULE_FORWARD
MSG_CACHE_RULES   := RULE_RC1_NO_POISON RULE_RC4_ENABLE RULE_RC5_QUEUE_EMPTY
CYCLE_CACHE_RULES := RULE_RC1_NO_POISON RULE_RC4_ENABLE RULE_RC5_QUEUE_EMPTY \
                     RULE_WRITE_MISS RULE_VICTIM_NOT_READ
REPAIR_RULES      := RULE_PATROL_REPAIR
VECTOR_RULES      := RULE_VEC_LEFT_OUT
ADMIT_RULES       := RULE_CLASS_INTAKES RULE_VL1_PER_CLASS

COUNTEREXAMPLES := $(addprefix msg_lines-no-,$(MSG_RULES)) \
                   $(addprefix cycle-no-,$(CYCLE_RULES)) \
                   $(addprefix msg_cache-no-,$(MSG_CACHE_RULES)) \
                   $(addprefix cycle_cache-no-,$(CYCLE_CACHE_RULES)) \
                   $(addprefix msg_repair-no-,$(REPAIR_RULES)) \
                   $(addprefix cycle_repair-no-,$(REPAIR_RULES)) \
                   $(addprefix msg_vector-no-,$(VECTOR_RULES)) \
                   $(addprefix cycle_vector_progress-no-,$(VECTOR_RULES)) \
                   $(addprefix msg_admit-no-,$(ADMIT_RULES)) \
                   msg_admit_lines-no-RULE_CLASS_INTAKES \
                   $(addprefix cycle_admit_progress-no-,$(ADMIT_RULES)) \
                   cycle_admit_lines-no-RULE_CLASS_INTAKES \
                   cycle_admit-no-RULE_CLASS_AT_ZERO

.PHONY: all check counterexamples clean FORCE
.SECONDARY:

all: check

check: $(addprefix $(OUT)/,$(addsuffix .pass,$(MODELS)))
	@cat $^

counterexamples: $(addprefix $(OUT)/,$(addsuffix .fail,$(COUNTEREXAMPLES)))
	@cat $^

# ----------------------------------------------------------------------------
# Sized sources, verifiers and runs
# ----------------------------------------------------------------------------

$(OUT):
	mkdir -p $@

$(OUT)/%.m: FORCE | $(OUT)
	sh set_consts.sh $($*_SRC) $($*_SET) > $@.tmp
	mv $@.tmp $@

# A counterexample run is its model's run with one rule set false
define no_rule
$$(OUT)/$(1)-no-%.m: FORCE | $$(OUT)
	sh set_consts.sh $$($(1)_SRC) $$($(1)_SET) $$*=false > $$@.tmp
	mv $$@.tmp $$@
endef

$(foreach run,msg_lines cycle msg_cache cycle_cache msg_repair cycle_repair \
              msg_vector cycle_vector_progress msg_admit msg_admit_lines \
              cycle_admit cycle_admit_progress cycle_admit_lines,$(eval $(call no_rule,$(run))))

$(OUT)/%.c: $(OUT)/%.m
	@command -v $(RUMUR) > /dev/null || { echo "model: no $(RUMUR), install the Debian package rumur"; exit 1; }
	$(RUMUR) --quiet --threads $(THREADS) --output $@ $<

$(OUT)/%.bin: $(OUT)/%.c
	$(CC) $(CFLAGS) -o $@ $< $(LDLIBS)

$(OUT)/%.pass: $(OUT)/%.bin FORCE
	sh run_model.sh pass $(or $($*_LIMIT),$(TIME_LIMIT)) $< $(OUT)/$*.log > $@.tmp || (cat $@.tmp; rm -f $@.tmp; exit 1)
	mv $@.tmp $@

$(OUT)/%.fail: $(OUT)/%.bin FORCE
	sh run_model.sh fail $(TIME_LIMIT) $< $(OUT)/$*.log > $@.tmp || (cat $@.tmp; rm -f $@.tmp; exit 1)
	mv $@.tmp $@

FORCE:

clean:
	rm -rf $(OUT)
