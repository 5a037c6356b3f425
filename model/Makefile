# Murphi models of the slice line protocol (rumur)

RUMUR ?= rumur
CC ?= cc
BUILD ?= build
TIME_LIMIT ?= 300

MODELS := kn_line_msgs kn_tagpipe

# The message model has a self-loop only once drained, the pipeline model a
# clock that always ticks, so each needs its own deadlock check.
DEADLOCK_kn_line_msgs := stuck
DEADLOCK_kn_tagpipe := stuttering

.PHONY: all clean $(MODELS)

all: $(MODELS)

$(BUILD):
	mkdir -p $@

$(BUILD)/%.c: %.m | $(BUILD)
	$(RUMUR) --quiet --deadlock-detection $(DEADLOCK_$*) --set-capacity 536870912 --output $@ $<

$(BUILD)/%: $(BUILD)/%.c
	$(CC) -O2 -mcx16 -o $@ $< -lpthread

# A run fails on an error, a time-out, or a log without the verdict line.
$(MODELS): %: $(BUILD)/%
	@status=0; timeout $(TIME_LIMIT) $(BUILD)/$* > $(BUILD)/$*.log 2>&1 || status=$$?; \
	if [ $$status -eq 124 ]; then \
	  echo "$*: FAIL, ran past $(TIME_LIMIT) s (log in $(BUILD)/$*.log)"; exit 1; \
	fi; \
	if [ $$status -ne 0 ] || ! grep -q 'No error found' $(BUILD)/$*.log; then \
	  echo "$*: FAIL (exit $$status, log in $(BUILD)/$*.log)"; \
	  grep -A 3 'error trace for the error' $(BUILD)/$*.log | head -n 4; \
	  exit 1; \
	fi; \
	echo "$*: pass, $$(grep -E '^[[:space:]]*[0-9]+ states,' $(BUILD)/$*.log | sed 's/^[[:space:]]*//')"

clean:
	rm -rf $(BUILD)
