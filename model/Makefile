BUILD ?= ../build/model
THREADS ?= 2
TIME_LIMIT ?= 300
CC ?= cc
CFLAGS_MODEL = -O2 -mcx16

# each model runs once per port program, so each run stays well inside the time limit
MSG_RUNS = bhm_msg_v0 bhm_msg_v1 bhm_msg_v2 bhm_msg_v3 bhm_msg_v4 bhm_msg_v5
PIPE_RUNS = bhm_pipe_v0 bhm_pipe_v1 bhm_pipe_v2
RUNS = $(MSG_RUNS) $(PIPE_RUNS)

.PHONY: all check-tool counterexamples $(RUNS)
.SECONDARY:

all: $(RUNS)

check-tool:
	@command -v rumur > /dev/null || { echo "rumur not found (apt-get install rumur)" >&2; exit 1; }

$(BUILD)/bhm_msg_v%.m: bhm_msg.m | check-tool
	@mkdir -p $(BUILD)
	sed 's/^ruleset v: variant_t do/ruleset v: $*..$* do/' $< > $@
	@grep -q '^ruleset v: $*\.\.$* do' $@ || { echo "variant selection not found in $<" >&2; exit 1; }

$(BUILD)/bhm_msg_v%.c: $(BUILD)/bhm_msg_v%.m
	rumur --threads $(THREADS) --pack-state off --deadlock-detection off $< -o $@

$(BUILD)/bhm_pipe_v%.m: bhm_pipe.m | check-tool
	@mkdir -p $(BUILD)
	sed 's/^ruleset v: variant_t do/ruleset v: $*..$* do/' $< > $@
	@grep -q '^ruleset v: $*\.\.$* do' $@ || { echo "variant selection not found in $<" >&2; exit 1; }

$(BUILD)/bhm_pipe_v%.c: $(BUILD)/bhm_pipe_v%.m
	rumur --threads $(THREADS) --pack-state off --deadlock-detection stuttering $< -o $@

$(BUILD)/%: $(BUILD)/%.c
	$(CC) $(CFLAGS_MODEL) -o $@ $< -lpthread

# a run passes only when the verifier finishes in time and reports no error
$(RUNS): %: $(BUILD)/%
	@start=$$(date +%s); \
	timeout $(TIME_LIMIT) $(BUILD)/$* > $(BUILD)/$*.log 2>&1; status=$$?; \
	end=$$(date +%s); \
	if [ $$status -eq 124 ]; then echo "$*: did not finish within $(TIME_LIMIT) s" >&2; exit 1; fi; \
	if [ $$status -ne 0 ] || ! grep -q 'No error found' $(BUILD)/$*.log; then \
	  grep -v '^	 thread' $(BUILD)/$*.log | head -40 >&2; echo "$*: violation (log in $(BUILD)/$*.log)" >&2; exit 1; \
	fi; \
	states=$$(grep -A2 'State Space Explored' $(BUILD)/$*.log | grep -o '^[[:space:]]*[0-9]* states' | tr -dc 0-9); \
	[ -n "$$states" ] || { echo "$*: no state count in the verifier output" >&2; exit 1; }; \
	echo "$*: pass, $$states states, $$((end - start)) s"

# each fabric rule and bypass switched off must produce a counterexample; an entry is
# CONSTANT=VALUE[,CONSTANT=VALUE] with an optional :PROGRAM
MSG_ABLATIONS = RULE_SNOOP_FIRST=false RULE_IN_ORDER=false RULE_CANCEL_WB=false \
  RULE_SAMPLE_AFTER=false RULE_READ_KEEPS_SHARER=false \
  HANDOVER_WAITS_INBOUND=false:5 HOLD_SNOOPED_ONLY=false:5 ELECT_AFTER_ANSWER=0:4 \
  ELECT_AFTER_ANSWER=1:5 ELECT_PAST_READS=false:5 ELECT_PAST_READS=false,BYPASS_AGE_CHECK=false:4 \
  SKIP_PASSED_ONLY=false:2 YIELD_AFTER_REFRESH=false:4
PIPE_ABLATIONS = FWD_ALLOC=false MASK_LEFT=false FWD_INBOUND=false HOLD_FOR_ANSWER=false \
  REJOIN_CAM=false HANDOVER_WAITS_INBOUND=false:0

counterexamples: check-tool
	@for c in $(MSG_ABLATIONS); do \
	  sh ./ablate.sh bhm_msg.m $${c%%:*} $(BUILD)/ablate off $$(echo $$c | sed -n 's/.*://p') || exit 1; done
	@for c in $(PIPE_ABLATIONS); do \
	  sh ./ablate.sh bhm_pipe.m $${c%%:*} $(BUILD)/ablate stuttering $$(echo $$c | sed -n 's/.*://p') || exit 1; done
