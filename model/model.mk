# RUMUR MODELS

MODEL_SRC := model
MODEL_OUT := build/model
MODEL_THREADS ?= 2
MODEL_TIMEOUT ?= 600
MODEL_CFLAGS := -O2 -mcx16

# Each run is a model file and the rumur options it needs. The reserve run is the
# retry model with three trackers and one reserved per class.
MODEL_RUNS := credit tag_pipe credit_reserve

RUMUR_OPTS_credit := --deadlock-detection stuttering
RUMUR_OPTS_credit_reserve := --deadlock-detection stuttering
RUMUR_OPTS_tag_pipe := --deadlock-detection stuck

.PHONY: model model-tool

model: model-tool $(MODEL_RUNS:%=$(MODEL_OUT)/%.result)

model-tool:
	@command -v rumur >/dev/null 2>&1 || { apt-get update && apt-get install -y rumur; }

$(MODEL_OUT)/credit.m: $(MODEL_SRC)/credit.m
	@mkdir -p $(MODEL_OUT)
	cp $< $@

$(MODEL_OUT)/credit_reserve.m: $(MODEL_SRC)/credit.m
	@mkdir -p $(MODEL_OUT)
	sed -e 's/^  NUM_TRACKERS: 2;/  NUM_TRACKERS: 3;/' -e 's/^  CLASS_RESERVE: 0; /  CLASS_RESERVE: 1; /' $< > $@
	grep -q '^  NUM_TRACKERS: 3;' $@ && grep -q '^  CLASS_RESERVE: 1; ' $@

$(MODEL_OUT)/tag_pipe.m: $(MODEL_SRC)/tag_pipe.m
	@mkdir -p $(MODEL_OUT)
	cp $< $@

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
	states=$$(grep -E '^[[:space:]]*[0-9]+ states' $(MODEL_OUT)/$*.log | tail -1 | sed 's/^[[:space:]]*//'); \
	if [ $$status -eq 124 ]; then \
	  echo "$*: FAIL, no result within $(MODEL_TIMEOUT) s"; exit 1; \
	elif [ $$status -ne 0 ] || ! grep -q 'No error found' $(MODEL_OUT)/$*.log; then \
	  echo "$*: FAIL, see $(MODEL_OUT)/$*.log"; grep -A2 'error trace for' $(MODEL_OUT)/$*.log; exit 1; \
	else \
	  echo "$*: pass, $$states, $$((end - start)) s" | tee $@; \
	fi
