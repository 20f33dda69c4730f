# ============================================================================
# Makefile : protocol models under Rumur
# ============================================================================

RUMUR      ?= rumur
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

MODELS := msg_line msg_lines cycle cycle_progress cycle_contexts cycle_wp_full

msg_line_SRC       := snd_msg.m
msg_line_SET       := OTHER_LINES=false REQS=3 SLOTS=3 BUFFERS=1 DROP='other lines'
msg_lines_SRC      := snd_msg.m
msg_lines_SET      :=
cycle_SRC          := snd_cycle.m
cycle_SET          := OTHER_FEW=true DROP='two buffers' DROP='one slot'
cycle_progress_SRC := snd_cycle.m
cycle_progress_SET := DATA_LINES=0 BUFFERS=2 STALL_CHECK=true MAX_STALL=12 \
                      DROP='one buffer' DROP='one slot'
cycle_contexts_SRC := snd_cycle.m
cycle_contexts_SET := CONTEXTS=2 DATA_LINES=0 STALL_CHECK=true MAX_STALL=14 \
                      DROP='two buffers' DROP='one context' DROP='one slot'
cycle_wp_full_SRC  := snd_cycle.m
cycle_wp_full_SET  := WP_SLOTS=1 WP_IDLE=1 DATA_LINES=0 STALL_CHECK=true \
                      MAX_STALL=15 DROP='two buffers'

# Rules that each give a counterexample when taken out
MSG_RULES   := RULE_LONE_READ_AHEAD RULE_FULL_BEATS_FILL
CYCLE_RULES := RULE_LONE_READ_AHEAD RULE_FULL_BEATS_FILL \
               RULE_QUEUE_AT_RETURN RULE_FREE_SEES_ACCEPT RULE_WP_DONE_STALL \
               RULE_DR2_REFUSE RULE_DR3_RETIRE RULE_FORWARD

COUNTEREXAMPLES := $(addprefix msg_lines-no-,$(MSG_RULES)) \
                   $(addprefix cycle-no-,$(CYCLE_RULES))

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

$(OUT)/msg_lines-no-%.m: FORCE | $(OUT)
	sh set_consts.sh $(msg_lines_SRC) $(msg_lines_SET) $*=false > $@.tmp
	mv $@.tmp $@

$(OUT)/cycle-no-%.m: FORCE | $(OUT)
	sh set_consts.sh $(cycle_SRC) $(cycle_SET) $*=false > $@.tmp
	mv $@.tmp $@

$(OUT)/%.c: $(OUT)/%.m
	$(RUMUR) --quiet --output $@ $<

$(OUT)/%.bin: $(OUT)/%.c
	$(CC) $(CFLAGS) -o $@ $< $(LDLIBS)

$(OUT)/%.pass: $(OUT)/%.bin FORCE
	sh run_model.sh pass $(TIME_LIMIT) $< $(OUT)/$*.log > $@.tmp || (cat $@.tmp; rm -f $@.tmp; exit 1)
	mv $@.tmp $@

$(OUT)/%.fail: $(OUT)/%.bin FORCE
	sh run_model.sh fail $(TIME_LIMIT) $< $(OUT)/$*.log > $@.tmp || (cat $@.tmp; rm -f $@.tmp; exit 1)
	mv $@.tmp $@

FORCE:

clean:
	rm -rf $(OUT)
