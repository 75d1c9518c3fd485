# =============================================================================
# Makefile  Lint, elaboration and tests
# =============================================================================

SHELL := bash
.SHELLFLAGS := -eu -o pipefail -c

BUILD  ?= $(or $(AQ_BUILD),build)
JOBS   ?= $(shell nproc 2>/dev/null || echo 1)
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
                   aq_ram_sp:DEPTH=160,WIDTH=64,READ_LATENCY=2 \
                   aq_ram_sp:DEPTH=160,WIDTH=64,READ_LATENCY=3 \
                   aq_ram_1r1w:DEPTH=1000,WIDTH=40

BUILDS := nb wb common

# -----------------------------------------------------------------------------
# Targets
# -----------------------------------------------------------------------------
.PHONY: all lint elab test ci long nb-sweep-200 clean $(addprefix lint-,$(BUILDS)) $(addprefix elab-,$(BUILDS))

all: ci

lint:
	$(PYTHON) dv/run_tests.py -j $(JOBS) --only 'lint_*'

elab:
	$(PYTHON) dv/run_tests.py -j $(JOBS) --only 'elab_*'

# Long runs outside make ci, which would take it past its time on two cores
LONG_ENTRIES  := top_speed_long top_wb_t15 top_wb_sweep top_build_wb_plain
SWEEP_ENTRIES := top_sweep top_sweep.1 top_sweep.2 top_sweep.3 top_sweep.4
OUTSIDE_CI    := $(LONG_ENTRIES) $(SWEEP_ENTRIES) top_build_nb_plain

test:
	$(PYTHON) dv/run_tests.py -j $(JOBS) --exclude 'lint_*' --exclude 'elab_*' \
	  --exclude 'mutants*' $(addprefix --exclude ,$(OUTSIDE_CI))

ci:
	$(PYTHON) dv/run_tests.py -j $(JOBS) $(addprefix --exclude ,$(OUTSIDE_CI))

long:
	$(PYTHON) dv/run_tests.py -j $(JOBS) --only top_build_nb_plain \
	  $(addprefix --only ,$(LONG_ENTRIES))

# Narrowband detection sweep of 200 trials, in four parts and a combining check
nb-sweep-200:
	$(PYTHON) dv/run_tests.py -j $(JOBS) --only top_build_nb_plain \
	  $(addprefix --only ,$(SWEEP_ENTRIES))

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
# Wideband detection sweep of 200 trials
# =============================================================================
# Too long for make ci. The first 40 trials are those of the test wb_sweep.
# Each part is one simulation of 8 or 12 trials, and make -j sets how many run
# at once. A failing part does not stop the others, because its failures are
# saved with its trials and fail the combining run, as does a missing part.
# The parts run on the wideband model without coverage.
WB_SWEEP_PARTS := 20
WB_SWEEP_DIR    = $(BUILD)/top/wb_sweep_long
WB_SWEEP_STEPS := $(addprefix wb-sweep-200.,$(shell seq $(WB_SWEEP_PARTS)))

.PHONY: wb-sweep-200 $(WB_SWEEP_STEPS)

wb-sweep-200: $(WB_SWEEP_STEPS)
	$(PYTHON) dv/top/run_top_tests.py wb_sweep_long --combine $(WB_SWEEP_PARTS) \
	  --build-dir $(WB_SWEEP_DIR) --jobs 1

$(WB_SWEEP_STEPS): wb-sweep-200.%:
	@mkdir -p $(BUILD)/top
	@echo "wb_sweep_long part $*/$(WB_SWEEP_PARTS)"
	@TIMEFORMAT="CPU %U s user, %S s system, %R s elapsed"; \
	  { time $(PYTHON) dv/top/run_top_tests.py wb_sweep_long --part $*/$(WB_SWEEP_PARTS) \
	      --build-dir $(WB_SWEEP_DIR).$* --no-coverage --jobs 1; } > $(WB_SWEEP_DIR).$*.log 2>&1 || true
	@tail -3 $(WB_SWEEP_DIR).$*.log

# =============================================================================
# Synthesis and mutants
# =============================================================================
# make synth runs the OpenROAD flow scripts in $FLOW_HOME up to synthesis and
# times the netlist at the slow corner. It passes only if syn/report.tcl finds
# the build's clock periods, and slack is reported, not checked. SYN_BUILD
# selects the narrowband (nb) or wideband (wb) aq_top, with its file list,
# WIDEBAND value and fe_clk period (5 MHz or 20 MHz). SYN_TOP, SYN_FLIST and
# SYN_PARAMS select another top, for example a unit through its flat-port
# shell:
#   make synth SYN_TOP=aq_transform_flat SYN_FLIST=syn/aq_syn_units.f \
#              SYN_PARAMS="N1=8 R5_DIGITS=4"
SYN_BUILD         ?= nb
SYN_PARAMS_nb     := WIDEBAND=0
SYN_PARAMS_wb     := WIDEBAND=1
SYN_FE_PERIOD_nb  := 200000
SYN_FE_PERIOD_wb  := 50000

SYN_TOP       ?= aq_top
SYN_FLIST     ?= syn/aq_syn_$(SYN_BUILD).f
SYN_PARAMS    ?= $(SYN_PARAMS_$(SYN_BUILD))
SYN_FE_PERIOD ?= $(if $(filter WIDEBAND=1,$(SYN_PARAMS)),$(SYN_FE_PERIOD_wb),$(SYN_FE_PERIOD_nb))
SYN_ROOT      ?= $(CURDIR)
SYN_CORES     ?= $(shell nproc 2>/dev/null || echo 1)
SYN_WORK       = $(abspath $(BUILD))/syn/$(SYN_TOP)_$(SYN_BUILD)
SYN_FLOW       = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
                 DESIGN_CONFIG=$(CURDIR)/syn/config.mk WORK_HOME=$(SYN_WORK) \
                 NUM_CORES=$(SYN_CORES) SYN_ROOT=$(abspath $(SYN_ROOT)) \
                 SYN_TOP=$(SYN_TOP) SYN_FLIST=$(SYN_FLIST) SYN_PARAMS="$(SYN_PARAMS)" \
                 SYN_FE_PERIOD=$(SYN_FE_PERIOD)
SYN_FIGURES = 'standard cells' 'area' 'worst setup slack' 'setup TNS'

# Sizes of the builds' arrays over 4,096 bits, uneven tilings, and the read
# latencies of the single-port wrapper
ASAP7_RAM_TOPS := aq_ram_sp_asap7:DEPTH=40000,WIDTH=64 \
                  aq_ram_sp_asap7:DEPTH=40000,WIDTH=64,READ_LATENCY=3 \
                  aq_ram_sp_asap7:DEPTH=9000,WIDTH=40,READ_LATENCY=2 \
                  aq_ram_sp_asap7:DEPTH=9000,WIDTH=40,READ_LATENCY=3 \
                  aq_ram_sp_asap7:DEPTH=300,WIDTH=80,READ_LATENCY=3 \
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
	  grep -q '^RESULT: synth $(SYN_TOP) fail' $(SYN_WORK).report.log || \
	  { tail -30 $(SYN_WORK).report.log; echo "synth: report failed, see $(SYN_WORK).report.log"; exit 1; }
	@grep -E '^(FIGURE|PATH|PAIR|reset|failing|worst hold|no timing)' $(SYN_WORK).report.log | head -120
	@grep -E '^(FAIL|RESULT)' $(SYN_WORK).report.log || true
	@for figure in $(SYN_FIGURES); do \
	  grep -q "^FIGURE: synth $(SYN_TOP) $$figure" $(SYN_WORK).report.log || \
	    { echo "synth: no $$figure figure in $(SYN_WORK).report.log"; exit 1; }; \
	done
	@grep -q "^RESULT: synth $(SYN_TOP) pass$$" $(SYN_WORK).report.log || \
	  { echo "synth: no pass, see $(SYN_WORK).report.log"; exit 1; }

# -----------------------------------------------------------------------------
# Gate level
# -----------------------------------------------------------------------------
# Both run on the netlist that make synth leaves for GATE_BUILD, narrowband
# (nb, the default) or wideband (wb), with the macro models in syn/models.
# gate-reset starts the netlist from X in Icarus Verilog, with the ASAP7 cell
# models of the flow, and checks that every output and the control registers
# of GATE_REGISTERS are known after reset. gate-top runs top-level tests of
# the same build in Verilator on the netlist, which Yosys first rewrites from
# the cells' Liberty functions into one flat module.
#   make synth SYN_BUILD=wb && make gate-reset gate-top GATE_BUILD=wb
# GATE_BUILD_JOBS sets Verilator's threads and compiler processes, and
# GATE_WALL_LIMIT the wall-clock limit of each simulation in seconds.
GATE_BUILD        ?= nb
GATE_TESTS_nb     := registers basic
GATE_TESTS_wb     := wb_registers wb_basic
GATE_REGISTERS_nb := dv/gate/reset_registers.txt
GATE_REGISTERS_wb := dv/gate/reset_registers.txt
GATE_DIR_nb       := $(BUILD)/gate
GATE_DIR_wb       := $(BUILD)/gate_wb

GATE_NETLIST    ?= $(abspath $(BUILD))/syn/aq_top_$(GATE_BUILD)/results/asap7/aq_top/base/1_2_yosys.v
GATE_TESTS      ?= $(GATE_TESTS_$(GATE_BUILD))
GATE_REGISTERS  ?= $(GATE_REGISTERS_$(GATE_BUILD))
GATE_DIR        ?= $(GATE_DIR_$(GATE_BUILD))
GATE_BUILD_JOBS ?= 2
GATE_WALL_LIMIT ?= 14400

.PHONY: gate-reset gate-top gate-build-check

gate-build-check:
	@case "$(GATE_BUILD)" in nb|wb) ;; \
	  *) echo "gate: GATE_BUILD must be nb or wb, not '$(GATE_BUILD)'"; exit 1;; esac

gate-reset: gate-build-check
	$(PYTHON) scripts/gate_reset.py $(GATE_NETLIST) $(GATE_DIR)/reset \
	  --registers $(GATE_REGISTERS)

gate-top: gate-build-check
	$(PYTHON) dv/top/run_top_tests.py $(GATE_TESTS) --gate $(GATE_NETLIST) \
	  --gate-build $(GATE_BUILD) --build-dir $(GATE_DIR)/top --jobs 1 \
	  --build-jobs $(GATE_BUILD_JOBS) --wall-limit $(GATE_WALL_LIMIT)

# =============================================================================
# Layout
# =============================================================================
# make pnr lays out every partition of PNR_PARTITIONS, which together hold
# all the logic of every unit (Anticosti-ACQ implementation and sign-off,
# section 4.2), one after another, each in build/pnr/<partition> with its log
# in build/pnr/<partition>.log. A failing partition does not stop the others,
# and make pnr fails unless every partition passes. PNR_PARTS runs some of
# them, and make -j runs several at once, where memory allows. The store and
# detect tops each took 13 GB to 17 GB before their routing was stopped.
#   make pnr
#   make pnr PNR_PARTS="sequencer host"
# A partition is a unit shell, possibly with some of its sub-modules laid out
# first as hard blocks (PNR_BLOCKS), or a sub-module alone. Each runs the same
# flow, configuration and constraints through routing, and is then checked at
# both corners with syn/pnr_report.tcl.
PNR_PARTITIONS := sequencer host capture replica transform store detect p16 p2

PNR_TOP.sequencer    := aq_sequencer_flat
PNR_PARAMS.sequencer := WIDEBAND=0
PNR_TOP.host         := aq_host_flat
PNR_PARAMS.host      := WIDEBAND=0
PNR_TOP.capture      := aq_capture_flat
PNR_PARAMS.capture   := WIDEBAND=0
PNR_TOP.replica      := aq_replica_flat
PNR_PARAMS.replica   := WIDEBAND=0
PNR_TOP.transform    := aq_transform_flat
PNR_PARAMS.transform := N1=8 R5_DIGITS=4
PNR_BLOCKS.transform := aq_xf_cmul aq_xf_p8 aq_xf_wino5
PNR_TOP.store        := aq_spectrum_store_flat
PNR_PARAMS.store     := WIDEBAND=1 R5_DIGITS=2
PNR_BLOCKS.store     := aq_store_cmul
PNR_TOP.detect       := aq_detect_flat
PNR_PARAMS.detect    := WIDEBAND=0 R5_DIGITS=3
PNR_BLOCKS.detect    := aq_detect_lane aq_detect_topk
PNR_BLOCK_PARAMS.detect := aq_detect_lane:BEATS=200,SLOTS=7,ACC_W=30,AMOUNT_W=6 \
                           aq_detect_topk:DEPTH=10,VALUE_W=30,INDEX_W=8
PNR_TOP.p16          := aq_xf_p16
PNR_PARAMS.p16       :=
PNR_BLOCKS.p16       := aq_xf_wino8
PNR_TOP.p2           := aq_xf_p2
PNR_PARAMS.p2        :=

PNR_PARTS ?= $(PNR_PARTITIONS)
PNR_ROOT   = $(abspath $(BUILD))/pnr

# One partition alone is still laid out by giving its top, as make synth
# takes it, and PNR_WORK then defaults to build/pnr/<top>:
#   make pnr SYN_TOP=aq_spectrum_store_flat SYN_FLIST=syn/aq_syn_units.f \
#            SYN_PARAMS="WIDEBAND=0" PNR_BLOCKS=aq_store_cmul
#   make pnr SYN_TOP=aq_detect_lane SYN_FLIST=syn/aq_syn_units.f SYN_PARAMS=
# PNR_BLOCKS lays out the named sub-modules first, each alone, and places
# them in the partition as hard macros. Every block then needs its own pass.
# make pnr-report checks finished runs again, every partition of PNR_PARTS,
# or the one run that SYN_TOP names (PNR_WORK points it at a run made
# elsewhere).
PNR_CORES  ?= 4
PNR_BLOCKS ?=
PNR_WORK   ?= $(abspath $(BUILD))/pnr/$(SYN_TOP)
PNR_FLOW    = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
              DESIGN_CONFIG=$(CURDIR)/syn/config.mk WORK_HOME=$(PNR_WORK) \
              NUM_CORES=$(PNR_CORES) SYN_ROOT=$(abspath $(SYN_ROOT)) \
              SYN_TOP=$(SYN_TOP) SYN_FLIST=$(SYN_FLIST) SYN_PARAMS="$(SYN_PARAMS)" \
              SYN_BLOCKS="$(PNR_BLOCKS)"

# A block's run as the flow makes it, through syn/block.mk
pnr_block_results = $(PNR_WORK)/results/asap7/$(SYN_TOP)_$(1)/base
pnr_block_flow = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
                 DESIGN_CONFIG=$(CURDIR)/syn/block.mk WORK_HOME=$(PNR_WORK) \
                 NUM_CORES=$(PNR_CORES) SYN_ROOT=$(abspath $(SYN_ROOT)) \
                 SYN_TOP=$(SYN_TOP) SYN_FLIST=$(SYN_FLIST) \
                 DESIGN_NAME=$(1) DESIGN_NICKNAME=$(SYN_TOP)_$(1)

.PHONY: pnr pnr-report pnr-one pnr-report-one pnr-parts pnr-check-parts

ifeq ($(origin SYN_TOP),command line)
pnr: pnr-one
pnr-report: pnr-report-one
else
pnr: pnr-parts
pnr-report: pnr-report-parts
endif

pnr-check-parts:
	@test -n "$${FLOW_HOME:-}" || { echo "pnr: FLOW_HOME is not set"; exit 1; }
	@test -n "$(strip $(PNR_PARTS))" || { echo "pnr: PNR_PARTS is empty"; exit 1; }
	@for part in $(PNR_PARTS); do \
	  case " $(PNR_PARTITIONS) " in *" $$part "*) ;; \
	    *) echo "pnr: no partition $$part, the partitions are $(PNR_PARTITIONS)"; exit 1;; esac; \
	done

# Each partition's run writes its exit status, and the summary reads them.
# A block whose instances differ from its defaults and from syn/config.mk
# gets its parameters from PNR_BLOCK_PARAMS.<partition>, as
# block:NAME=VALUE,NAME=VALUE.
pnr_block_param_args = $(foreach entry,$(PNR_BLOCK_PARAMS.$(1)), \
                         "SYN_BLOCK_PARAMS.$(firstword $(subst :, ,$(entry)))=$(subst $(comma), ,$(word 2,$(subst :, ,$(entry))))")
pnr_part_args = SYN_TOP=$(PNR_TOP.$(1)) SYN_FLIST=syn/aq_syn_units.f \
                SYN_PARAMS="$(PNR_PARAMS.$(1))" PNR_BLOCKS="$(PNR_BLOCKS.$(1))" \
                PNR_WORK=$(PNR_ROOT)/$(1) $(call pnr_block_param_args,$(1))

pnr_summary = status=0; passed=0; \
	for part in $(PNR_PARTS); do \
	  if [ "$$(cat $(PNR_ROOT)/$$part.$(1) 2>/dev/null)" = 0 ]; then \
	    echo "pnr: partition $$part pass"; passed=$$((passed + 1)); \
	  else \
	    echo "pnr: partition $$part fail, see $(PNR_ROOT)/$$part.$(2)"; status=1; \
	  fi; \
	done; \
	echo "RESULT: pnr $$passed of $(words $(PNR_PARTS)) partitions pass"; \
	exit $$status

pnr-parts: pnr-check-parts
	@mkdir -p $(PNR_ROOT)
	@rm -f $(foreach part,$(PNR_PARTS),$(PNR_ROOT)/$(part).status)
	@$(MAKE) --no-print-directory -k $(addprefix pnr-part-,$(PNR_PARTS)) || true
	@$(call pnr_summary,status,log)

pnr-report-parts: pnr-check-parts
	@mkdir -p $(PNR_ROOT)
	@rm -f $(foreach part,$(PNR_PARTS),$(PNR_ROOT)/$(part).report_status)
	@$(MAKE) --no-print-directory -k $(addprefix pnr-report-part-,$(PNR_PARTS)) || true
	@$(call pnr_summary,report_status,report.log)

pnr-part-%:
	@mkdir -p $(PNR_ROOT)
	@echo "pnr: partition $* started $$(date -u '+%F %T') UTC"
	@status=0; $(MAKE) --no-print-directory pnr-one $(call pnr_part_args,$*) \
	  > $(PNR_ROOT)/$*.log 2>&1 || status=$$?; \
	echo $$status > $(PNR_ROOT)/$*.status; \
	echo "pnr: partition $* ended $$(date -u '+%F %T') UTC with status $$status"; \
	grep -E '^(RESULT|FAIL|pnr:)' $(PNR_ROOT)/$*.log || tail -5 $(PNR_ROOT)/$*.log

pnr-report-part-%:
	@mkdir -p $(PNR_ROOT)
	@status=0; $(MAKE) --no-print-directory pnr-report-one $(call pnr_part_args,$*) \
	  > $(PNR_ROOT)/$*.report.log 2>&1 || status=$$?; \
	echo $$status > $(PNR_ROOT)/$*.report_status; \
	grep -E '^(RESULT|FAIL|pnr:)' $(PNR_ROOT)/$*.report.log || tail -5 $(PNR_ROOT)/$*.report.log

# The blocks are built ahead of the top, because the top's synthesis reads
# their Liberty files in syn/synth_blocks.tcl, which the flow does not know
# to wait for. The flow's rule for a block also names a <block>_typ.lib,
# which it writes only without CORNERS, and make would run the whole block
# again for as long as that file is missing. The WC model is copied there,
# and nothing reads it.
pnr-one:
	@test -n "$${FLOW_HOME:-}" || { echo "pnr: FLOW_HOME is not set"; exit 1; }
	rm -rf $(PNR_WORK) && mkdir -p $(PNR_WORK)
ifneq ($(PNR_BLOCKS),)
	$(PNR_FLOW) build_macros > $(PNR_WORK)/blocks.log 2>&1 || \
	  { tail -30 $(PNR_WORK)/blocks.log; echo "pnr: block flow failed, see $(PNR_WORK)/blocks.log"; exit 1; }
	$(foreach block,$(PNR_BLOCKS),cp $(call pnr_block_results,$(block))/$(block)_WC.lib \
	  $(call pnr_block_results,$(block))/$(block)_typ.lib;)
endif
	$(PNR_FLOW) finish > $(PNR_WORK)/flow.log 2>&1 || \
	  { tail -30 $(PNR_WORK)/flow.log; echo "pnr: flow failed, see $(PNR_WORK)/flow.log"; exit 1; }
	@$(MAKE) --no-print-directory pnr-report-one

# OpenROAD's exit status is lost in the flow's tee, so the result line decides
pnr-report-one:
	@test -n "$${FLOW_HOME:-}" || { echo "pnr: FLOW_HOME is not set"; exit 1; }
	@status=0; \
	for block in $(PNR_BLOCKS); do \
	  $(call pnr_block_flow,$$block) run RUN_SCRIPT=$(CURDIR)/syn/pnr_report.tcl \
	    RUN_LOG_NAME_STEM=pnr_report > $(PNR_WORK)/report_$$block.log 2>&1 || true; \
	  grep -E '^(FIGURE|FAIL|PATH|RESULT|crossing|constant|unconnected)' \
	    $(PNR_WORK)/report_$$block.log || true; \
	  grep -q "^RESULT: pnr $$block pass$$" $(PNR_WORK)/report_$$block.log || \
	    { echo "pnr: no pass for block $$block, see $(PNR_WORK)/report_$$block.log"; status=1; }; \
	done; \
	$(PNR_FLOW) run RUN_SCRIPT=$(CURDIR)/syn/pnr_report.tcl RUN_LOG_NAME_STEM=pnr_report \
	  > $(PNR_WORK)/report.log 2>&1 || true; \
	grep -E '^(FIGURE|FAIL|PATH|RESULT|crossing|constant|unconnected)' $(PNR_WORK)/report.log || true; \
	grep -q "^RESULT: pnr $(SYN_TOP) pass$$" $(PNR_WORK)/report.log || \
	  { echo "pnr: no pass, see $(PNR_WORK)/report.log"; status=1; }; \
	exit $$status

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

# The mutant entries of make ci: the rows of dv/mutants/mutants.tsv in four
# parts, and their verdict
mutants:
	$(PYTHON) dv/run_tests.py -j $(JOBS) --only 'mutants*'

# =============================================================================
# Coverage and formal
# =============================================================================
# Every top-level, transform and detect simulation of make test runs on a
# build with coverage on. make coverage merges the data those runs left and
# fails when it is missing. make formal runs the proof folders of dv/formal
# that have a run_formal.sh (sequencer and transform). The store proof and the
# two proofs in dv/mutants run only as their own entries of make ci.
.PHONY: coverage formal

coverage:
	$(PYTHON) scripts/coverage.py

formal:
	scripts/formal.sh $(BUILD)/formal
