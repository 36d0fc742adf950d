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
include tools/gate.mk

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

lint: lint-format $(addprefix lint-,$(BUILDS)) lint-pin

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
# Format: every RTL and checker file as the formatter writes it
# -----------------------------------------------------------------------------
FORMAT       := verible-verilog-format --flagfile=rtl/lint/format.flags
FORMAT_FILES  = $(shell find rtl -name '*.sv' -o -name '*.svh' -o -name '*.v' | sort)

.PHONY: format lint-format
format:
	$(FORMAT) --inplace $(FORMAT_FILES)

lint-format:
	@command -v verible-verilog-format >/dev/null || { echo "FAIL lint-format: no formatter"; exit 1; }
	@status=0; \
	for file in $(FORMAT_FILES); do \
	  $(FORMAT) --verify $$file > /dev/null 2>&1 || { echo "needs formatting: $$file"; status=1; }; \
	done; \
	if [ $$status -eq 0 ]; then echo "PASS lint-format"; else echo "FAIL lint-format"; exit 1; fi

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
# Deliberate faults: each drawn fault against its own test
# -----------------------------------------------------------------------------
# MUTANT_JOBS faults run at once, each one simulation or proof; a run or proof
# past MUTANT_TIMEOUT seconds fails its row
MUTANT_JOBS    ?= 4
MUTANT_TIMEOUT ?= 900

mutants:
	@mkdir -p $(BUILD_DIR)/mutants
	python3 dv/mutants/run.py --build-dir $(BUILD_DIR)/mutants --jobs $(MUTANT_JOBS) \
	  --timeout $(MUTANT_TIMEOUT)

# -----------------------------------------------------------------------------
# Coverage: the top-level tests under Verilator, and the formal proofs
# -----------------------------------------------------------------------------
# COVER_POINTS_FROM names the top-level folder of a simulator run (make
# test-full's) whose cover points are merged with those of the coverage jobs.
# COVERAGE_BUILDS limits the Verilator jobs to those builds, and the list's
# jobs on other builds then run in the simulator only.
COVER_POINTS_FROM   ?=
COVERAGE_BUILDS     ?=
COVERAGE_JOBS       ?= 4
COVERAGE_BUILD_JOBS ?= 4

# Builds of the CI list that Verilator compiles in CI's time. The mid build
# needs about 2,600 s of processor time and 1.7 GB a compile job for its five
# CI jobs, and the 16-port builds write about 720 MB of C++ each, so their jobs
# run in the simulator only.
COVERAGE_CI_BUILDS  ?= small waywait
COVERAGE_CI         := python3 dv/coverage_top.py --build-dir $(BUILD_DIR)/coverage-ci --list ci \
                       --builds "$(COVERAGE_CI_BUILDS)" --jobs $(COVERAGE_JOBS)

.PHONY: coverage-ci coverage-ci-run coverage-ci-report
coverage:
	@mkdir -p $(BUILD_DIR)/coverage
	IVTB_BUILD_JOBS=$(COVERAGE_BUILD_JOBS) python3 dv/coverage_top.py --build-dir $(BUILD_DIR)/coverage \
	  --list main --jobs $(COVERAGE_JOBS) $(if $(COVERAGE_BUILDS),--builds "$(COVERAGE_BUILDS)") \
	  $(addprefix --points-from ,$(COVER_POINTS_FROM))

# The CI list's cover points come from its Verilator jobs and from the
# simulator's run of the same list (make test-top), which must have run.
# make ci runs the two halves apart, so that the jobs start at once.
coverage-ci:
	@mkdir -p $(BUILD_DIR)/coverage-ci
	IVTB_BUILD_JOBS=$(COVERAGE_BUILD_JOBS) $(COVERAGE_CI) --points-from $(BUILD_DIR)/top

coverage-ci-run:
	@mkdir -p $(BUILD_DIR)/coverage-ci
	IVTB_BUILD_JOBS=$(COVERAGE_BUILD_JOBS) $(COVERAGE_CI) --run-only

coverage-ci-report:
	$(COVERAGE_CI) --report-only --points-from $(BUILD_DIR)/top

# Each proof file runs the tasks named with it. A task passes only when it
# ends with rc=0: a failed, undecided or timed-out task fails its target.
FORMAL_DIR  := $(BUILD_DIR)/formal
FORMAL_JOBS ?= 2

define run_proof
	@mkdir -p $(FORMAL_DIR)
	@rm -rf $(addprefix $(FORMAL_DIR)/$(1)_,$(3))
	sby -f -j $(FORMAL_JOBS) $(2) --prefix $(FORMAL_DIR)/$(1) $(3) > $(FORMAL_DIR)/$(1).log 2>&1 \
	  || { grep -E "DONE|summary" $(FORMAL_DIR)/$(1).log | tail -20; echo "FAIL formal-$(1)"; exit 1; }
	@for task in $(3); do \
	  grep -E "\[$(FORMAL_DIR)/$(1)_$$task\] DONE \(.*, rc=0\)" $(FORMAL_DIR)/$(1).log \
	    || { echo "FAIL formal-$(1) $$task: no result"; exit 1; }; \
	  grep -E "\[$(FORMAL_DIR)/$(1)_$$task\] summary: Elapsed clock" $(FORMAL_DIR)/$(1).log; \
	done
	@echo "PASS formal-$(1)"
endef

.PHONY: formal formal-ci formal-xbar formal-xbar-full formal-mshr formal-mshr-reach formal-pin \
        formal-pin-reach
formal: formal-ci formal-xbar-full formal-mshr-reach formal-pin-reach

# every complete proof at its smallest size; the larger sizes and the covers
# run outside CI
formal-ci: formal-xbar formal-mshr formal-pin

# crossbar integrity and head-of-line bound at two beat credits, order and
# age bound at one message credit
formal-xbar:
	$(call run_proof,xbar,formal/xbar/xbar_order.sby,integrity hol order_one age_one)

# crossbar order and age bound at two beat credits and at two message credits,
# and covers showing that the age bound is reached
formal-xbar-full:
	$(call run_proof,xbar_full,formal/xbar/xbar_order.sby,order age order_msg age_msg order_reach age_reach)

# line-lock exclusivity and hold, and the same checks failing once the
# decide stage may break the lock rule
formal-mshr:
	$(call run_proof,mshr,formal/mshr/mshr_locks.sby,locks broken)

formal-mshr-reach:
	$(call run_proof,mshr_reach,formal/mshr/mshr_locks.sby,reach)

# pin table counts, and covers showing that every refusal is reachable
formal-pin:
	$(call run_proof,pin,formal/pin/pin_counts.sby,counts)

formal-pin-reach:
	$(call run_proof,pin_reach,formal/pin/pin_counts.sby,reach)

# Overflow allocation order proofs, outside CI; a task that times out fails
.PHONY: formal-alloc
formal-alloc:
	@mkdir -p $(BUILD_DIR)/formal
	sby -f formal/order/alloc_order.sby --prefix $(BUILD_DIR)/formal/order \
	  turns reach > $(BUILD_DIR)/formal/order.log 2>&1 \
	  || { grep -E "DONE|summary" $(BUILD_DIR)/formal/order.log | tail -20; echo "FAIL formal-alloc"; exit 1; }
	@grep -E "DONE" $(BUILD_DIR)/formal/order.log
	@echo "PASS formal-alloc"
# Refactor proofs, outside CI. Each row of formal/refactor/refactors.tsv names
# a refactor, the revision before it, the revision that made it and its
# proofs. A proof is an eqy file or a Yosys equivalence script, and compares
# the head revision against the base one. A proof named NAME_BUILD with no
# script of its own is filled from the template NAME.ys.in, whose @PARAMS@
# becomes that build's parameters from the build table. Harness modules in
# the proof folder are copied beside the two revisions, and both sides read
# the same copy. Only a full proof passes: a failed, unknown or timed-out
# partition fails, and so does a row, revision, harness or proof that is
# missing. REFACTOR=NAME runs one row.
REFACTOR_TABLE := formal/refactor/refactors.tsv
REFACTOR_DIR   := $(BUILD_DIR)/refactor
REFACTOR       ?=

# slang's parameter options of one build: -G NAME=VALUE for every column
refactor_params = $(build_rows) | awk -v build=$(1) \
                    'NR == 1 {for (i = 2; i < NF; i++) name[i] = $$i} \
                     NR > 1 && $$1 == build {for (i = 2; i < NF; i++) \
                       printf "%s-G %s=%s", (i > 2 ? " " : ""), name[i], $$i}'

.PHONY: formal-refactor
formal-refactor:
	@test -f $(REFACTOR_TABLE) || { echo "FAIL formal-refactor: no $(REFACTOR_TABLE)"; exit 1; }
	@rows=$$(grep -v '^#' $(REFACTOR_TABLE) | awk 'NF && ("$(REFACTOR)" == "" || $$1 == "$(REFACTOR)")'); \
	test -n "$$rows" || { echo "FAIL formal-refactor: no refactor $(REFACTOR)"; exit 1; }; \
	status=0; \
	while read -r name base head proofs; do \
	  test -n "$$proofs" || { echo "FAIL refactor-$$name: no proofs"; status=1; continue; }; \
	  dir=$(REFACTOR_DIR)/$$name; \
	  rm -rf $$dir && mkdir -p $$dir/gold $$dir/gate; \
	  git archive $$base rtl | tar -x -C $$dir/gold || { echo "FAIL refactor-$$name: base $$base"; status=1; continue; }; \
	  git archive $$head rtl | tar -x -C $$dir/gate || { echo "FAIL refactor-$$name: head $$head"; status=1; continue; }; \
	  cp formal/refactor/*.sv $$dir/ || { echo "FAIL refactor-$$name: no harness"; status=1; continue; }; \
	  for proof in $$(echo $$proofs | tr ',' ' '); do \
	    code=0; \
	    script=$(CURDIR)/formal/refactor/$$proof.ys; \
	    for build in $(ALL_BUILDS); do \
	      template=formal/refactor/$${proof%_$$build}.ys.in; \
	      if [ ! -f $$script ] && [ "$${proof%_$$build}" != "$$proof" ] && [ -f $$template ]; then \
	        params=$$($(call refactor_params,$$build)); \
	        [ -n "$$params" ] || continue; \
	        script=$(abspath $(REFACTOR_DIR))/$$name/$$proof.ys; \
	        sed "s/@PARAMS@/$$params/g" $$template > $$script; \
	      fi; \
	    done; \
	    if [ -f formal/refactor/$$proof.eqy ]; then \
	      ( cd $$dir && eqy -f -j 2 -d $$proof $(CURDIR)/formal/refactor/$$proof.eqy ) \
	        > $$dir/$$proof.log 2>&1 || code=$$?; \
	      [ $$code -eq 0 ] && [ -f $$dir/$$proof/PASS ] \
	        && grep -q "Successfully proved designs equivalent" $$dir/$$proof.log || code=$${code/#0/1}; \
	    elif [ -f $$script ] && ! grep -q '@[A-Z_]*@' $$script; then \
	      ( cd $$dir && yosys -ql $$proof.log $$script ) \
	        > $$dir/$$proof.out 2>&1 || code=$$?; \
	      [ $$code -eq 0 ] && grep -q "Equivalence successfully proven" $$dir/$$proof.log || code=$${code/#0/1}; \
	    else \
	      echo "FAIL refactor-$$name-$$proof: no formal/refactor/$$proof.eqy or .ys, or an unfilled template"; status=1; continue; \
	    fi; \
	    if [ $$code -eq 0 ]; then \
	      echo "PASS refactor-$$name-$$proof"; \
	    else \
	      tail -5 $$dir/$$proof.log; echo "FAIL refactor-$$name-$$proof (exit $$code)"; status=1; \
	    fi; \
	  done; \
	done <<< "$$rows"; \
	exit $$status

# -----------------------------------------------------------------------------
# Protocol and pipeline models (outside CI)
# -----------------------------------------------------------------------------
model:
	BUILD_DIR=$(BUILD_DIR)/model bash model/run.sh

clean:
	rm -rf $(BUILD_DIR)

# -----------------------------------------------------------------------------
# CI: lint, elaboration, tests, proofs, coverage and the fault table, then one
# summary line
# -----------------------------------------------------------------------------
# Three groups start together: the top-level list, the checks that need few
# cores (lint, elaboration, unit benches, model tests and proofs), and the
# Verilator builds and jobs of coverage. The fault table starts when the
# top-level list ends, so that its jobs do not compete with it. The coverage
# report comes last, because it merges the cover points of the top-level list.
ci:
	@mkdir -p $(BUILD_DIR)
	@rm -f $(addprefix $(BUILD_DIR)/,ci.log ci-checks.log ci-coverage.log)
	$(MAKE) --no-print-directory -k -j4 lint elab test-unit test-model formal-ci \
	  > $(BUILD_DIR)/ci-checks.log 2>&1 & checks=$$!; \
	$(MAKE) --no-print-directory coverage-ci-run > $(BUILD_DIR)/ci-coverage.log 2>&1 & coverage=$$!; \
	$(MAKE) --no-print-directory -k test-top 2>&1 | tee $(BUILD_DIR)/ci.log || true; \
	$(MAKE) --no-print-directory -k mutants 2>&1 | tee -a $(BUILD_DIR)/ci.log || true; \
	wait $$checks || true; \
	wait $$coverage || true
	@cat $(BUILD_DIR)/ci-checks.log $(BUILD_DIR)/ci-coverage.log | tee -a $(BUILD_DIR)/ci.log
	$(MAKE) --no-print-directory coverage-ci-report 2>&1 | tee -a $(BUILD_DIR)/ci.log || true
	@python3 dv/ci_summary.py $(BUILD_DIR)/ci.log
