# =============================================================================
# Makefile  Build and run the transform kernel testbench
# =============================================================================

ROOT  := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../../..)
HERE  := $(ROOT)/dv/transform/kernels
BUILD ?= $(ROOT)/build/xf_kernels
OBJ   := $(BUILD)/obj
RUN   := $(BUILD)/run

PYTHON    ?= python3
VERILATOR ?= verilator

RTL := \
	$(ROOT)/rtl/lint/aq_lint.vlt \
	$(ROOT)/rtl/pkg/aq_pkg.sv \
	$(ROOT)/rtl/common/aq_mul.sv \
	$(ROOT)/rtl/transform/aq_xf_delay.sv \
	$(ROOT)/rtl/transform/aq_xf_kernel_pipe.sv \
	$(ROOT)/rtl/transform/aq_xf_round.sv \
	$(ROOT)/rtl/transform/aq_xf_cmul.sv \
	$(ROOT)/rtl/transform/aq_xf_twiddle_rom.sv \
	$(ROOT)/rtl/transform/aq_xf_wino5.sv \
	$(ROOT)/rtl/transform/aq_xf_wino8.sv \
	$(ROOT)/rtl/transform/aq_xf_r5.sv \
	$(ROOT)/rtl/transform/aq_xf_p8.sv \
	$(ROOT)/rtl/transform/aq_xf_p16.sv \
	$(ROOT)/rtl/transform/aq_xf_p2.sv \
	$(ROOT)/rtl/transform/aq_xf_kernel_chk.sv

TB := \
	$(HERE)/aq_xf_kernel_harness.sv \
	$(HERE)/aq_xf_unit_harness.sv \
	$(HERE)/aq_xf_kernels_tb.sv

KERNELS := aq_xf_r5 aq_xf_p8 aq_xf_p16 aq_xf_p2

.PHONY: test lint build run check clean

test: lint build
	$(MAKE) -f $(HERE)/Makefile run check

# Each kernel alone, as the engine uses it
lint:
	@for top in $(KERNELS); do \
	  echo "lint $$top"; \
	  $(VERILATOR) --lint-only -Wall $(filter-out %_chk.sv,$(RTL)) --top-module $$top || exit 1; \
	done

build: $(OBJ)/Vaq_xf_kernels_tb

$(OBJ)/Vaq_xf_kernels_tb: $(RTL) $(TB)
	mkdir -p $(OBJ)
	$(VERILATOR) --binary --timing --assert -Wall -j 2 --build-jobs 2 \
	  --top-module aq_xf_kernels_tb -Mdir $(OBJ) $(RTL) $(TB)

run:
	rm -rf $(RUN)
	$(PYTHON) $(HERE)/kernel_vectors.py generate --dir $(RUN)
	$(OBJ)/Vaq_xf_kernels_tb +stim_dir=$(RUN)

check:
	$(PYTHON) $(HERE)/kernel_vectors.py check --dir $(RUN)

clean:
	rm -rf $(OBJ) $(RUN)
