# Checks of the Knighton-LLC repository; `make ci` runs what CI runs.

SHELL := bash
.SHELLFLAGS := -eu -o pipefail -c
.DEFAULT_GOAL := ci

PYTHON ?= python3
BUILD ?= $(CURDIR)/build
export TMPDIR ?= /tmp

# Parallel steps default to one job per core
NPROC := $(shell nproc 2>/dev/null || echo 2)

# Verilator models compile through ccache when it is installed. Every model
# compiles the same Verilator runtime (about 30 CPU seconds of a small unit's
# build), and a mutant build repeats the runtime of its unit's model. The cache
# lives in the build folder, so a run needs nothing from HOME.
ifneq ($(shell command -v ccache 2>/dev/null),)
export OBJCACHE := ccache
export CCACHE_DIR ?= $(BUILD)/ccache
export CCACHE_BASEDIR ?= $(BUILD)
export CCACHE_MAXSIZE ?= 5G
export CCACHE_CONFIGPATH ?= $(BUILD)/ccache/ccache.conf
endif

# Builds checked by lint and elab. A build NAME reads the file lists in
# NAME_FILES, adds NAME_LINT_FILES for lint only, and elaborates NAME_TOP; an
# empty top checks every module that nothing instantiates. NAME_VLINT_FILES
# and NAME_ELAB_FILES replace NAME_FILES for the Verilator lint and for
# elaboration. Every listed file must exist.
SHIPPED_BUILDS := kn_top kn_top_asap7
UNIT_BUILDS := common common_asap7 dist tagpipe mshr_mem ingress_data maint csr

# The size of a build that holds kn_slice is the kn_cfg_pkg of its first list,
# rtl/kn_cfg_full.f or rtl/kn_cfg_layout.f, and the parameters of kn_top must
# name the same size. Verilator lints and Yosys elaborates kn_top at the layout
# size in a twentieth of the time; slang checks the full size.
kn_top_FILES := rtl/kn_cfg_full.f rtl/kn_top.f
kn_top_VLINT_FILES := rtl/kn_cfg_layout.f rtl/kn_top.f
kn_top_ELAB_FILES := $(kn_top_VLINT_FILES)
kn_top_LINT_FILES := rtl/kn_checkers.f
kn_top_TOP := kn_top
kn_top_ELAB_PARAMS := NUM_PORTS=2 NUM_CORE_PORTS=1 NUM_SLICES=2 NUM_SETS=256
kn_top_VLINT_PARAMS := $(kn_top_ELAB_PARAMS)
kn_top_asap7_FILES := rtl/kn_cfg_full.f rtl/kn_top_asap7.f rtl/common_asap7_sim.f
kn_top_asap7_VLINT_FILES := rtl/kn_cfg_layout.f rtl/kn_top_asap7.f rtl/common_asap7_sim.f
kn_top_asap7_ELAB_FILES := $(kn_top_asap7_VLINT_FILES)
kn_top_asap7_TOP := kn_top
kn_top_asap7_ELAB_PARAMS := $(kn_top_ELAB_PARAMS)
kn_top_asap7_VLINT_PARAMS := $(kn_top_ELAB_PARAMS)

common_FILES := rtl/common.f
common_LINT_FILES := rtl/common_checkers.f
common_TOP :=
common_asap7_FILES := rtl/common_asap7.f rtl/common_asap7_sim.f
common_asap7_TOP :=

# Unit builds read the primitives first
dist_FILES := rtl/common.f rtl/dist.f
dist_LINT_FILES := rtl/common_checkers.f rtl/dist_checkers.f
dist_TOP := kn_dist
tagpipe_FILES := rtl/common.f rtl/tagpipe.f
tagpipe_LINT_FILES := rtl/common_checkers.f rtl/tagpipe_checkers.f
tagpipe_TOP := kn_tagpipe
mshr_mem_FILES := rtl/common.f rtl/mshr_mem.f
mshr_mem_LINT_FILES := rtl/common_checkers.f rtl/mshr_mem_chk.f
mshr_mem_TOP :=
ingress_data_FILES := rtl/common.f rtl/ingress_data.f
ingress_data_LINT_FILES := rtl/common_checkers.f rtl/ingress_data_checkers.f
ingress_data_TOP :=
maint_FILES := rtl/common.f rtl/maint.f
maint_LINT_FILES := rtl/common_checkers.f rtl/maint_checkers.f
maint_TOP := kn_maint
csr_FILES := rtl/common.f rtl/csr.f
csr_LINT_FILES := rtl/common_checkers.f rtl/csr_checkers.f
csr_TOP := kn_csr

# The full size, read by elaboration only: Yosys flattens what it reads, so the
# slice is read once on its own and the top with the slice as a black box
FULL_PARAMS := NUM_PORTS=10 NUM_CORE_PORTS=8 NUM_SLICES=16 NUM_SETS=2048
kn_top_full_FILES := rtl/kn_cfg_full.f rtl/kn_top.f
kn_top_full_TOP := kn_top
kn_top_full_ELAB_PARAMS := $(FULL_PARAMS)
kn_top_full_ELAB_BLACKBOX := kn_slice
kn_slice_full_FILES := rtl/kn_cfg_full.f rtl/kn_top.f
kn_slice_full_TOP := kn_slice

BUILDS := $(SHIPPED_BUILDS) $(UNIT_BUILDS)
ELAB_BUILDS := $(BUILDS) kn_top_full kn_slice_full
RTL_SOURCES = $(shell find rtl -name '*.sv' | sort)

.PHONY: test-top test-full ci lint lint-format lint-verible test elab model formal mutants mutants-ci format check-builds coverage

ci: lint test elab formal mutants-ci coverage

# Every file list of a build and every file in it must be there
check-builds:
	@if [ -z "$(SHIPPED_BUILDS)" ] && [ -f rtl/kn_top.f ]; then \
	  echo "rtl/kn_top.f exists: add kn_top and kn_top_asap7 to SHIPPED_BUILDS"; exit 1; fi
	@for build in $(BUILDS); do \
	  echo "build $$build"; \
	done
	@for list in $(sort $(foreach b,$(ELAB_BUILDS),$($(b)_FILES) $($(b)_VLINT_FILES) \
	    $($(b)_ELAB_FILES) $($(b)_LINT_FILES))); do \
	  [ -f "$$list" ] || { echo "missing file list $$list"; exit 1; }; \
	  for source in $$(sed -e 's://.*$$::' -e '/^[[:space:]]*[+-]/d' "$$list"); do \
	    [ -f "$$source" ] || { echo "$$list: missing $$source"; exit 1; }; \
	  done; \
	done

# The lint runs are independent, so they go side by side like elab. A build
# with bound checkers also reads their waivers, which must hide the checkers'
# synchronous sampling of the reset at the design's reset net. Every shipped
# build with checkers is therefore linted by Verilator once more without them
# and their waivers (lint-design-NAME), so that a synchronous use of the reset
# in the design fails lint.
LINT_JOBS ?= $(NPROC)
DESIGN_LINT_BUILDS := $(foreach b,$(SHIPPED_BUILDS),$(if $($(b)_LINT_FILES),$(b)))
lint: check-builds
	$(MAKE) --no-print-directory -j $(LINT_JOBS) -Otarget lint-format lint-verible \
	  $(addprefix lint-design-,$(DESIGN_LINT_BUILDS)) $(addprefix lint-,$(BUILDS))

lint-%: check-builds
	verilator --lint-only -Wall --assert rtl/lint_waivers.vlt \
	  $(if $($*_LINT_FILES),rtl/lint_waivers_checkers.vlt) \
	  $(addprefix -f ,$(or $($*_VLINT_FILES),$($*_FILES)) $($*_LINT_FILES)) \
	  $(if $($*_TOP),--top-module $($*_TOP)) \
	  $(addprefix -G,$($*_VLINT_PARAMS))
	slang -q -Werror --error-limit=0 \
	  $(addprefix -f ,$($*_FILES) $($*_LINT_FILES)) $(if $($*_TOP),--top $($*_TOP))

lint-design-%: check-builds
	verilator --lint-only -Wall --assert rtl/lint_waivers.vlt \
	  $(addprefix -f ,$(or $($*_VLINT_FILES),$($*_FILES))) \
	  $(if $($*_TOP),--top-module $($*_TOP)) \
	  $(addprefix -G,$($*_VLINT_PARAMS))

lint-format:
	@[ -n "$(RTL_SOURCES)" ] || { echo "no RTL under rtl/"; exit 1; }
	verible-verilog-format --flagfile=.verible-format --verify --inplace $(RTL_SOURCES)

lint-verible:
	@[ -n "$(RTL_SOURCES)" ] || { echo "no RTL under rtl/"; exit 1; }
	verible-verilog-lint --rules_config=.verible-lint.rules $(RTL_SOURCES)

format:
	verible-verilog-format --flagfile=.verible-format --inplace $(RTL_SOURCES)

# CI runs the unit tests and the top-level tests at the layout size; the
# full-size top-level tests take a model build of their own (make test-full).
# The models are built with line coverage, so the same run feeds make coverage.
TEST_JOBS ?= $(NPROC)
test:
	mkdir -p $(BUILD)/coverage
	$(PYTHON) scripts/coverage.py --build $(BUILD)/coverage --jobs $(TEST_JOBS) --tests-only

test-top:
	mkdir -p $(BUILD)
	KN_BUILD=$(BUILD)/sim $(PYTHON) -m pytest -n $(TEST_JOBS) -q -rfEX -m "top and not full" \
	  --junitxml=$(BUILD)/test_top_results.xml dv/top

# Full-size runs share one large model and go one at a time unless asked
FULL_JOBS ?= 1
test-full:
	mkdir -p $(BUILD)
	KN_BUILD=$(BUILD)/sim $(PYTHON) -m pytest -n $(FULL_JOBS) -q -rfEX -m full \
	  --junitxml=$(BUILD)/test_full_results.xml dv/top

# Line and branch coverage of rtl/ and the cover points over the run of make
# test; fails under 90%, on a cover bin without a hit, on a failed test run or
# when a run left no data
coverage: test
	$(PYTHON) scripts/coverage.py --build $(BUILD)/coverage --report-only

# The builds are independent Yosys runs, so they go side by side; the largest
# (kn_top and kn_top_asap7 at the layout size) take about 2 GB each
ELAB_JOBS ?= 4
elab: check-builds
	$(MAKE) --no-print-directory -j $(ELAB_JOBS) -Otarget $(addprefix elab-,$(ELAB_BUILDS))

elab-%: check-builds
	mkdir -p $(BUILD)/elab/$*
	KN_ELAB_FILES="$(or $($*_ELAB_FILES),$($*_FILES))" KN_ELAB_TOP="$($*_TOP)" KN_ELAB_PARAMS="$($*_ELAB_PARAMS)" \
	  KN_ELAB_BLACKBOX="$($*_ELAB_BLACKBOX)" KN_ELAB_DIR=$(BUILD)/elab/$* \
	  yosys -q -l $(BUILD)/elab/$*/yosys.log -c scripts/elab.tcl
	@echo "elab $*: no latch, loop, undriven or multiply driven net"

model:
	$(MAKE) -C model

# The SymbiYosys files run side by side, each with its tasks in parallel
FORMAL_JOBS ?= 2
formal: ; $(MAKE) -C formal -j $(FORMAL_JOBS) -Otarget

# Each mutant runs in its own copy of rtl/ under $(BUILD)/mutants. Rows without
# a result of their own are ranked by their test's build and run times in the
# last make test, so the longest start first.
MUTANT_JOBS ?= $(NPROC)
MUTANT_TIMING := --timing $(BUILD)/coverage/sim/cpu_times.jsonl
mutants:
	KN_MUTANT_BUILD=$(BUILD)/mutants $(PYTHON) scripts/mutants.py --jobs $(MUTANT_JOBS) $(MUTANT_TIMING) run

mutants-ci:
	KN_MUTANT_BUILD=$(BUILD)/mutants $(PYTHON) scripts/mutants.py --jobs $(MUTANT_JOBS) $(MUTANT_TIMING) ci
include syn/flow.mk
