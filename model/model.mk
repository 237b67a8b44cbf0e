# RUMUR MODELS

MODEL_SRC := model
MODEL_OUT := build/model
MODEL_THREADS ?= 4
MODEL_TIMEOUT ?= 300
MODEL_CFLAGS := -O2 -mcx16

# Each run is a model file and the rumur options it needs. The retry model is run with two
# trackers and no class reserve, once for each liveness property and once with the
# overtaking counters, which only observe. It is also run with three trackers and one
# reserved per class, once with the bad port in each class.
TAG_RUNS := $(foreach start,empty filled,$(foreach kinds,read_full read_part full_part,tag_$(start)_$(kinds)))
CREDIT_RUNS := credit_drain credit_return credit_fair credit_reserve_read credit_reserve_write
MODEL_RUNS := $(CREDIT_RUNS) $(TAG_RUNS)

# Unpacked states and no scalarset schedules trade memory and readable traces for speed
RUMUR_FAST := --pack-state off --scalarset-schedules off
$(foreach run,$(CREDIT_RUNS),$(eval RUMUR_OPTS_$(run) := --deadlock-detection stuttering $(RUMUR_FAST)))
$(foreach run,$(TAG_RUNS),$(eval RUMUR_OPTS_$(run) := --deadlock-detection stuck $(RUMUR_FAST)))

# Constants of each retry run: trackers, class reserve, overtaking counters, the two
# liveness properties, first and last class of the bad port
CREDIT_credit_drain := 2 0 false true false 0 1
CREDIT_credit_return := 2 0 false false true 0 1
CREDIT_credit_fair := 2 0 true false false 0 1
CREDIT_credit_reserve_read := 3 1 true true true 0 0
CREDIT_credit_reserve_write := 3 1 true true true 1 1

.PHONY: model model-tool

model: model-tool $(MODEL_RUNS:%=$(MODEL_OUT)/%.result)

model-tool:
	@command -v rumur >/dev/null 2>&1 || { apt-get update && apt-get install -y rumur; }

define credit_run
$(MODEL_OUT)/$(1).m: $(MODEL_SRC)/credit.m
	@mkdir -p $(MODEL_OUT)
	set -- $(CREDIT_$(1)); sed -e "s/^  NUM_TRACKERS: 2;/  NUM_TRACKERS: $$$$1;/" \
	  -e "s/^  CLASS_RESERVE: 0; /  CLASS_RESERVE: $$$$2; /" \
	  -e "s/^  WATCH_OVERTAKE: true;/  WATCH_OVERTAKE: $$$$3;/" \
	  -e "s/^  CHECK_DRAIN: true; /  CHECK_DRAIN: $$$$4; /" \
	  -e "s/^  CHECK_RETURN: true;/  CHECK_RETURN: $$$$5;/" \
	  -e "s/^  BAD_FIRST_CLASS: 0; /  BAD_FIRST_CLASS: $$$$6; /" \
	  -e "s/^  BAD_LAST_CLASS: 1;/  BAD_LAST_CLASS: $$$$7;/" $$< > $$@; \
	test $$$$(grep -cE "^  (NUM_TRACKERS: $$$$1;|CLASS_RESERVE: $$$$2; |WATCH_OVERTAKE: $$$$3;|CHECK_DRAIN: $$$$4; |CHECK_RETURN: $$$$5;|BAD_FIRST_CLASS: $$$$6; |BAD_LAST_CLASS: $$$$7;)" $$@) -eq 7
endef
$(foreach run,$(CREDIT_RUNS),$(eval $(call credit_run,$(run))))

# The tag pipeline model is run once per start state (an empty set, or lines 0 and 1
# dirty) and pair of request kinds. Constants: first and last start state, the kinds left
# out, and the liveness property, which only the runs from the empty set check.
TAG_tag_empty_read_full := 0 0 false false true true
TAG_tag_empty_read_part := 0 0 false true false true
TAG_tag_empty_full_part := 0 0 true false false true
TAG_tag_filled_read_full := 1 1 false false true false
TAG_tag_filled_read_part := 1 1 false true false false
TAG_tag_filled_full_part := 1 1 true false false false

define tag_run
$(MODEL_OUT)/$(1).m: $(MODEL_SRC)/tag_pipe.m
	@mkdir -p $(MODEL_OUT)
	set -- $(TAG_$(1)); sed -e "s/^  FIRST_START: 0; /  FIRST_START: $$$$1; /" \
	  -e "s/^  LAST_START: 1;/  LAST_START: $$$$2;/" \
	  -e "s/^  NO_READ: false; /  NO_READ: $$$$3; /" \
	  -e "s/^  NO_FULL: false;/  NO_FULL: $$$$4;/" \
	  -e "s/^  NO_PART: false;/  NO_PART: $$$$5;/" \
	  -e "s/^  CHECK_PROGRESS: true;/  CHECK_PROGRESS: $$$$6;/" $$< > $$@; \
	test $$$$(grep -cE "^  (FIRST_START: $$$$1; |LAST_START: $$$$2;|NO_READ: $$$$3; |NO_FULL: $$$$4;|NO_PART: $$$$5;|CHECK_PROGRESS: $$$$6;)" $$@) -eq 6
endef
$(foreach run,$(TAG_RUNS),$(eval $(call tag_run,$(run))))

$(MODEL_OUT)/%.c: $(MODEL_OUT)/%.m | model-tool
	rumur --threads $(MODEL_THREADS) $(RUMUR_OPTS_$*) --output $@ $<

$(MODEL_OUT)/%.bin: $(MODEL_OUT)/%.c
	cc $(MODEL_CFLAGS) -o $@ $< -lpthread

# A run passes only when the verifier exits 0 within the time limit and reports no error.
$(MODEL_OUT)/%.result: $(MODEL_OUT)/%.bin
	@rm -f $@
	@start=$$(date +%s); \
	timeout $(MODEL_TIMEOUT) ./$< > $(MODEL_OUT)/$*.log 2>&1; status=$$?; \
	end=$$(date +%s); \
	states=$$(grep -E '^[[:space:]]*[0-9]+ states' $(MODEL_OUT)/$*.log | tail -1 | grep -oE '[0-9]+ states'); \
	if [ $$status -eq 124 ]; then \
	  echo "$*: FAIL, no result within $(MODEL_TIMEOUT) s"; exit 1; \
	elif [ $$status -ne 0 ] || ! grep -q 'No error found' $(MODEL_OUT)/$*.log; then \
	  echo "$*: FAIL, see $(MODEL_OUT)/$*.log"; grep -A2 'error trace for' $(MODEL_OUT)/$*.log; exit 1; \
	else \
	  echo "$*: pass, $$states, $$((end - start)) s on $(MODEL_THREADS) threads" | tee $@; \
	fi
