# =============================================================================
# Makefile  Lint, elaboration and tests
# =============================================================================

SHELL := bash
.SHELLFLAGS := -eu -o pipefail -c

BUILD  ?= $(or $(AQ_BUILD),build)
JOBS   ?= $(shell n=$$(nproc 2>/dev/null || echo 1); echo $$(( n < 4 ? n : 4 )))
PYTHON ?= python3

export AQ_BUILD := $(BUILD)
export TMPDIR   := /tmp

# -----------------------------------------------------------------------------
# Tops per build
# -----------------------------------------------------------------------------
# Each entry is TOP or TOP:NAME=VALUE,NAME=VALUE. TOP_MODE top takes aq_top
# through rtl/aq_nb.f and rtl/aq_wb.f. TOP_MODE units takes the top-level units
# alone through their flat-port shells in rtl/lint.
TOP_MODE := top

ifeq ($(TOP_MODE),top)
  FLIST_nb := rtl/aq_nb.f
  FLIST_wb := rtl/aq_wb.f
  TOPS_nb  := aq_top
  TOPS_wb  := aq_top
else
  FLIST_nb := rtl/lint/aq_units.f
  FLIST_wb := rtl/lint/aq_units.f
  UNITS    := aq_capture_flat aq_replica_flat aq_spectrum_store_flat aq_detect_flat \
              aq_sequencer_flat aq_host_flat
  TOPS_nb  := aq_transform_flat:N1=8,R5_DIGITS=4 $(addsuffix :WIDEBAND=0,$(UNITS))
  TOPS_wb  := aq_transform_flat:N1=32,R5_DIGITS=4 $(addsuffix :WIDEBAND=1,$(UNITS))
endif

CHECKERS_nb := dv/aq_chk.f
CHECKERS_wb := dv/aq_chk.f

# Shared wrappers alone, at the sizes the units use and at the edge cases
FLIST_common    := rtl/lint/aq_common.f
CHECKERS_common := rtl/lint/aq_common_chk.f
TOPS_common     := aq_sync:WIDTH=1 \
                   aq_sync:WIDTH=13,STAGES=3 \
                   aq_fifo:WIDTH=8,DEPTH=1 \
                   aq_fifo:WIDTH=64,DEPTH=5 \
                   aq_async_fifo:WIDTH=65,ADDR_W=1 \
                   aq_async_fifo:WIDTH=65,ADDR_W=4 \
                   aq_ram_sp:DEPTH=160,WIDTH=64 \
                   aq_ram_1r1w:DEPTH=1000,WIDTH=40

BUILDS := nb wb common

# -----------------------------------------------------------------------------
# Targets
# -----------------------------------------------------------------------------
.PHONY: all lint elab test ci clean $(addprefix lint-,$(BUILDS)) $(addprefix elab-,$(BUILDS))

all: ci

lint:
	$(PYTHON) dv/run_tests.py -j $(JOBS) --only 'lint_*'

elab:
	$(PYTHON) dv/run_tests.py -j $(JOBS) --only 'elab_*'

test:
	$(PYTHON) dv/run_tests.py -j $(JOBS) --exclude 'lint_*' --exclude 'elab_*'

ci:
	$(PYTHON) dv/run_tests.py -j $(JOBS)

# Entry TOP:A=1,B=2 becomes the arguments TOP A=1 B=2
entry_args = $(subst $(comma), ,$(subst :, ,$(1)))
comma := ,

$(addprefix lint-,$(BUILDS)): lint-%:
	@$(foreach entry,$(TOPS_$*),scripts/lint.sh $(FLIST_$*) $(CHECKERS_$*) $(call entry_args,$(entry)) &&) true

$(addprefix elab-,$(BUILDS)): elab-%:
	@$(foreach entry,$(TOPS_$*),scripts/elab.sh $(FLIST_$*) $(firstword $(call entry_args,$(entry))) \
	  $(BUILD)/elab/$*/$(subst :,_,$(subst $(comma),_,$(subst =,-,$(entry)))).log \
	  $(wordlist 2,99,$(call entry_args,$(entry))) &&) true

clean:
	rm -rf $(BUILD)

# =============================================================================
# Synthesis and mutants
# =============================================================================
# make synth runs the OpenROAD flow scripts in $FLOW_HOME up to synthesis and
# times the netlist at the slow corner. SYN_TOP, SYN_FLIST and SYN_PARAMS
# select another top, for example a unit through its flat-port shell:
#   make synth SYN_TOP=aq_transform_flat SYN_FLIST=syn/aq_syn_units.f \
#              SYN_PARAMS="N1=8 R5_DIGITS=4"
SYN_TOP    ?= aq_top
SYN_FLIST  ?= syn/aq_syn_nb.f
SYN_PARAMS ?= WIDEBAND=0
SYN_ROOT   ?= $(CURDIR)
SYN_CORES  ?= $(shell nproc 2>/dev/null || echo 1)
SYN_WORK    = $(abspath $(BUILD))/syn/$(SYN_TOP)
SYN_FLOW    = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
              DESIGN_CONFIG=$(CURDIR)/syn/config.mk WORK_HOME=$(SYN_WORK) \
              NUM_CORES=$(SYN_CORES) SYN_ROOT=$(abspath $(SYN_ROOT)) \
              SYN_TOP=$(SYN_TOP) SYN_FLIST=$(SYN_FLIST) SYN_PARAMS="$(SYN_PARAMS)"
SYN_FIGURES = 'standard cells' 'area' 'worst setup slack' 'setup TNS'

# Sizes of the builds' arrays over 4,096 bits, and uneven tilings
ASAP7_RAM_TOPS := aq_ram_sp_asap7:DEPTH=40000,WIDTH=64 \
                  aq_ram_sp_asap7:DEPTH=16000,WIDTH=32 \
                  aq_ram_sp_asap7:DEPTH=4000,WIDTH=32 \
                  aq_ram_sp_asap7:DEPTH=1000,WIDTH=32 \
                  aq_ram_sp_asap7:DEPTH=300,WIDTH=80 \
                  aq_ram_1r1w_asap7:DEPTH=1000,WIDTH=40 \
                  aq_ram_1r1w_asap7:DEPTH=4000,WIDTH=40 \
                  aq_ram_1r1w_asap7:DEPTH=7000,WIDTH=30 \
                  aq_ram_1r1w_asap7:DEPTH=320,WIDTH=64 \
                  aq_ram_1r1w_asap7:DEPTH=100,WIDTH=70

.PHONY: synth mutants ram-asap7 lint-asap7

synth:
	@test -n "$${FLOW_HOME:-}" || { echo "synth: FLOW_HOME is not set"; exit 1; }
	rm -rf $(SYN_WORK) && mkdir -p $(dir $(SYN_WORK))
	$(SYN_FLOW) synth > $(SYN_WORK).synth.log 2>&1 || \
	  { tail -30 $(SYN_WORK).synth.log; echo "synth: flow failed, see $(SYN_WORK).synth.log"; exit 1; }
	$(SYN_FLOW) run RUN_SCRIPT=$(CURDIR)/syn/report.tcl RUN_LOG_NAME_STEM=report \
	  > $(SYN_WORK).report.log 2>&1 || \
	  { tail -30 $(SYN_WORK).report.log; echo "synth: report failed, see $(SYN_WORK).report.log"; exit 1; }
	@grep -E '^(FIGURE|PATH|PAIR|reset|failing|worst hold|no timing)' $(SYN_WORK).report.log | head -120
	@for figure in $(SYN_FIGURES); do \
	  grep -q "^FIGURE: synth $(SYN_TOP) $$figure" $(SYN_WORK).report.log || \
	    { echo "synth: no $$figure figure in $(SYN_WORK).report.log"; exit 1; }; \
	done

# =============================================================================
# Layout
# =============================================================================
# make pnr runs the same flow, configuration and constraints through routing
# on one partition, selected by the variables of make synth, and then checks
# the routed layout at both corners with syn/pnr_report.tcl. A partition is a
# unit shell, possibly at reduced parameters, or a sub-module of a unit:
#   make pnr SYN_TOP=aq_spectrum_store_flat SYN_FLIST=syn/aq_syn_units.f \
#            SYN_PARAMS="WIDEBAND=1 R5_DIGITS=2"
#   make pnr SYN_TOP=aq_detect_lane SYN_FLIST=syn/aq_syn_units.f SYN_PARAMS=
# make pnr-report checks a finished run again, and PNR_WORK points it at a
# run made elsewhere.
PNR_CORES ?= 4
PNR_WORK  ?= $(abspath $(BUILD))/pnr/$(SYN_TOP)
PNR_FLOW   = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
             DESIGN_CONFIG=$(CURDIR)/syn/config.mk WORK_HOME=$(PNR_WORK) \
             NUM_CORES=$(PNR_CORES) SYN_ROOT=$(abspath $(SYN_ROOT)) \
             SYN_TOP=$(SYN_TOP) SYN_FLIST=$(SYN_FLIST) SYN_PARAMS="$(SYN_PARAMS)"

.PHONY: pnr pnr-report

pnr:
	@test -n "$${FLOW_HOME:-}" || { echo "pnr: FLOW_HOME is not set"; exit 1; }
	rm -rf $(PNR_WORK) && mkdir -p $(PNR_WORK)
	$(PNR_FLOW) finish > $(PNR_WORK)/flow.log 2>&1 || \
	  { tail -30 $(PNR_WORK)/flow.log; echo "pnr: flow failed, see $(PNR_WORK)/flow.log"; exit 1; }
	@$(MAKE) --no-print-directory pnr-report

# OpenROAD's exit status is lost in the flow's tee, so the result line decides
pnr-report:
	@test -n "$${FLOW_HOME:-}" || { echo "pnr: FLOW_HOME is not set"; exit 1; }
	$(PNR_FLOW) run RUN_SCRIPT=$(CURDIR)/syn/pnr_report.tcl RUN_LOG_NAME_STEM=pnr_report \
	  > $(PNR_WORK)/report.log 2>&1 || true
	@grep -E '^(FIGURE|FAIL|PATH|RESULT|crossing|constant|unconnected)' $(PNR_WORK)/report.log || true
	@grep -q "^RESULT: pnr $(SYN_TOP) pass$$" $(PNR_WORK)/report.log || \
	  { echo "pnr: no pass, see $(PNR_WORK)/report.log"; exit 1; }

# Tiled ASAP7 RAMs: lint, and a run against the behavioral wrappers
lint-asap7:
	@$(foreach entry,$(ASAP7_RAM_TOPS),echo "lint $(entry)" && \
	  verilator --lint-only --quiet -Wall -f syn/aq_asap7_ram.f \
	    --top-module $(firstword $(call entry_args,$(entry))) \
	    $(addprefix -G,$(wordlist 2,9,$(call entry_args,$(entry)))) && \
	  slang -Wextra -Werror -q -f syn/aq_asap7_ram.f \
	    --top $(firstword $(call entry_args,$(entry))) \
	    $(addprefix -G ,$(wordlist 2,9,$(call entry_args,$(entry)))) &&) true

ram-asap7:
	scripts/vbuild.sh tb_aq_ram_asap7 dv/common/tb_aq_ram_asap7.f $(BUILD)/sim/ram_asap7
	scripts/vseeds.sh $(BUILD)/sim/ram_asap7/Vtb_aq_ram_asap7 "1 2"

# Mutants of the units whose tests pass, drawn once into dv/mutants/mutants.tsv
mutants:
	$(PYTHON) scripts/mutants.py run

# =============================================================================
# Coverage and formal
# =============================================================================
# make coverage runs the top-level, transform and detect tests on coverage
# builds and prints line and branch figures per unit. make formal runs every
# proof under dv/formal.
.PHONY: coverage formal

coverage:
	$(PYTHON) scripts/coverage.py --build-dir $(BUILD)/coverage

formal:
	scripts/formal.sh $(BUILD)/formal
