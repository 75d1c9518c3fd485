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
SYN_FE_PERIOD   ?= $(if $(filter WIDEBAND=1 -GWIDEBAND=1,$(SYN_PARAMS) $(SYN_ENTRIES)),50000,200000)
SYN_CLK_PERIOD  ?= 1666

syn_words  = $(shell sed -e 's://.*$$::' -e 's/^[[:space:]]*-f[[:space:]]*/@/' $(1))
syn_expand = $(foreach word,$(call syn_words,$(1)),$(if $(filter @%,$(word)),$(call syn_expand,$(SYN_ROOT)/$(word:@%=%)),$(word)))
SYN_ENTRIES := $(call syn_expand,$(SYN_ROOT)/$(SYN_FLIST))

export PLATFORM           = asap7
export DESIGN_NAME        = $(SYN_TOP)
export DESIGN_NICKNAME    = $(SYN_TOP)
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

export ADDITIONAL_LEFS  = $(foreach macro,$(SYN_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS  = $(foreach macro,$(SYN_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export CORNER           = WC
export CORNERS          = WC BC
export WC_LIB_FILES     = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES     = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export GDS_ALLOW_EMPTY  = fake.*

# -----------------------------------------------------------------------------
# Floorplan
# -----------------------------------------------------------------------------
export CORE_UTILIZATION  = 40
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN       = 2
export PLACE_DENSITY     = 0.55
export MACRO_PLACE_HALO  = 2 2

# The flow reads this only when the netlist has macros, so partitions
# without macros do not change
export MACRO_PLACEMENT_TCL = $(SYN_HOME)/macro_place.tcl

# -----------------------------------------------------------------------------
# Clock tree
# -----------------------------------------------------------------------------
# The hook sets the port clock latency from the built tree and then runs the
# repair that the flow would otherwise run before it
export SKIP_CTS_REPAIR_TIMING = 1
export POST_CTS_TCL           = $(SYN_HOME)/cts_io_latency.tcl

# Hold is repaired on estimated parasitics, and the extracted ones of the
# routed layout came out up to 31 ps worse on output ports, so the repair
# aims 60 ps past zero
export HOLD_SLACK_MARGIN = 60
