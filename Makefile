# -----------------------------------------------------------------------------
# Makefile : Ivrea-L2 build, lint, test and sign-off targets
# -----------------------------------------------------------------------------

SHELL        := /bin/bash
.SHELLFLAGS  := -eu -o pipefail -c
BUILD_DIR    ?= build
TOP          := iv_l2
RTL_LIST     := rtl/iv_l2.f
SVA_LIST     := rtl/sva/sva.f

include tools/tools.mk
include tools/synth.mk

# -----------------------------------------------------------------------------
# Builds
# -----------------------------------------------------------------------------
BUILDS             := default performance layout small
PARAMS_default     := -GNUM_PORTS=16 -GNUM_BANKS=8 -GNUM_WAYS=16 -GNUM_MSHRS=16 -GNUM_SETS=256
PARAMS_performance := -GNUM_PORTS=16 -GNUM_BANKS=8 -GNUM_WAYS=16 -GNUM_MSHRS=16 -GNUM_SETS=32
PARAMS_layout      := -GNUM_PORTS=4  -GNUM_BANKS=2 -GNUM_WAYS=16 -GNUM_MSHRS=16 -GNUM_SETS=32
PARAMS_small       := -GNUM_PORTS=4  -GNUM_BANKS=2 -GNUM_WAYS=8  -GNUM_MSHRS=4  -GNUM_SETS=16

.PHONY: all lint test test-unit test-unit-cocotb test-top elab model formal coverage mutants ci clean
all: lint elab test

# -----------------------------------------------------------------------------
# Lint: Verilator -Wall and slang on every shipped build
# -----------------------------------------------------------------------------
VERILATOR_LINT := verilator --lint-only -Wall --timing rtl/lint/waivers.vlt
SLANG_LINT     := slang --error-limit=50

lint: $(addprefix lint-,$(BUILDS))

lint-%:
	@mkdir -p $(BUILD_DIR)/lint
	$(VERILATOR_LINT) -f $(RTL_LIST) -f $(SVA_LIST) --top-module $(TOP) $(PARAMS_$*) \
	  > $(BUILD_DIR)/lint/verilator-$*.log 2>&1 \
	  || { cat $(BUILD_DIR)/lint/verilator-$*.log; echo "FAIL lint-verilator-$*"; exit 1; }
	@echo "PASS lint-verilator-$*"
	$(SLANG_LINT) -f $(RTL_LIST) -f $(SVA_LIST) --top $(TOP) $(PARAMS_$*) \
	  > $(BUILD_DIR)/lint/slang-$*.log 2>&1 \
	  || { cat $(BUILD_DIR)/lint/slang-$*.log; echo "FAIL lint-slang-$*"; exit 1; }
	@if grep -q "warning:" $(BUILD_DIR)/lint/slang-$*.log; then \
	  cat $(BUILD_DIR)/lint/slang-$*.log; echo "FAIL lint-slang-$*"; exit 1; fi
	@echo "PASS lint-slang-$*"

# -----------------------------------------------------------------------------
# Elaboration check: no latch, loop, undriven or multiply driven net
# -----------------------------------------------------------------------------
elab: $(addprefix elab-,default small)

elab-%:
	@mkdir -p $(BUILD_DIR)/elab
	$(ELAB_CHECK) --top $(TOP) $(PARAMS_$*) -f $(RTL_LIST) \
	  > $(BUILD_DIR)/elab/elab-$*.log 2>&1 \
	  || { tail -40 $(BUILD_DIR)/elab/elab-$*.log; echo "FAIL elab-$*"; exit 1; }
	@echo "PASS elab-$*"

# -----------------------------------------------------------------------------
# Tests: unit benches and the top-level cocotb suite
# -----------------------------------------------------------------------------
test: test-unit test-top

# SystemVerilog unit benches, then the cocotb unit benches; both always run
test-unit:
	@mkdir -p $(BUILD_DIR)/unit $(BUILD_DIR)/unit-cocotb
	status=0; \
	python3 tools/run_unit.py --build-dir $(BUILD_DIR)/unit || status=1; \
	python3 dv/unit/run_cocotb.py --build-dir $(BUILD_DIR)/unit-cocotb --jobs 2 || status=1; \
	exit $$status

test-unit-cocotb:
	@mkdir -p $(BUILD_DIR)/unit-cocotb
	python3 dv/unit/run_cocotb.py --build-dir $(BUILD_DIR)/unit-cocotb --jobs 2

test-top:
	@mkdir -p $(BUILD_DIR)/top
	python3 dv/run_top.py --build-dir $(BUILD_DIR)/top

# -----------------------------------------------------------------------------
# Deliberate faults: each drawn fault against its own test
# -----------------------------------------------------------------------------
mutants:
	@mkdir -p $(BUILD_DIR)/mutants
	python3 dv/mutants/run.py --build-dir $(BUILD_DIR)/mutants --jobs 4

# -----------------------------------------------------------------------------
# Coverage (outside CI in this release) and the crossbar's formal proofs
# -----------------------------------------------------------------------------
coverage:
	@mkdir -p $(BUILD_DIR)/coverage
	python3 dv/coverage_top.py --build-dir $(BUILD_DIR)/coverage --list main

formal:
	@mkdir -p $(BUILD_DIR)/formal
	sby -f formal/xbar/xbar_order.sby --prefix $(BUILD_DIR)/formal/xbar \
	  integrity hol order_bmc hol_bmc age_bmc > $(BUILD_DIR)/formal/xbar.log 2>&1 \
	  || { tail -20 $(BUILD_DIR)/formal/xbar.log; echo "FAIL formal-xbar"; exit 1; }
	@echo "PASS formal-xbar"

# -----------------------------------------------------------------------------
# Protocol and pipeline models (outside CI)
# -----------------------------------------------------------------------------
model:
	BUILD_DIR=$(BUILD_DIR)/model bash model/run.sh

clean:
	rm -rf $(BUILD_DIR)

# -----------------------------------------------------------------------------
# CI: every check, then one summary line
# -----------------------------------------------------------------------------
ci:
	@mkdir -p $(BUILD_DIR)
	@rm -f $(BUILD_DIR)/ci.log
	-$(MAKE) --no-print-directory -k -j4 lint elab test-unit formal 2>&1 | tee $(BUILD_DIR)/ci.log
	-$(MAKE) --no-print-directory -k test-top 2>&1 | tee -a $(BUILD_DIR)/ci.log
	-$(MAKE) --no-print-directory -k mutants 2>&1 | tee -a $(BUILD_DIR)/ci.log
	@python3 dv/ci_summary.py $(BUILD_DIR)/ci.log
