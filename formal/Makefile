# Runs every SymbiYosys job under this folder. Each task must end in PASS; a
# failed, undecided, crashed or missing run fails the target.

SHELL := bash
.SHELLFLAGS := -eu -o pipefail -c
.DEFAULT_GOAL := all

BUILD ?= $(CURDIR)/../build
FORMAL_BUILD ?= $(BUILD)/formal
JOBS ?= 8
export TMPDIR ?= /tmp

SBY_FILES := $(sort $(shell find . -name '*.sby' -printf '%P\n'))
RESULTS := $(SBY_FILES:%.sby=$(FORMAL_BUILD)/%.result)

.PHONY: all FORCE

all: $(RESULTS)
	@[ -n "$(SBY_FILES)" ] || { echo "no .sby file under formal/"; exit 1; }
	@cat $(RESULTS)
	@if grep -qv ' PASS ' $(RESULTS); then echo "formal: not every proof passed"; exit 1; fi
	@echo "formal: every proof passed"

# One line per task: job, task, status and seconds. sby reports its own
# failures through the status file, so its exit code is not used here.
$(FORMAL_BUILD)/%.result: %.sby FORCE
	@mkdir -p $(dir $@)
	@rm -f $@
	@tasks=$$(sed -n '/^\[tasks\]/,/^\[/{/^\[/d;s/#.*//;p}' $< | awk 'NF {print $$1}'); \
	[ -n "$$tasks" ] || { echo "$<: no [tasks] section"; exit 1; }; \
	echo "sby $<"; \
	(cd $(dir $<) && sby -f -j $(JOBS) --prefix $(FORMAL_BUILD)/$* $(notdir $<)) \
	  > $(FORMAL_BUILD)/$*.log 2>&1 || true; \
	for task in $$tasks; do \
	  status_file=$(FORMAL_BUILD)/$*_$$task/status; \
	  if [ -f $$status_file ]; then \
	    read -r status code seconds < $$status_file; \
	  else \
	    status=MISSING; seconds=-; \
	  fi; \
	  echo "$* $$task $$status $$seconds" >> $@; \
	done

FORCE:
