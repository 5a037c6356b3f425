# Synthesis, layout and the gate-level check on ASAP7 with the OpenROAD flow.
#
#   make synth                     kn_top at the full size, hierarchical
#   make synth UNIT=kn_tagpipe     one or more units (SIZE=full or layout)
#   make synth-buffered            paths between the units of kn_top, buffered
#   make pnr UNIT=kn_ingress       one block of the layout build to route
#   make pnr UNIT=kn_data          a parent with its blocks as macros
#   make pnr                       every block, then every parent
#   make port-budgets UNIT=kn_data block port budgets measured in the parent
#   make gls                       reset check of every block's netlist
#   make gls-top                   top-level smoke test on the kn_top netlist

SYN_BUILD ?= $(abspath $(CURDIR)/../build/syn)
SYN_CONFIG := $(CURDIR)/syn/config.mk
UNIT ?=
SIZE ?=
PNR_STAGE ?= finish

# One layout run of about 60,000 cells takes 18 GB, so a unit past this size
# is refused before floorplan and has to be split
PNR_MAX_CELLS ?= 40000

# Port bits of module $(1) in a flat netlist, which size the die of its
# layout (syn/config.mk)
port_bits = awk -v top=$(1) '$$1 == "module" { split($$2, name, "("); inside = (name[1] == top) } \
  $$1 == "endmodule" { inside = 0 } \
  inside && ($$1 == "input" || $$1 == "output" || $$1 == "inout") { \
    range = ($$2 == "signed") ? $$3 : $$2; \
    if (range ~ /^\[[0-9]+:[0-9]+\]$$/) { split(substr(range, 2, length(range) - 2), bound, ":"); \
      bits += (bound[1] > bound[2] ? bound[1] - bound[2] : bound[2] - bound[1]) + 1 } \
    else { bits += 1 } } \
  END { print bits + 0 }' $(2)

# Blocks of the layout build, laid out one by one from the same configuration
# and SDC. A unit under the cell limit is one block. A unit over it is laid
# out as its clocked parts. The modules of each block and the logic that no
# block holds yet are listed in Synthesis and layout, section "Layout blocks".
LAYOUT_UNITS := kn_csr kn_maint kn_ingress kn_mshr_cam kn_mshr_issue kn_mshr_list \
  kn_tp_array kn_tp_commit kn_tp_errors kn_replay_q kn_atomic kn_repl \
  kn_mem_wb kn_mem_trk kn_mem_stat \
  kn_data_bank kn_data_issue kn_data_port kn_data_read kn_data_rsp kn_fill_merge \
  kn_dist_port kn_dist_port_io kn_dist_rsp kn_dist_rsp_ack
# A block that is a module under other parameters than its defaults has a
# name of its own and a build folder of its own
kn_dist_port_io_MODULE := kn_dist_port
kn_dist_port_io_PARAMS := IO_PORT=1
kn_dist_rsp_ack_MODULE := kn_dist_rsp
kn_dist_rsp_ack_PARAMS := WIDTH=$$bits(kn_dist_pkg::kn_dist_ack_t)
block_module = $(or $($(1)_MODULE),$(1))

# Parents laid out with their blocks as macros (Synthesis and layout,
# "Hierarchical layout"). make pnr UNIT=<parent> first runs make pnr for each
# block, which lays the block out in its own build folder once and signs it
# off, then reads that run's abstract. A block is laid out for this on M2 to
# M5 with a power grid of its own (syn/config.mk), whether it was asked for
# alone or by its parent, so both get the same layout. PNR_BLOCK_STAGE stops
# the blocks early for a trial of the parent, whose blocks are then not
# signed off.
kn_tagpipe_BLOCKS := kn_tp_array kn_tp_commit kn_tp_errors kn_replay_q kn_atomic kn_repl
kn_data_BLOCKS := kn_data_bank kn_data_issue kn_data_port kn_data_read kn_data_rsp kn_fill_merge
kn_mem_BLOCKS := kn_mem_wb kn_mem_trk kn_mem_stat
kn_dist_BLOCKS := kn_dist_port kn_dist_port_io kn_dist_rsp kn_dist_rsp_ack
PARENT_UNITS := kn_tagpipe kn_data kn_mem kn_dist
MACRO_BLOCKS := $(foreach parent,$(PARENT_UNITS),$($(parent)_BLOCKS))
PNR_BLOCK_STAGE ?= finish
LAYOUT_PARAMS := NUM_PORTS=2 NUM_CORE_PORTS=1 NUM_SLICES=2 NUM_SETS=256
# kn_data is mapped module by module as well, because ABC on the whole unit
# flattened did not finish in an hour. The timing report still reads the
# netlist flat, so paths between its modules are timed whole.
HIERARCHICAL_UNITS := kn_top kn_slice kn_data kn_tagpipe

# File lists of each unit, read after the ASAP7 primitives
kn_top_LISTS := rtl/kn_top_asap7.f
kn_slice_LISTS := rtl/kn_top_asap7.f
kn_dist_LISTS := rtl/dist.f
kn_tagpipe_LISTS := rtl/tagpipe.f
kn_ingress_LISTS := rtl/ingress_data.f
kn_data_LISTS := rtl/ingress_data.f
kn_mshr_LISTS := rtl/mshr_mem.f
kn_mem_LISTS := rtl/mshr_mem.f
kn_maint_LISTS := rtl/maint.f
kn_csr_LISTS := rtl/csr.f

# A part of a unit (a module inside it, such as one data bank with its
# stages) is built from the unit list that holds its module
UNIT_LISTS := rtl/dist.f rtl/tagpipe.f rtl/ingress_data.f rtl/mshr_mem.f rtl/maint.f rtl/csr.f
unit_lists = $(or $($(1)_LISTS),$(firstword $(foreach list,$(UNIT_LISTS),$(if $(shell \
  grep -l -E '^module $(1)\b' $(call syn_list_files,$(list)) 2>/dev/null),$(list)))))

# kn_top stops after Yosys, before the flow's synth target writes its netlist
# into an OpenROAD database, and is timed by syn/hier_timing.py. OpenROAD links
# a netlist flat, and the full-size kn_top does not fit in memory that way. Every unit
# module is timed on its own with the unit SDC, then kn_top is timed with the
# slices' units replaced by the timing models of their own runs (see
# Synthesis and layout, "Timing kn_top"). Units are given as name and the path
# of an instance, whose worst endpoint in the kn_top runs is reported whether
# synthesis kept the unit as a module or not. The first I/O port follows the
# core ports.
HIER_SLICE := g_slice[0].u_slice
HIER_IO_PORT = $(if $(filter layout,$(SYN_RUN_SIZE)),1,8)
HIER_UNITS = kn_slice $(HIER_SLICE) \
  kn_ingress $(HIER_SLICE).u_ingress kn_tagpipe $(HIER_SLICE).u_tagpipe \
  kn_mshr $(HIER_SLICE).u_mshr kn_mem $(HIER_SLICE).u_mem \
  kn_data $(HIER_SLICE).u_data kn_maint $(HIER_SLICE).u_maint \
  kn_dist u_dist kn_dist_port u_dist.g_port[0].u_port \
  kn_dist_port_io u_dist.g_port[$(HIER_IO_PORT)].u_port \
  kn_dist_rsp u_dist.u_rdata_rsp kn_dist_rsp_ack u_dist.u_ack_rsp kn_csr u_csr
# Paths between the units of slice 0, each through one or more groups of unit
# pins: the T5 issue into the bank command registers, the T4 reservation into
# the WDB read through the merge pop, and the fill-queue retirement into the
# MSHR free count that T3 reads
HIER_PATHS := t5_issue u_data/tagpipe_data_*_t5_i*,u_data/g_bank*/* \
  t4_wdb_read u_data/tagpipe_data_*_reserve_t4_i,u_data/data_ingress_wdb_rd*_o* \
  retire_free_count u_mshr.u_cam/data_mshr_merge_done_i,u_mshr.u_cam/mshr_tagpipe_free_count_t3_o*
HIER_STA_THREADS ?= 2

# Clock arrival at the way RAM macros of a laid-out data bank, reported
# before the sign-off check (syn/kn_data_bank_macros.tcl places them)
kn_data_bank_CLOCK_REPORT := syn/kn_data_bank_clock.tcl

# Modules reported inside the kn_data synthesis
kn_data_UNIT_PREFIXES := kn_data_bank g_bank[0].u_bank/ kn_data_issue u_issue/ \
  kn_data_port u_port/ kn_data_read u_read/ kn_fill_merge u_merge/ kn_data_rsp u_rsp/ \
  kn_amo_alu u_alu/

# The behavioral RAMs and the macro models are for simulation only, so they are
# dropped from every synthesis source list, as are files listed twice.
SYN_SIM_ONLY := rtl/common/kn_ram_1rw.sv rtl/common/kn_ram_1r1w.sv
syn_list_files = $(shell sed -e 's://.*$$::' $(1) | awk 'NF { print $$1 }')
# A run at a named size also reads that size's kn_cfg_pkg, which sets the
# sizes of kn_slice
syn_size_list = $(if $(2),rtl/kn_cfg_$(2).f)
syn_sources = $(shell printf '%s\n' $(call syn_list_files,$(call syn_size_list,$(1),$(2)) \
  rtl/common_asap7.f $(call unit_lists,$(1))) \
  | awk '!seen[$$0]++' \
  | grep -v -x -F $(addprefix -e ,$(SYN_SIM_ONLY) $(call syn_list_files,rtl/common_asap7_sim.f)))
syn_module_file = $(shell grep -l -E '^module $(1)\b' $(call syn_sources,$(1)) 2>/dev/null)
syn_layout_params = $(foreach p,$(LAYOUT_PARAMS),$(if $(shell grep -E -q \
  '^\s*parameter\b.*\b$(firstword $(subst =, ,$(p)))\b' $(call syn_module_file,$(1)) \
  && echo yes),$(subst =, ,$(p))))

# Environment of one flow run of block $(1) at size $(2). A block parameter
# may be an expression, whose $ is escaped for the shell.
syn_block_params = $(if $(filter layout,$(2)),$(call syn_layout_params,$(call block_module,$(1)))) \
  $(subst =, ,$($(1)_PARAMS))
# The layout of a parent reads its blocks as macros and has a build variant of
# its own (<size>_blocks). Its own logic is small enough to map flat.
syn_parent = $(if $(SYN_RUN_LAYOUT),$($(1)_BLOCKS))
syn_env = KN_UNIT=$(call block_module,$(1)) KN_SIZE=$(2) \
  KN_VERILOG_FILES="$(addprefix $(CURDIR)/,$(call syn_sources,$(call block_module,$(1)),$(2)))" \
  KN_TOP_PARAMS="$(subst $$,\$$,$(call syn_block_params,$(1),$(2)))" \
  KN_HIERARCHICAL=$(if $(and $(filter $(1),$(HIERARCHICAL_UNITS)),$(if $(call syn_parent,$(1)),,1)),1,0) \
  KN_MACRO_BLOCK=$(if $(filter $(1),$(MACRO_BLOCKS)),1,0) \
  KN_BLOCKS="$(call syn_parent,$(1))" \
  KN_KEEP_MODULES="$(call syn_kept_blocks,$(1))"
# The modules of a parent's blocks, which its hierarchical synthesis keeps
syn_kept_blocks = $(if $(and $(filter $(1),$(HIERARCHICAL_UNITS)),$(if $(call syn_parent,$(1)),,1)), \
  $(sort $(foreach block,$($(1)_BLOCKS),$(call block_module,$(block)))))
syn_variant = $(2)$(if $(call syn_parent,$(1)),_blocks)
syn_results = $(SYN_BUILD)/$(1)/results/asap7/$(call block_module,$(1))/$(call syn_variant,$(1),$(2))
syn_reports = $(SYN_BUILD)/$(1)/reports/asap7/$(call block_module,$(1))/$(call syn_variant,$(1),$(2))

# Abstract of a block as the flow's BLOCKS reads it in the parent's build
# folder: the LEF, the slow corner as the typical and slow view, the fast
# corner as the fast view, and the GDS, each a link to the block's own run
block_link_dir = $(SYN_BUILD)/$(1)/results/asap7/$(1)_$(2)/$(SYN_RUN_SIZE)_blocks
block_links = $(call block_link_dir,$(1),$(2))/$(2).lef:$(2).lef \
  $(call block_link_dir,$(1),$(2))/$(2)_typ.lib:$(2)_WC.lib \
  $(call block_link_dir,$(1),$(2))/$(2)_slow.lib:$(2)_WC.lib \
  $(call block_link_dir,$(1),$(2))/$(2)_fast.lib:$(2)_BC.lib \
  $(call block_link_dir,$(1),$(2))/6_final.gds:6_final.gds

# Odb of each stage that a block's abstract can be taken from
stage_odb_floorplan := 2_floorplan
stage_odb_place := 3_place
stage_odb_cts := 4_cts
stage_odb_grt := 5_1_grt
stage_odb_route := 5_route
stage_odb_finish := 6_final

# One flow run: synthesis of SYN_RUN_UNIT at SYN_RUN_SIZE and the slow-corner
# report of its netlist, then with SYN_RUN_LAYOUT the layout up to PNR_STAGE
# and the sign-off check
SYN_RUN_UNIT ?=
SYN_RUN_SIZE ?=
SYN_RUN_LAYOUT ?=
SYN_RUN_STAGE = $(PNR_STAGE)
syn_run = cd $(SYN_BUILD)/$(SYN_RUN_UNIT) && $(call syn_env,$(SYN_RUN_UNIT),$(SYN_RUN_SIZE)) \
  TMPDIR=/tmp $(MAKE) --no-print-directory -f $$FLOW_HOME/Makefile DESIGN_CONFIG=$(SYN_CONFIG)
SYN_RUN_REPORTS = $(call syn_reports,$(SYN_RUN_UNIT),$(SYN_RUN_SIZE))
SYN_RUN_RESULTS = $(call syn_results,$(SYN_RUN_UNIT),$(SYN_RUN_SIZE))

.PHONY: synth synth-buffered pnr gls syn-run

syn-run:
	@[ -n "$${FLOW_HOME:-}" ] || { echo "FLOW_HOME is not set"; exit 1; }
	@[ -n "$(call unit_lists,$(call block_module,$(SYN_RUN_UNIT)))" ] || { echo "no file list for unit $(SYN_RUN_UNIT)"; exit 1; }
	@for list in rtl/common_asap7.f $(call unit_lists,$(call block_module,$(SYN_RUN_UNIT))); do \
	  [ -f $$list ] || { echo "$(SYN_RUN_UNIT): missing file list $$list"; exit 1; }; done
	mkdir -p $(SYN_BUILD)/$(SYN_RUN_UNIT)
ifneq ($(call syn_parent,$(SYN_RUN_UNIT)),)
	@$(foreach block,$($(SYN_RUN_UNIT)_BLOCKS),[ $(call block_module,$(block)) = $(block) ] || { \
	  echo "$(SYN_RUN_UNIT): $(block) is $(call block_module,$(block)) under other parameters, whose abstract a parent cannot tell apart yet"; \
	  exit 1; };)
	@# A block already routed from its current netlist is finished and signed
	@# off whatever PNR_BLOCK_STAGE says
	@failed=; $(foreach block,$($(SYN_RUN_UNIT)_BLOCKS),stage=$(PNR_BLOCK_STAGE); \
	  [ $(call syn_results,$(block),$(SYN_RUN_SIZE))/6_final.odb -nt \
	    $(call syn_results,$(block),$(SYN_RUN_SIZE))/1_2_yosys.v ] && stage=finish; \
	  $(MAKE) --no-print-directory syn-run SYN_RUN_UNIT=$(block) SYN_RUN_SIZE=$(SYN_RUN_SIZE) \
	    SYN_RUN_LAYOUT=1 PNR_STAGE=$$stage || failed="$$failed $(block)";) \
	[ -z "$$failed" ] || [ $(PNR_BLOCK_STAGE) != finish ] || { \
	  echo "$(SYN_RUN_UNIT): blocks not signed off:$$failed"; exit 1; }
	$(foreach block,$($(SYN_RUN_UNIT)_BLOCKS),mkdir -p $(call block_link_dir,$(SYN_RUN_UNIT),$(block)) && \
	  $(foreach link,$(call block_links,$(SYN_RUN_UNIT),$(block)),ln -sfn \
	    $(call syn_results,$(block),$(SYN_RUN_SIZE))/$(lastword $(subst :, ,$(link))) $(firstword $(subst :, ,$(link))) &&) \
	  [ $(call syn_results,$(block),$(SYN_RUN_SIZE))/$(block).lef -nt $(call syn_results,$(block),$(SYN_RUN_SIZE))/1_2_yosys.v ] || { \
	    echo "$(SYN_RUN_UNIT): no abstract of $(block) from its netlist"; exit 1; };)
	$(syn_run) KN_BLOCKS_SYNTH=1 results/asap7/$(SYN_RUN_UNIT)/$(call syn_variant,$(SYN_RUN_UNIT),$(SYN_RUN_SIZE))/1_2_yosys.v
	@# This Yosys step does not read the block libraries, which the flow takes
	@# as its inputs once BLOCKS is set, so a newer abstract must not run it again
	touch $(SYN_RUN_RESULTS)/1_1_yosys_canonicalize.rtlil
	touch $(SYN_RUN_RESULTS)/1_2_yosys.sdc
	@# OpenROAD does not read parameters on an instance of a macro
	awk -v blocks="$($(SYN_RUN_UNIT)_BLOCKS)" 'BEGIN { count = split(blocks, list, " "); \
	    for (i = 1; i <= count; i++) block[list[i]] = 1 } \
	  skip && /^ *\) / { sub(/^ *\) /, ""); print head $$0; skip = 0; next } \
	  skip { next } \
	  $$2 == "#(" && ($$1 in block) { head = "  " $$1 " "; skip = 1; next } \
	  { print }' $(SYN_RUN_RESULTS)/1_2_yosys.v > $(SYN_RUN_RESULTS)/1_2_yosys.v.blocks
	mv $(SYN_RUN_RESULTS)/1_2_yosys.v.blocks $(SYN_RUN_RESULTS)/1_2_yosys.v
	@echo "$(SYN_RUN_UNIT): $$(grep -c -E '^ *($(subst $(eval) ,|,$($(SYN_RUN_UNIT)_BLOCKS))) ' $(SYN_RUN_RESULTS)/1_2_yosys.v) block instances"
endif
ifeq ($(SYN_RUN_UNIT),kn_top)
	$(syn_run) results/asap7/kn_top/$(SYN_RUN_SIZE)/1_2_yosys.v
	@command -v sta > /dev/null || { echo "sta (OpenSTA) is not on PATH"; exit 1; }
	rm -f $(SYN_RUN_REPORTS)/kn_synth_timing.rpt
	libs="$$($(syn_run) print-WC_LIB_FILES | sed -n 's/^WC_LIB_FILES: //p')"; \
	[ -n "$$libs" ] || { echo "no slow-corner Liberty files"; exit 1; }; \
	$(PYTHON) $(CURDIR)/syn/hier_timing.py --threads $(HIER_STA_THREADS) \
	  --netlist $(call syn_results,kn_top,$(SYN_RUN_SIZE))/1_2_yosys.v \
	  --out $(SYN_RUN_REPORTS)/hier --report $(SYN_RUN_REPORTS)/kn_synth_timing.rpt \
	  --sdc $(CURDIR)/syn/constraint.sdc --libs "$$libs" \
	  --units '$(HIER_UNITS)' --paths '$(HIER_PATHS)'
	$(MAKE) --no-print-directory synth-buffered SIZE=$(SYN_RUN_SIZE)
else
	@# The flow copies the SDC at synthesis, so a newer budget table of this
	@# block puts a fresh copy in place, and every step from 1_synth runs again
	@for table in $(wildcard syn/budgets/*.tcl); do \
	  if [ -f $(SYN_RUN_RESULTS)/1_2_yosys.sdc ] && [ $$table -nt $(SYN_RUN_RESULTS)/1_2_yosys.sdc ] \
	    && grep -q '^  $(call block_module,$(SYN_RUN_UNIT)) ' $$table; then \
	    echo "$(SYN_RUN_UNIT): port budgets of $$table"; cp syn/constraint.sdc $(SYN_RUN_RESULTS)/1_2_yosys.sdc; fi; \
	done
	$(syn_run) synth
	$(syn_run) run RUN_SCRIPT=$(CURDIR)/syn/timing.tcl RUN_LOG_NAME_STEM=kn_synth_timing \
	  KN_REPORT=$(SYN_RUN_REPORTS)/kn_synth_timing.rpt \
	  KN_UNIT_PREFIXES="$($(SYN_RUN_UNIT)_UNIT_PREFIXES)"
	grep -E '^(cells|area|wns|path|internal|unit)' $(SYN_RUN_REPORTS)/kn_synth_timing.rpt
endif
ifneq ($(SYN_RUN_LAYOUT),)
	@cells=$$(awk '/^cells/ { print $$2 }' $(SYN_RUN_REPORTS)/kn_synth_timing.rpt); \
	[ "$$cells" -le $(PNR_MAX_CELLS) ] || { \
	  echo "$(SYN_RUN_UNIT): $$cells cells, over the layout limit of $(PNR_MAX_CELLS)"; exit 1; }
	pins=$$($(call port_bits,$(call block_module,$(SYN_RUN_UNIT)),$(call syn_results,$(SYN_RUN_UNIT),$(SYN_RUN_SIZE))/1_2_yosys.v)); \
	area=$$(awk '/^area/ { print $$2 }' $(SYN_RUN_REPORTS)/kn_synth_timing.rpt); \
	[ "$${pins:-0}" -gt 0 ] && [ -n "$$area" ] || { \
	  echo "$(SYN_RUN_UNIT): no port bits or cell area in the synthesized netlist"; exit 1; }; \
	echo "$(SYN_RUN_UNIT): $$pins pins, $$area um2 of cells"; \
	export KN_PINS=$$pins KN_CELL_AREA=$$area; $(syn_run) $(SYN_RUN_STAGE)
ifneq ($(and $(filter $(SYN_RUN_UNIT),$(MACRO_BLOCKS)),$(filter-out finish,$(SYN_RUN_STAGE))),)
	@# Abstract of a block stopped early, for a trial of its parent
	[ -n "$(stage_odb_$(SYN_RUN_STAGE))" ] && [ $(SYN_RUN_STAGE) != floorplan ] || { \
	  echo "$(SYN_RUN_UNIT): no abstract before pin placement ($(SYN_RUN_STAGE))"; exit 1; }
	$(syn_run) do-generate_abstract ABSTRACT_SOURCE=$(stage_odb_$(SYN_RUN_STAGE))
endif
	@[ "$(SYN_RUN_STAGE)" = finish ] || { echo "$(SYN_RUN_UNIT): stopped at $(SYN_RUN_STAGE), not signed off"; exit 1; }
ifneq ($($(SYN_RUN_UNIT)_CLOCK_REPORT),)
	$(syn_run) run RUN_SCRIPT=$(CURDIR)/$($(SYN_RUN_UNIT)_CLOCK_REPORT) RUN_LOG_NAME_STEM=kn_clock \
	  KN_CLOCK_STAGE=final KN_REPORT=$(SYN_RUN_REPORTS)/kn_clock.rpt
	cat $(SYN_RUN_REPORTS)/kn_clock.rpt
endif
	$(syn_run) run RUN_SCRIPT=$(CURDIR)/syn/timing.tcl RUN_LOG_NAME_STEM=kn_signoff \
	  KN_TIMING_STAGE=final KN_REPORT=$(SYN_RUN_REPORTS)/kn_signoff.rpt \
	  || { grep -E '^(unrouted|drc|slack|signoff)' $(SYN_RUN_REPORTS)/kn_signoff.rpt; exit 1; }
	grep -E '^(unrouted|drc|slack|signoff)' $(SYN_RUN_REPORTS)/kn_signoff.rpt
ifneq ($(filter $(SYN_RUN_UNIT),$(MACRO_BLOCKS)),)
	$(syn_run) generate_abstract
endif
	$(syn_run) elapsed | tee $(SYN_RUN_REPORTS)/kn_elapsed.rpt
endif

# Units run one after the other, and every unit runs even when one fails
syn_each = failed=; for unit in $(1); do \
	  $(MAKE) --no-print-directory syn-run SYN_RUN_UNIT=$$unit SYN_RUN_SIZE=$(2) \
	    SYN_RUN_LAYOUT=$(3) || failed="$$failed $$unit"; \
	done; [ -z "$$failed" ] || { echo "failed:$$failed"; exit 1; }

synth:
	@$(call syn_each,$(or $(UNIT),kn_top),$(or $(SIZE),full))

# Paths between the units of slice 0 and between the parts of kn_dist, timed
# in OpenROAD with the nets buffered (see Synthesis and layout, "Timing
# kn_top"). Each group is a name, an instance path and the parts below it,
# where * stands for one name. HIER_NETLIST times another kn_top netlist than
# that of make synth at SIZE, and HIER_BUFFER_ARGS=--skip-unbuffered-parts
# leaves out the part paths before buffering.
HIER_BUFFER_GROUPS = slice $(HIER_SLICE) u_ingress u_tagpipe u_mshr u_mem u_data u_maint; \
  dist u_dist g_port[*].u_port u_rdata_rsp u_ack_rsp
HIER_NETLIST ?=
HIER_BUFFER_ARGS ?=
synth-buffered: SYN_RUN_UNIT = kn_top
synth-buffered: SYN_RUN_SIZE = $(or $(SIZE),full)
synth-buffered:
	@[ -n "$${FLOW_HOME:-}" ] || { echo "FLOW_HOME is not set"; exit 1; }
	@command -v openroad > /dev/null || { echo "openroad is not on PATH"; exit 1; }
	mkdir -p $(SYN_BUILD)/kn_top $(SYN_RUN_REPORTS)
	rm -f $(SYN_RUN_REPORTS)/kn_buffered_timing.rpt
	libs="$$($(syn_run) print-WC_LIB_FILES | sed -n 's/^WC_LIB_FILES: //p')"; \
	lefs="$$(for name in TECH_LEF SC_LEF ADDITIONAL_LEFS; do \
	  $(syn_run) print-$$name | sed -n "s/^$$name: //p"; done)"; \
	dont_use="$$($(syn_run) print-DONT_USE_CELLS | sed -n 's/^DONT_USE_CELLS: //p')"; \
	[ -n "$$libs" ] && [ $$(echo $$lefs | wc -w) -ge 3 ] || { echo "no slow-corner Liberty or LEF files"; exit 1; }; \
	$(PYTHON) $(CURDIR)/syn/buffered_timing.py --threads $(HIER_STA_THREADS) \
	  --netlist $(or $(HIER_NETLIST),$(call syn_results,kn_top,$(SYN_RUN_SIZE))/1_2_yosys.v) \
	  --out $(SYN_RUN_REPORTS)/buffered --report $(SYN_RUN_REPORTS)/kn_buffered_timing.rpt \
	  --sdc $(CURDIR)/syn/constraint.sdc --libs "$$libs" --lefs "$$lefs" --dont-use "$$dont_use" \
	  --groups '$(HIER_BUFFER_GROUPS)' $(HIER_BUFFER_ARGS)

pnr:
	@$(call syn_each,$(or $(UNIT),$(LAYOUT_UNITS) $(PARENT_UNITS)),layout,1)

# Port budgets of the blocks of a parent that its synthesis keeps as modules
# (kn_data, kn_tagpipe), measured in its layout-size netlist and written to
# syn/budgets/<parent>.tcl, which syn/constraint.sdc reads
.PHONY: port-budgets
port-budgets: SYN_RUN_UNIT = $(UNIT)
port-budgets: SYN_RUN_SIZE = layout
port-budgets:
	@[ -n "$(UNIT)" ] && [ -n "$($(UNIT)_BLOCKS)" ] && [ -n "$(filter $(UNIT),$(HIERARCHICAL_UNITS))" ] || { \
	  echo "port-budgets: UNIT must be a parent whose synthesis keeps its blocks ($(filter $(PARENT_UNITS),$(HIERARCHICAL_UNITS)))"; exit 1; }
	@command -v sta > /dev/null || { echo "sta (OpenSTA) is not on PATH"; exit 1; }
	mkdir -p $(SYN_BUILD)/$(UNIT) syn/budgets
	$(syn_run) results/asap7/$(UNIT)/layout/1_2_yosys.v
	libs="$$($(syn_run) print-WC_LIB_FILES | sed -n 's/^WC_LIB_FILES: //p')"; [ -n "$$libs" ] || { echo "no slow-corner Liberty files"; exit 1; }; \
	KN_PARENT=$(UNIT) KN_LIB_FILES="$$libs" KN_NETLIST=$(call syn_results,$(UNIT),layout)/1_2_yosys.v \
	  KN_SDC=$(CURDIR)/syn/constraint.sdc KN_OUTPUT=$(CURDIR)/syn/budgets/$(UNIT).tcl \
	  KN_BLOCKS="$(sort $(foreach block,$($(UNIT)_BLOCKS),$(call block_module,$(block))))" \
	  KN_SOURCE="make synth UNIT=$(UNIT) SIZE=layout" \
	  sta -no_splash -exit $(CURDIR)/syn/port_budgets.tcl
	@cat syn/budgets/$(UNIT).tcl


# Gate-level reset check from X of each laid-out block's layout-size netlist,
# with the block's inputs tied off by its wrapper syn/gls/<block>.sv
GLS_UNITS ?= $(LAYOUT_UNITS)
GLS_RUN_UNIT ?=
GLS_CELLS = $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/*RVT*.v) \
  $(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v
GLS_MACROS = $(call syn_list_files,rtl/common_asap7_sim.f)
GLS_PACKAGES = rtl/common/kn_pkg.sv rtl/slice/kn_data_pkg.sv
GLS_DIR = $(SYN_BUILD)/gls
# A block under other parameters than its module's defaults takes the
# module's wrapper unless it has one of its own. The block's parameters reach
# that wrapper as the macros in <block>_GLS_DEFINES, because Icarus does not
# read kn_dist_pkg and so cannot evaluate a value such as the WIDTH of
# kn_dist_rsp_ack. KN_GLS_ACK_LANE gives the kn_dist_rsp wrapper the width of
# the acknowledgement entry.
gls_wrapper = $(firstword $(wildcard syn/gls/$(1).sv) syn/gls/$(call block_module,$(1)).sv)
kn_dist_rsp_ack_GLS_DEFINES := KN_GLS_ACK_LANE

.PHONY: gls-run gls-top gls-top-gates

gls-run:
	@[ -f $(call gls_wrapper,$(GLS_RUN_UNIT)) ] || { echo "$(GLS_RUN_UNIT): no wrapper $(call gls_wrapper,$(GLS_RUN_UNIT))"; exit 1; }
	$(MAKE) --no-print-directory syn-run SYN_RUN_UNIT=$(GLS_RUN_UNIT) SYN_RUN_SIZE=layout
	mkdir -p $(GLS_DIR)
	iverilog -g2012 -o $(GLS_DIR)/$(GLS_RUN_UNIT).vvp -s kn_gls_tb \
	  $(addprefix -D,$($(GLS_RUN_UNIT)_GLS_DEFINES)) \
	  $(GLS_PACKAGES) syn/gls/kn_gls_tb.sv $(call gls_wrapper,$(GLS_RUN_UNIT)) \
	  $(call syn_results,$(GLS_RUN_UNIT),layout)/1_2_yosys.v $(GLS_CELLS) $(GLS_MACROS)
	vvp -n $(GLS_DIR)/$(GLS_RUN_UNIT).vvp | tee $(GLS_DIR)/$(GLS_RUN_UNIT).log
	grep -q '^GLS PASS' $(GLS_DIR)/$(GLS_RUN_UNIT).log

gls:
	@failed=; for unit in $(GLS_UNITS); do \
	  $(MAKE) --no-print-directory gls-run GLS_RUN_UNIT=$$unit || failed="$$failed $$unit"; \
	done; [ -z "$$failed" ] || { echo "gls failed:$$failed"; exit 1; }

# Top-level smoke test on the layout-size kn_top netlist in Verilator. Yosys
# first replaces every standard cell by its Liberty function, keeping the
# netlist's own hierarchy (syn/gls/cell_functions.tcl), because the platform's
# cell models are UDPs with timing checks that give Verilator about four times
# the C++ of the plain gates. The macros keep their simulation models. Every
# netlist module of at least GLS_TOP_BLOCK_CELLS gates is built as a
# hierarchical block of its own, so that each block is optimized and compiled
# in a run of its own. Each module goes into a file of its own, which Verilator finds by
# name. The blocks are verilated one at a time and their C++ is split into
# small files (syn/gls_top.py), which are compiled with two jobs unless
# KN_BUILD_JOBS says otherwise.
# The netlist's top is renamed and wrapped in a kn_top with the RTL's
# parameters and ports, so the testbench instantiates it unchanged; the
# wrapper stops at elaboration if the testbench asks for another size.
#
# GLS_TOP_NETLIST names an existing layout-size netlist (1_2_yosys.v of
# make synth UNIT=kn_top SIZE=layout), which is then read and not rebuilt.
# The converted netlist is kept while the netlist and the conversion script
# are unchanged, so a failed build is repeated without the conversion, and
# gls-top-gates runs the conversion alone.
GLS_TOP_DIR = $(GLS_DIR)/kn_top
GLS_TOP_NETLIST ?=
gls_top_netlist = $(or $(GLS_TOP_NETLIST),$(call syn_results,kn_top,layout)/1_2_yosys.v)
GLS_LIBERTY = $(wildcard $(FLOW_HOME)/platforms/asap7/lib/NLDM/asap7sc7p5t_*_RVT_TT_nldm_2*.lib*)
GLS_MACRO_LIBS = $(wildcard $(FLOW_HOME)/platforms/asap7/lib/NLDM/fake*.lib)
GLS_TOP_BLOCK_CELLS ?= 20000
gls_top_checks = $(foreach p,$(LAYOUT_PARAMS),$(firstword $(subst =, ,$(p))) != $(lastword $(subst =, ,$(p))) ||)
layout_param = $(lastword $(subst =, ,$(filter $(1)=%,$(LAYOUT_PARAMS))))

gls-top:
ifeq ($(GLS_TOP_NETLIST),)
	$(MAKE) --no-print-directory syn-run SYN_RUN_UNIT=kn_top SYN_RUN_SIZE=layout
endif
	@[ -f "$(gls_top_netlist)" ] || { echo "gls-top: no kn_top netlist at $(gls_top_netlist)"; exit 1; }
	$(MAKE) --no-print-directory gls-top-gates GLS_TOP_NETLIST=$(gls_top_netlist)
	{ echo '// Generated by syn/flow.mk (gls-top) from the gate counts of kn_top_gates.stat'; \
	  echo '`verilator_config'; \
	  awk '/^=== .* ===$$/ { name = $$2 } /^ +[0-9]+ +cells$$/ && name != "" { \
	    if ($$1 >= $(GLS_TOP_BLOCK_CELLS) && name != "design" && name != "kn_top_netlist") \
	      print "hier_block -module \"" name "\""; name = "" }' $(GLS_TOP_DIR)/kn_top_gates.stat; \
	} > $(GLS_TOP_DIR)/kn_top_blocks.vlt
	@echo "gls-top: $$(grep -c '^hier_block' $(GLS_TOP_DIR)/kn_top_blocks.vlt) hierarchical blocks"
	rm -rf $(GLS_TOP_DIR)/modules
	mkdir -p $(GLS_TOP_DIR)/modules
	awk -v dir=$(GLS_TOP_DIR)/modules '/^module / { name = $$2; sub(/^\\/, "", name); sub(/\(.*/, "", name); \
	  file = dir "/" name ".v" } file != "" { print > file } /^endmodule/ { close(file); file = "" }' \
	  $(GLS_TOP_DIR)/kn_top_gates.v
	test -f $(GLS_TOP_DIR)/modules/kn_top_netlist.v
	{ echo '// Generated by syn/flow.mk (gls-top) from rtl/top/kn_top.sv: the netlist in the RTL ports'; \
	  sed -n '/^module kn_top$$/,/^);$$/p' rtl/top/kn_top.sv; \
	  echo '  if ($(gls_top_checks) 0) begin : g_size'; \
	  echo '    $$fatal(1, "the kn_top netlist is built for $(LAYOUT_PARAMS)");'; \
	  echo '  end'; \
	  echo '  kn_top_netlist u_netlist (.*);'; \
	  echo 'endmodule'; } > $(GLS_TOP_DIR)/kn_top.sv
	KN_BUILD=$(GLS_TOP_DIR)/sim KN_BUILD_JOBS=$${KN_BUILD_JOBS:-2} \
	  KN_GLS_SOURCES="$(GLS_TOP_DIR)/kn_top_blocks.vlt $(addprefix $(CURDIR)/,$(GLS_MACROS)) \
	  $(GLS_TOP_DIR)/modules/kn_top_netlist.v $(GLS_TOP_DIR)/kn_top.sv" KN_GLS_LIBRARY=$(GLS_TOP_DIR)/modules \
	  $(PYTHON) -m pytest -p no:cacheprovider -q -rfE syn/gls_top.py

gls-top-gates: $(GLS_TOP_DIR)/kn_top_gates.v

$(GLS_TOP_DIR)/kn_top_gates.v: $(gls_top_netlist) syn/gls/cell_functions.tcl
	@[ $(words $(GLS_LIBERTY)) -eq 5 ] || { echo "gls-top: cell libraries not found: $(GLS_LIBERTY)"; exit 1; }
	mkdir -p $(GLS_TOP_DIR)
	sed -n '/^module kn_top(/,/^endmodule/p' $< > $(GLS_TOP_DIR)/kn_top_module.v
	@grep -q -E '^ *input \[$(shell echo $$(($(call layout_param,NUM_PORTS) - 1))):0\] s_axi_awvalid_i;' $(GLS_TOP_DIR)/kn_top_module.v \
	  && grep -q -E '^ *output \[$(shell echo $$(($(call layout_param,NUM_SLICES) - 1))):0\] m_axi_awvalid_o;' $(GLS_TOP_DIR)/kn_top_module.v \
	  || { echo "gls-top: $< is not a kn_top netlist with $(LAYOUT_PARAMS)"; exit 1; }
	sed -E 's/^module kn_top\(/module kn_top_netlist(/' $< > $(GLS_TOP_DIR)/kn_top_netlist.v
	grep -q '^module kn_top_netlist(' $(GLS_TOP_DIR)/kn_top_netlist.v
	rm -f $@ $(GLS_TOP_DIR)/kn_top_gates.stat
	KN_GLS_LIBERTY="$(GLS_LIBERTY)" KN_GLS_MACRO_LIBS="$(GLS_MACRO_LIBS)" \
	  KN_GLS_NETLIST=$(GLS_TOP_DIR)/kn_top_netlist.v KN_GLS_TOP=kn_top_netlist \
	  KN_GLS_OUTPUT=$@.partial KN_GLS_STAT=$(GLS_TOP_DIR)/kn_top_gates.stat \
	  TMPDIR=/tmp yosys -q -l $(GLS_TOP_DIR)/cell_functions.log -c syn/gls/cell_functions.tcl
	mv $@.partial $@
