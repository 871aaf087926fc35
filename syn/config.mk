# Juterbog-BF on ASAP7

JBF_ROOT ?= $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
JBF_BUILD ?= full
JBF_UNIT ?= jbf_top

export PLATFORM = asap7
export DESIGN_NAME = $(JBF_UNIT)
export DESIGN_NICKNAME = $(JBF_UNIT)_$(JBF_BUILD)

# Sources: the file list without the checkers
JBF_SOURCES = $(filter-out %_checker.sv,$(shell sed -e 's://.*$$::' $(JBF_ROOT)/rtl/jbf.f))
export VERILOG_FILES = $(addprefix $(JBF_ROOT)/,$(JBF_SOURCES))
export VERILOG_DEFINES = -D JBF_ASAP7
export SDC_FILE = $(JBF_ROOT)/syn/constraint.sdc

# Build parameters, set only on the units that have them
JBF_LANES_full = 8
JBF_LANES_pnr = 2
JBF_LANES ?= $(JBF_LANES_$(JBF_BUILD))
JBF_LANE_UNITS = jbf_top jbf_afe jbf_demod jbf_delay jbf_apod jbf_echo jbf_sum
JBF_BEAM_UNITS = jbf_top jbf_delay jbf_apod jbf_sum
export VERILOG_TOP_PARAMS = \
  $(if $(filter $(JBF_UNIT),$(JBF_LANE_UNITS)),Lanes $(JBF_LANES) Channels 16) \
  $(if $(filter $(JBF_UNIT),$(JBF_BEAM_UNITS)),Beams 4)

# Synthesis
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export SYNTH_HIERARCHICAL = 1
export SYNTH_MINIMUM_KEEP_SIZE = 2000

# Synthesize the top level as glue around the units, which are left as black
# boxes and replaced by their own netlists before timing. The whole design in
# one Yosys run did not finish within an hour. Flatten the glue, because the
# hierarchy pass has no size estimate for a black box.
ifeq ($(JBF_UNIT),jbf_top)
export SYNTH_BLACKBOXES = $(or $(JBF_UNITS),$(error JBF_UNITS must list the units of jbf_top))
export SYNTH_HIERARCHICAL = 0
endif
export ADDER_MAP_FILE :=

# Map with the area script. The speed script took about four times as long on
# jbf_regs (12 minutes against 3 in ABC alone), too slow for the full design.
export ABC_AREA ?= 1

# Raise the flow's array limit to let the constant tables through. They become
# ROMs of up to 16,384 bits that map to logic, and the report still fails on any
# writable array over 4,096 bits.
export SYNTH_MEMORY_MAX_BITS = 16384

# Echo ring and firing table macros
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeram7_256x32.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeram7_256x32.lib
export GDS_ALLOW_EMPTY = fake.*

# Slow corner for synthesis, both corners for timing
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Use sparser M1-M2 rail cuts. The detailed router keeps the shapes near every worker of a batch,
# and this held the jbf_echo lane to 2.7 GB at 20% of its first pass, against 4.7 GB on the platform grid.
export PDN_TCL = $(JBF_ROOT)/syn/pdn.tcl

# Floorplan and layout. Size the die for the larger of the cells and the pins.
# The cells fill the core to JBF_UTILIZATION percent. The pins go on M4 and M5
# at place_pins' default spacing of two tracks (0.096 um), and they may take
# three quarters of the slots, which leaves the placer room to put each pin
# near its logic. The layout target passes JBF_PINS and JBF_CELL_AREA from the
# synthesized netlist, and without them the cells alone size the die.
JBF_UTILIZATION = 40
JBF_PIN_PITCH = 0.096
JBF_PIN_FILL = 0.75
JBF_CORE_MARGIN = 1
ifneq ($(JBF_PINS),)
JBF_PIN_SIDE := $(shell awk 'BEGIN {printf "%d", $(JBF_PINS) * $(JBF_PIN_PITCH) / $(JBF_PIN_FILL) / 4 + 1}')
JBF_CELL_SIDE := $(shell awk 'BEGIN {printf "%d", sqrt($(JBF_CELL_AREA) * 100 / $(JBF_UTILIZATION)) + 2 * $(JBF_CORE_MARGIN) + 1}')
JBF_PIN_BOUND := $(shell [ $(JBF_PIN_SIDE) -gt $(JBF_CELL_SIDE) ] && echo 1)
endif

# Place the cells of a pin-bound die at their own utilization plus 10 points.
# At the default density the placer fills the spare core with filler cells and
# every iteration slows down (about 3 s for jbf_seq on a 260 um die).
ifeq ($(JBF_PIN_BOUND),1)
JBF_CORE_TOP := $(shell echo $$(( $(JBF_PIN_SIDE) - $(JBF_CORE_MARGIN) )))
export DIE_AREA = 0 0 $(JBF_PIN_SIDE) $(JBF_PIN_SIDE)
export CORE_AREA = $(JBF_CORE_MARGIN) $(JBF_CORE_MARGIN) $(JBF_CORE_TOP) $(JBF_CORE_TOP)
export PLACE_DENSITY := $(shell awk 'BEGIN {printf "%.2f", $(JBF_CELL_AREA) / ($(JBF_CORE_TOP) - $(JBF_CORE_MARGIN))^2 + 0.10}')
else
export CORE_UTILIZATION ?= $(JBF_UTILIZATION)
endif
export PLACE_DENSITY ?= 0.55
export MACRO_PLACE_HALO = 2 2

# Keep a child that a block places as a macro off M7. Its abstract obstructs
# every layer that it uses, and the block reaches the child's power grid from
# M7 stripes.
ifeq ($(JBF_CHILD),1)
export MAX_ROUTING_LAYER = M6
endif

# Build the clock tree without dummy loads. In jbf_echo the tree put a dummy
# inverter on the upper edge of a macro row, where detailed placement found no
# free site within its reach and stopped the flow.
export CTS_ARGS = -sink_clustering_enable -repair_clock_nets -dont_use_dummy_load
export TNS_END_PERCENT = 100

# Hierarchical blocks. A submodule laid out on its own takes the parameters of
# its instance from JBF_PARAMS. A block lists the abstracts of the children it
# places as macros in JBF_MACROS, each as a path without .lef, _WC.lib or
# _BC.lib. Synthesis keeps the children as black boxes and flattens the rest,
# because the hierarchy pass has no size estimate for a black box. Setup is
# timed on each child's WC model and hold on its BC model.
ifneq ($(JBF_PARAMS),)
export VERILOG_TOP_PARAMS = $(JBF_PARAMS)
endif

# Keep the children's Liberty models out of ADDITIONAL_LIBS, which synthesis
# reads. A model there replaces the black box of the source, and Yosys then
# stops on the instance parameters that the model lacks. A block with macros
# also takes its own power grid, checked after detailed placement, and its own
# timing repair after clock tree synthesis. The repair keeps 20 ps of setup
# slack, because its hold buffers on an input net shared with a long path left
# jbf_demod 0.7 ps short after routing.
ifneq ($(JBF_MACROS),)
export SYNTH_BLACKBOXES = $(notdir $(JBF_MACROS))
export SYNTH_HIERARCHICAL = 0
export ADDITIONAL_LEFS += $(addsuffix .lef,$(JBF_MACROS))
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS) $(addsuffix _WC.lib,$(JBF_MACROS))
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS) $(addsuffix _BC.lib,$(JBF_MACROS))
export PDN_TCL = $(JBF_ROOT)/syn/pdn_block.tcl
export POST_DETAIL_PLACE_TCL = $(JBF_ROOT)/syn/pdn_check.tcl
export SKIP_CTS_REPAIR_TIMING = 1
export POST_CTS_TCL = $(JBF_ROOT)/syn/cts_block.tcl
export SETUP_SLACK_MARGIN = 20
export MACRO_PLACE_HALO = $(JBF_BLOCK_HALO) $(JBF_BLOCK_HALO)
endif

# Halo of a block's macros. The rows stop 2 um from a macro (the platform's
# MACRO_ROWS_HALO), so two macros 5 um apart leave 1 um of rows between them,
# which no M6 stripe crosses and which the grid cannot reach. A 5 um halo
# keeps every strip of rows between macros at least 6 um wide, enough for
# an M6 stripe of each net.
JBF_BLOCK_HALO = 5

# Die of a block with macros, from syn/block_size.py. The block power grid
# puts a ring around the core, which did not fit in the 1 um margin (by 0.66
# um on jbf_apod), so these blocks keep 3 um.
JBF_RING_MARGIN = 3
ifneq ($(JBF_DIE_SIDE),)
undefine CORE_UTILIZATION
JBF_RING_TOP := $(shell echo $$(( $(JBF_DIE_SIDE) - $(JBF_RING_MARGIN) )))
export DIE_AREA = 0 0 $(JBF_DIE_SIDE) $(JBF_DIE_SIDE)
export CORE_AREA = $(JBF_RING_MARGIN) $(JBF_RING_MARGIN) $(JBF_RING_TOP) $(JBF_RING_TOP)
export PLACE_DENSITY := $(JBF_PLACE_DENSITY)
endif
