# OpenROAD flow configuration of every Knighton-LLC build on ASAP7.
#
# syn/flow.mk passes the unit (KN_UNIT), its sources (KN_VERILOG_FILES), its
# top-level parameters (KN_TOP_PARAMS), the size (KN_SIZE), whether to keep
# the hierarchy (KN_HIERARCHICAL), whether a parent reads the block as a macro
# (KN_MACRO_BLOCK) and, for the layout of a parent, its blocks (KN_BLOCKS).

export PLATFORM = asap7
export DESIGN_NAME = $(KN_UNIT)
export DESIGN_NICKNAME = $(KN_UNIT)
# A parent laid out with its blocks as macros has a netlist of its own, so it
# gets a build folder apart from that of its flat synthesis
export FLOW_VARIANT = $(KN_SIZE)$(if $(KN_BLOCKS),_blocks)

export VERILOG_FILES = $(KN_VERILOG_FILES)
# Taken unexpanded, because a parameter value may hold a $ (a $bits expression)
export VERILOG_TOP_PARAMS = $(value KN_TOP_PARAMS)
KN_SYN_DIR := $(dir $(abspath $(lastword $(MAKEFILE_LIST))))
export SDC_FILE = $(KN_SYN_DIR)constraint.sdc

# Threads of every OpenROAD step. The flow's default is every core of the
# machine, which a layout shares with other builds.
export NUM_CORES ?= 3

# Synthesis
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export SYNTH_HIERARCHICAL = $(KN_HIERARCHICAL)
# The slang front end copies the body of every instance unless instance
# caching is on, which would give sixteen kn_slice modules at the full size.
# With it, instances with the same parameters share one module, so each slice
# unit and port variant is synthesized once.
export SYNTH_SLANG_ARGS = $(if $(filter 1,$(KN_HIERARCHICAL)),--disable-instance-caching=false)
# A parent synthesized with its hierarchy keeps each of its blocks as a
# module, also one below the size at which the flow keeps a module
# (kn_data_rsp in kn_data), so that the netlist has the block boundaries of
# the layout, where make port-budgets measures. The front end names a module
# after its first instance (kn_data_rsp$kn_data.u_rsp), so the names are read
# from the run's canonical netlist, which Yosys writes before it maps.
ifneq ($(KN_KEEP_MODULES),)
export SYNTH_KEEP_MODULES = $(shell sed -n -E \
  's/^module \\(($(subst $(eval) ,|,$(strip $(KN_KEEP_MODULES))))\$$.*)$$/\1/p' \
  $(RESULTS_DIR)/1_1_yosys_canonicalize.rtlil 2>/dev/null)
endif
export ADDER_MAP_FILE =

# Slow corner for optimization, both corners for sign-off. The macro
# libraries have one corner, so both corners read the same one.
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(KN_MACRO_LIBS) $(BLOCK_SLOW_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(KN_MACRO_LIBS) $(BLOCK_FAST_LIBS)

# Macros that the ASAP7 RAM wrappers can tile
KN_MACROS = fakeram7_64x21 fakeram7_64x25 fakeram7_64x28 fakeram7_64x256 \
  fakeram7_128x64 fakeram7_256x32 fakeram7_256x34 fakeram7_256x256 \
  fakeram7_2048x39 fakeregfile_32x46 fakeregfile_64x64 fakeregfile_128x64
KN_MACRO_LIBS = $(foreach macro,$(KN_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export ADDITIONAL_LEFS = $(foreach macro,$(KN_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(KN_MACRO_LIBS)
export GDS_ALLOW_EMPTY = fake.*

# Parent and block layouts
#
# A parent names its blocks in the flow's BLOCKS, which adds each block's
# abstract to the LEFs and libraries and its GDS to the final merge. The
# abstracts are those of the blocks' own runs, which syn/flow.mk links into
# the paths that BLOCKS reads (results/asap7/<parent>_<block>/). The typical
# and slow views of a block are its WC model, as synthesis maps against the
# slow corner, and the fast view is its BC model.
#
# A block that a parent reads routes on M2 to M5 under the platform's block
# power grid, whose pins are on M5. The parent's grid then crosses the block
# on M6 and connects to it there, and the parent's signals pass over it on M6
# and M7 (the platform's grid for a parent with BLOCKS).
#
# The parent's Yosys step (KN_BLOCKS_SYNTH) reads the blocks as black boxes
# without their libraries, because the slang front end puts the generate
# loop variables of a black-box module on its instances as parameters, which
# the cell of a library does not have.
ifneq ($(KN_BLOCKS),)
ifeq ($(KN_BLOCKS_SYNTH),1)
export SYNTH_BLACKBOXES = $(KN_BLOCKS)
else
BLOCKS = $(KN_BLOCKS)
endif
# The macro placer may mirror a block, which takes its pins off the parent's
# tracks (MPL-0005 on kn_mem_wr), so the blocks are placed by script. The
# ring of the parent's grid needs about 1.7 um outside the core.
export MACRO_PLACEMENT_TCL = $(KN_SYN_DIR)kn_parent_macros.tcl
export CORE_MARGIN = 5
endif
ifeq ($(KN_MACRO_BLOCK),1)
export PDN_TCL = $(KN_SYN_DIR)kn_block_pdn.tcl
export MAX_ROUTING_LAYER = M5
endif

# Floorplan and placement
# Hold is repaired against the estimated wires of clock tree synthesis and
# global routing, and the routed wires then took up to 4.3 ps of it at the fast
# corner (kn_mshr_list and kn_mshr_issue). The repair therefore aims 20 ps
# above zero. Sign-off still checks hold at zero.
export HOLD_SLACK_MARGIN = 20

export PLACE_DENSITY = 0.60
export MACRO_PLACE_HALO = 2 2

# The 48 way RAM macros of a data bank are placed as one array around three
# channels (syn/kn_data_bank_macros.tcl). The macro placer spread them over
# a die of 442 um at 40% utilization, and their clock latencies then differed
# by 600 ps. The core leaves 10 um around the 279.5 x 402.4 um array.
ifeq ($(KN_UNIT),kn_data_bank)
export DIE_AREA = 0 0 310 433
export CORE_AREA = 5 5 305 428
export MACRO_PLACEMENT_TCL = $(KN_SYN_DIR)kn_data_bank_macros.tcl
# The 34 tag and RRIP macros of kn_tp_array have every pin on one long edge on
# M4, and up to M5 a macro blocks every layer but M5. The macro placer packed
# them in two blocks of columns 4 um apart, each macro facing the back of the
# next, so the pins had no cells beside them and global routing did not
# converge. They are placed in stacks around channels instead
# (syn/kn_tp_array_macros.tcl). The 167.6 x 150.2 um array gets about 15 um
# of core on every side for the edge channels and the wires across it.
else ifeq ($(KN_UNIT),kn_tp_array)
export DIE_AREA = 0 0 205.2 190.08
export CORE_AREA = 4.32 4.32 200.88 185.76
export MACRO_PLACEMENT_TCL = $(KN_SYN_DIR)kn_tp_array_macros.tcl
else
# The macro placer put the RAMs of a request port against the die edges, in
# stacks whose pin edges faced the back of the next macro or the edge pins 3 to
# 4 um away. On M2 to M5 nothing crosses a macro but M5, and global routing
# found all of its overflow in those gaps. The RAMs are placed by script as
# facing pairs in the middle of the core instead (syn/kn_dist_port_macros.tcl).
ifeq ($(KN_UNIT),kn_dist_port)
export MACRO_PLACEMENT_TCL = $(KN_SYN_DIR)kn_dist_port_macros.tcl
endif
# Every other block is sized for 40% utilization unless its pins need a larger
# die. The pin placer puts a pin on every other track of M4 on the left and
# right edges and of M5 on the top and bottom, 96 nm apart, and keeps the
# corners free, which gives about 10 positions per um of die perimeter. We
# allow every pin 0.125 um of perimeter, about 80% of those positions. Where
# the utilization die (with the flow's 1 um core margin) is smaller than that,
# the block gets a square die of that perimeter with a 5 um core margin.
# syn/flow.mk passes the port bits and cell area of the synthesized netlist.
#
# Pins on M2 and M4 and on M3 and M5 gave kn_data_port a die of a third of the
# area, but two M2 pins beside clk_i at the die edge kept a spacing violation
# through 60 passes of the router, so the pins stay on M4 and M5.
KN_DIE_UTILIZATION = 40
KN_PIN_PERIMETER = 0.125
KN_DIE_FLOOR := $(if $(KN_PINS),$(shell awk -v pins=$(KN_PINS) -v area=$(KN_CELL_AREA) \
  'BEGIN { floor = int(pins * $(KN_PIN_PERIMETER) / 4 + 0.999); \
    if (floor > sqrt(area * 100 / $(KN_DIE_UTILIZATION)) + 2) print floor }'))
ifneq ($(KN_DIE_FLOOR),)
export DIE_AREA = 0 0 $(KN_DIE_FLOOR) $(KN_DIE_FLOOR)
export CORE_AREA = 5 5 $(shell expr $(KN_DIE_FLOOR) - 5) $(shell expr $(KN_DIE_FLOOR) - 5)
else
export CORE_UTILIZATION = $(KN_DIE_UTILIZATION)
endif
endif

export TMPDIR = /tmp
