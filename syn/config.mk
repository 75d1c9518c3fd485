# =============================================================================
# config.mk  OpenROAD flow configuration for ASAP7
# =============================================================================

SYN_HOME := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))

# -----------------------------------------------------------------------------
# Design selection
# -----------------------------------------------------------------------------
# SYN_FLIST is read relative to SYN_ROOT. Entries -f, +define+ and -G are
# understood, and SYN_PARAMS (NAME=VALUE ...) adds top-level parameters.
# Periods are in picoseconds: 1666 is the 600 MHz engine clock, and the
# front-end clock runs at 5 MHz, or at 20 MHz when SYN_PARAMS or the file
# list selects the wideband build.
SYN_ROOT        ?= $(abspath $(SYN_HOME)/..)
SYN_TOP         ?= aq_top
SYN_FLIST       ?= syn/aq_syn_nb.f
SYN_PARAMS      ?=
SYN_FE_PERIOD   ?= $(if $(syn_wideband),50000,200000)
SYN_CLK_PERIOD  ?= 1666
SYN_BLOCKS      ?=

syn_wideband = $(filter WIDEBAND=1 -GWIDEBAND=1,$(SYN_PARAMS) $(SYN_ENTRIES))

# Sign-off periods of the build, which syn/report.tcl and syn/pnr_report.tcl
# compare with the clocks of the run. They are set apart from SYN_CLK_PERIOD
# and SYN_FE_PERIOD, and cannot be overridden, so a run at another period
# fails its report.
override export AQ_SIGNOFF_CLK_PERIOD = 1666
override export AQ_SIGNOFF_FE_PERIOD  = $(if $(syn_wideband),50000,200000)

syn_words  = $(shell sed -e 's://.*$$::' -e 's/^[[:space:]]*-f[[:space:]]*/@/' $(1))
syn_expand = $(foreach word,$(call syn_words,$(1)),$(if $(filter @%,$(word)),$(call syn_expand,$(SYN_ROOT)/$(word:@%=%)),$(word)))
SYN_ENTRIES := $(call syn_expand,$(SYN_ROOT)/$(SYN_FLIST))

export PLATFORM           = asap7
export DESIGN_NAME        = $(SYN_TOP)
export DESIGN_NICKNAME    = $(SYN_TOP)
export BLOCKS             = $(SYN_BLOCKS)
export VERILOG_FILES      = $(addprefix $(SYN_ROOT)/,$(filter %.sv %.v,$(SYN_ENTRIES)))
export VERILOG_DEFINES    = $(patsubst +define+%,-D%,$(filter +define+%,$(SYN_ENTRIES)))
export VERILOG_TOP_PARAMS = $(subst =, ,$(patsubst -G%,%,$(filter -G%,$(SYN_ENTRIES))) $(SYN_PARAMS))
export SDC_FILE           = $(SYN_HOME)/constraints.sdc
export AQ_CLK_PERIOD      = $(SYN_CLK_PERIOD)
export AQ_FE_CLK_PERIOD   = $(SYN_FE_PERIOD)

# The constraints and the clock tree hook source syn/port_delays.tcl from here
export AQ_SYN_HOME        = $(SYN_HOME)

# -----------------------------------------------------------------------------
# Synthesis
# -----------------------------------------------------------------------------
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS         = -noabc
export ADDER_MAP_FILE    :=

# The flow would read this from the SDC text, which takes its period from
# the environment
export ABC_CLOCK_PERIOD_IN_PS = $(SYN_CLK_PERIOD)

# -----------------------------------------------------------------------------
# Corners and macros
# -----------------------------------------------------------------------------
# Arrays over 4,096 bits map to these macros through the ASAP7 RAM wrappers
SYN_MACROS = fakeram7_2048x39 fakeregfile_128x64
SYN_RAM_LIBS = $(foreach macro,$(SYN_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)

# With BLOCKS the flow appends a <block>_typ.lib for each block, which it
# never writes when CORNERS is set, and slang would blackbox that Liberty cell
# with the RTL parameters it lacks. The list is therefore fixed here, and
# syn/synth_blocks.tcl reads the block Liberty files instead.
export ADDITIONAL_LEFS  = $(foreach macro,$(SYN_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
override export ADDITIONAL_LIBS = $(SYN_RAM_LIBS)
export CORNER           = WC
export CORNERS          = WC BC
export WC_LIB_FILES     = $(WC_NLDM_LIB_FILES) $(SYN_RAM_LIBS) $(call syn_block_libs,WC)
export BC_LIB_FILES     = $(BC_NLDM_LIB_FILES) $(SYN_RAM_LIBS) $(call syn_block_libs,BC)
export GDS_ALLOW_EMPTY  = fake.*

# -----------------------------------------------------------------------------
# Hard blocks
# -----------------------------------------------------------------------------
# SYN_BLOCKS names sub-modules that are laid out alone and placed as macros
# (the flow's BLOCKS). Each block is built through syn/block.mk in the run
# <top>_<block> under the same WORK_HOME, and the top takes its abstract from
# there. A block is built with its defaults or the parameters below, which
# must be those of every one of its instances in the top.
SYN_BLOCK_PARAMS.aq_store_cmul = LEFT_MAX=16 AMOUNT_W=5
SYN_BLOCK_PARAMS.aq_xf_cmul    = TW_W=19
SYN_BLOCK_PARAMS.aq_xf_wino8   = IN_W=21 FRAC_W=5 OUT_W=30

syn_block_dir  = $(WORK_HOME)/results/$(PLATFORM)/$(DESIGN_NICKNAME)_$(1)/$(FLOW_VARIANT)
syn_block_libs = $(foreach block,$(SYN_BLOCKS),$(call syn_block_dir,$(block))/$(block)_$(1).lib)

# slang leaves each block instance unelaborated, and the hook checks its
# parameters and puts the block Liberty cell in its place
export SYNTH_BLACKBOXES       = $(SYN_BLOCKS)
export SYNTH_CANONICALIZE_TCL = $(if $(SYN_BLOCKS),$(SYN_HOME)/synth_blocks.tcl)
export AQ_BLOCK_PARAMS        = $(foreach block,$(SYN_BLOCKS),$(block) {$(SYN_BLOCK_PARAMS.$(block))})
export AQ_BLOCK_LIBS          = $(call syn_block_libs,WC)

# -----------------------------------------------------------------------------
# Floorplan
# -----------------------------------------------------------------------------
export CORE_UTILIZATION  = 40
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN       = 2
export PLACE_DENSITY     = 0.55
export MACRO_PLACE_HALO  = 2 2

# The detect lane as a hard block routes on M2 to M5 only, and its RAMs
# block M1 to M4, so only M5 crosses them. At 40 % the global router's maze
# stage found no path for a net in the narrow channels between the 56 RAM
# columns of a full-size lane (GRT-0183), so the lane gets a larger core and
# wider channels.
ifeq ($(SYN_HARD_BLOCK)-$(DESIGN_NAME),1-aq_detect_lane)
export CORE_UTILIZATION = 25
endif

# The flow reads this only when the netlist has macros, so partitions
# without macros do not change. The RAM columns need every RAM's pins on one
# vertical edge, and the hard blocks of SYN_BLOCKS, whose pins are on every
# edge, stand in their own columns at the right of the core.
export MACRO_PLACEMENT_TCL = $(SYN_HOME)/macro_place.tcl

# -----------------------------------------------------------------------------
# Power grid and routing layers of blocks
# -----------------------------------------------------------------------------
# A block keeps its wires and power grid at M5 and below, so its parent can
# route and strap M6 and M7 across it
ifeq ($(SYN_HARD_BLOCK),1)
export PDN_TCL           = $(SYN_HOME)/pdn_block.tcl
export MAX_ROUTING_LAYER = M5
else ifneq ($(SYN_BLOCKS),)
export PDN_TCL           = $(SYN_HOME)/pdn_parent.tcl
endif

# -----------------------------------------------------------------------------
# Clock tree
# -----------------------------------------------------------------------------
# The hook sets the port clock latency from the built tree and then runs the
# repair that the flow would otherwise run before it
export SKIP_CTS_REPAIR_TIMING = 1
export POST_CTS_TCL           = $(SYN_HOME)/cts_io_latency.tcl

# The capture's snapshot macros stand in back-to-back pairs 22 um apart. By
# default the tree clusters them in fours across up to 333 um, and the long
# leaf wires spread the macro clock by 377 ps at BC, which the hold repair
# then pays for on every write path into the macros. Each pair is clustered
# alone instead. CTS_ARGS replaces the flow's arguments, so its two defaults
# are repeated.
ifeq ($(DESIGN_NAME),aq_capture_flat)
export CTS_ARGS = -sink_clustering_enable -repair_clock_nets \
                  -macro_clustering_size 2 -macro_clustering_max_diameter 30
endif

# Hold is repaired on estimated parasitics, and the extracted ones of the
# routed layout came out up to 31 ps worse on output ports, so the repair
# aims 60 ps past zero
export HOLD_SLACK_MARGIN = 60
