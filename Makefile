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
# Builds: every build's parameters come from the build table
# -----------------------------------------------------------------------------
BUILD_TABLE  := builds.txt
ifeq ($(wildcard $(BUILD_TABLE)),)
$(error build table $(BUILD_TABLE) is missing)
endif

# rows without comments; the first is the header of parameter names
build_rows    = awk '!/^[[:space:]]*(\#|$$)/' $(BUILD_TABLE)
ALL_BUILDS   := $(shell $(build_rows) | awk 'NR > 1 {print $$1}')
BUILDS       := $(shell $(build_rows) | awk 'NR > 1 && $$NF == "yes" {print $$1}')
build_params  = $(shell $(build_rows) | awk -v build=$(1) \
                  'NR == 1 {for (i = 2; i < NF; i++) name[i] = $$i} \
                   NR > 1 && $$1 == build {for (i = 2; i < NF; i++) printf "-G%s=%s ", name[i], $$i}')
$(foreach build,$(ALL_BUILDS),$(eval PARAMS_$(build) := $(call build_params,$(build))))

ifeq ($(strip $(PARAMS_default)),)
$(error build table $(BUILD_TABLE) has no default build)
endif

.PHONY: all lint test test-full test-unit test-unit-full test-unit-cocotb test-model test-top test-top-full \
        elab model formal coverage mutants ci clean
all: lint elab test

# -----------------------------------------------------------------------------
# Lint: Verilator -Wall and slang on every shipped build
# -----------------------------------------------------------------------------
VERILATOR_LINT := verilator --lint-only -Wall --timing rtl/lint/waivers.vlt
SLANG_LINT     := slang --error-limit=50

lint: $(addprefix lint-,$(BUILDS)) lint-pin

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
# Pin table alone, for its own lint and proofs (default and small sizes)
# -----------------------------------------------------------------------------
PIN_LIST   := rtl/iv_pkg.sv -f rtl/pin/pin.f rtl/if/iv_pin_if.sv rtl/common/iv_ram_1p.sv rtl/common/iv_ram_1r1w.sv \
              rtl/sva/iv_chk_reset.sv rtl/sva/iv_ram_chk.sv rtl/sva/iv_ram_bind.sv rtl/sva/iv_pin_chk.sv rtl/sva/iv_pin_bind.sv \
              formal/pin/iv_pin_flat.sv
PIN_SIZES  := default small
PIN_default :=
PIN_small   := -GNUM_PORTS=4 -GNUM_WAYS=8

.PHONY: lint-pin formal-pin
lint-pin:
	@mkdir -p $(BUILD_DIR)/lint
	@for size in $(PIN_SIZES); do \
	  if [ "$$size" = small ]; then params="$(PIN_small)"; else params="$(PIN_default)"; fi; \
	  $(VERILATOR_LINT) $(PIN_LIST) --top-module iv_pin_flat $$params \
	    > $(BUILD_DIR)/lint/verilator-pin-$$size.log 2>&1 \
	    || { cat $(BUILD_DIR)/lint/verilator-pin-$$size.log; echo "FAIL lint-verilator-pin-$$size"; exit 1; }; \
	  echo "PASS lint-verilator-pin-$$size"; \
	  $(SLANG_LINT) $(PIN_LIST) --top iv_pin_flat $$params \
	    > $(BUILD_DIR)/lint/slang-pin-$$size.log 2>&1 \
	    || { cat $(BUILD_DIR)/lint/slang-pin-$$size.log; echo "FAIL lint-slang-pin-$$size"; exit 1; }; \
	  if grep -q "warning:" $(BUILD_DIR)/lint/slang-pin-$$size.log; then \
	    cat $(BUILD_DIR)/lint/slang-pin-$$size.log; echo "FAIL lint-slang-pin-$$size"; exit 1; fi; \
	  echo "PASS lint-slang-pin-$$size"; \
	done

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
# test runs the CI lists (every test once, on its cheapest build), test-full
# runs every list
TEST_JOBS ?= $(shell nproc)

test: test-unit test-model test-top
test-full: test-unit-full test-model test-top-full

# reference model self-tests, including the checkers' rejection of wrong runs
test-model:
	@mkdir -p $(BUILD_DIR)
	cd dv && python3 -m pytest -q -p no:cacheprovider model > $(abspath $(BUILD_DIR))/model-tests.log 2>&1 \
	  || { cat $(abspath $(BUILD_DIR))/model-tests.log; echo "FAIL model-tests"; exit 1; }
	@echo "PASS model-tests"

# SystemVerilog unit benches, then the cocotb unit benches; both always run
test-unit test-unit-full: test-unit%:
	@mkdir -p $(BUILD_DIR)/unit $(BUILD_DIR)/unit-cocotb
	status=0; \
	python3 tools/run_unit.py --build-dir $(BUILD_DIR)/unit || status=1; \
	python3 dv/unit/run_cocotb.py --build-dir $(BUILD_DIR)/unit-cocotb --jobs 2 \
	  --list $(if $*,full,ci) || status=1; \
	exit $$status

test-unit-cocotb:
	@mkdir -p $(BUILD_DIR)/unit-cocotb
	python3 dv/unit/run_cocotb.py --build-dir $(BUILD_DIR)/unit-cocotb --jobs 2

test-top:
	@mkdir -p $(BUILD_DIR)/top
	python3 dv/run_top.py --build-dir $(BUILD_DIR)/top --list ci --jobs $(TEST_JOBS)

test-top-full:
	@mkdir -p $(BUILD_DIR)/top-full
	python3 dv/run_top.py --build-dir $(BUILD_DIR)/top-full --list full --jobs $(TEST_JOBS)

# -----------------------------------------------------------------------------
# Deliberate faults: each drawn fault against its own test (not in CI)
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

# Pin table count proofs, outside CI; a task that times out fails
formal-pin:
	@mkdir -p $(BUILD_DIR)/formal
	sby -f formal/pin/pin_counts.sby --prefix $(BUILD_DIR)/formal/pin \
	  counts reach > $(BUILD_DIR)/formal/pin.log 2>&1 \
	  || { grep -E "DONE|summary" $(BUILD_DIR)/formal/pin.log | tail -20; echo "FAIL formal-pin"; exit 1; }
	@grep -E "DONE" $(BUILD_DIR)/formal/pin.log
	@echo "PASS formal-pin"

# Overflow allocation order proofs, outside CI; a task that times out fails
.PHONY: formal-alloc
formal-alloc:
	@mkdir -p $(BUILD_DIR)/formal
	sby -f formal/order/alloc_order.sby --prefix $(BUILD_DIR)/formal/order \
	  turns reach > $(BUILD_DIR)/formal/order.log 2>&1 \
	  || { grep -E "DONE|summary" $(BUILD_DIR)/formal/order.log | tail -20; echo "FAIL formal-alloc"; exit 1; }
	@grep -E "DONE" $(BUILD_DIR)/formal/order.log
	@echo "PASS formal-alloc"
# Refactor proofs, outside CI: each module that took the shared SECDED beat
# encoder at REFACTOR_HEAD against its text at REFACTOR_BASE, the revision
# before. Only a full proof passes; a failed, unknown or timed-out partition
# fails.
REFACTOR_BASE   ?= 1535dbe108d10c9aa790e735ba74a37c1104b25a
REFACTOR_HEAD   ?= 3ae6d0fc8880aefc185d4fd5b3f079a0ff100fad
REFACTOR_DIR    := $(BUILD_DIR)/refactor
REFACTOR_PROOFS := $(basename $(notdir $(wildcard formal/refactor/*.eqy)))

.PHONY: formal-refactor
formal-refactor:
	@test -n "$(REFACTOR_PROOFS)" || { echo "FAIL formal-refactor: no proofs"; exit 1; }
	@rm -rf $(REFACTOR_DIR) && mkdir -p $(REFACTOR_DIR)/gold $(REFACTOR_DIR)/gate
	git archive $(REFACTOR_BASE) rtl | tar -x -C $(REFACTOR_DIR)/gold
	git archive $(REFACTOR_HEAD) rtl | tar -x -C $(REFACTOR_DIR)/gate
	@status=0; \
	for proof in $(REFACTOR_PROOFS); do \
	  code=0; \
	  ( cd $(REFACTOR_DIR) && eqy -f -j 2 -d $$proof $(CURDIR)/formal/refactor/$$proof.eqy ) \
	    > $(REFACTOR_DIR)/$$proof.log 2>&1 || code=$$?; \
	  if [ $$code -eq 0 ] && [ -f $(REFACTOR_DIR)/$$proof/PASS ] \
	     && grep -q "Successfully proved designs equivalent" $(REFACTOR_DIR)/$$proof.log; then \
	    echo "PASS refactor-$$proof"; \
	  else \
	    tail -5 $(REFACTOR_DIR)/$$proof.log; echo "FAIL refactor-$$proof (exit $$code)"; status=1; \
	  fi; \
	done; \
	exit $$status

# -----------------------------------------------------------------------------
# Protocol and pipeline models (outside CI)
# -----------------------------------------------------------------------------
model:
	BUILD_DIR=$(BUILD_DIR)/model bash model/run.sh

clean:
	rm -rf $(BUILD_DIR)

# -----------------------------------------------------------------------------
# CI: lint, elaboration, the CI test lists and the fast proofs, then one
# summary line
# -----------------------------------------------------------------------------
# The top-level list runs beside the other checks, because the lint of the two
# largest builds takes most of their time on only two cores.
ci:
	@mkdir -p $(BUILD_DIR)
	@rm -f $(BUILD_DIR)/ci.log $(BUILD_DIR)/ci-checks.log
	$(MAKE) --no-print-directory -k -j4 lint elab test-unit test-model formal \
	  > $(BUILD_DIR)/ci-checks.log 2>&1 & checks=$$!; \
	$(MAKE) --no-print-directory -k test-top 2>&1 | tee $(BUILD_DIR)/ci.log || true; \
	wait $$checks || true
	@cat $(BUILD_DIR)/ci-checks.log | tee -a $(BUILD_DIR)/ci.log
	@python3 dv/ci_summary.py $(BUILD_DIR)/ci.log
