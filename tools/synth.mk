# -----------------------------------------------------------------------------
# synth.mk : synthesis, timing, layout and equivalence targets
# -----------------------------------------------------------------------------

BUILD_DIR      ?= build
RTL_LIST       ?= rtl/iv_l2.f
TOP            ?= iv_l2

SYN_DIR        ?= $(BUILD_DIR)/syn
SYN_SCRIPT     := tools/syn/synth.tcl
SYN_SUMMARY    := python3 tools/syn/summary.py
SYN_SDC        := syn/iv_l2.sdc
SYN_EFFORT     ?= high
SYN_THREADS    ?= $(shell nproc)
SYNTH_TOOL     := gatesyn
ROUTER         := $(shell command -v laypnr)
EQUIV_TOOL     := eqcheck

# -----------------------------------------------------------------------------
# Libraries: ASAP7 slow corner, RVT
# -----------------------------------------------------------------------------
# FLOW_HOME comes from the environment of the flow's installation; without it
# the library paths below do not exist and every synthesis run fails.
ASAP7_DIR      := $(FLOW_HOME)/platforms/asap7
ASAP7_LIB_DIR  := $(ASAP7_DIR)/lib/NLDM
SYN_CELL_LIBS  := $(addprefix $(ASAP7_LIB_DIR)/asap7sc7p5t_, \
                    AO_RVT_SS_nldm_211120.lib.gz \
                    INVBUF_RVT_SS_nldm_220122.lib.gz \
                    OA_RVT_SS_nldm_211120.lib.gz \
                    SEQ_RVT_SS_nldm_220123.lib \
                    SIMPLE_RVT_SS_nldm_211120.lib.gz)
SYN_MACROS     := $(basename $(notdir $(wildcard rtl/common/macros/fake*.sv)))
SYN_MACRO_LIBS := $(addprefix $(ASAP7_LIB_DIR)/,$(addsuffix .lib,$(SYN_MACROS)))
SYN_LEFS       := $(ASAP7_DIR)/lef/asap7_tech_1x_201209.lef \
                  $(ASAP7_DIR)/lef/asap7sc7p5t_28_R_1x_220121a.lef \
                  $(addprefix $(ASAP7_DIR)/lef/,$(addsuffix .lef,$(SYN_MACROS)))

# The macro libraries come last: the first library sets the time unit (ps).
SYN_LIBS       := $(SYN_CELL_LIBS) $(SYN_MACRO_LIBS)

# Package and interfaces, ahead of every unit's list
SYN_BASE_FILES := $(shell grep -v -e '^-f' -e '$(TOP).sv' $(RTL_LIST))

# -----------------------------------------------------------------------------
# Units: file lists and representative parameters
# -----------------------------------------------------------------------------
SYN_COMMON            := rtl/common/common.f
SYN_LISTS_iv_port     := $(SYN_COMMON) rtl/port/port.f
SYN_LISTS_iv_xbar     := $(SYN_COMMON) rtl/xbar/xbar.f
SYN_LISTS_iv_dir      := $(SYN_COMMON) rtl/dir/dir.f
SYN_LISTS_iv_dir_decide := $(SYN_COMMON) rtl/dir/dir.f
SYN_LISTS_iv_bank     := $(SYN_COMMON) rtl/dir/dir.f rtl/hash/hash.f rtl/bank/bank.f
SYN_LISTS_iv_bank_order    := $(SYN_LISTS_iv_bank)
SYN_LISTS_iv_bank_pin_turn := $(SYN_LISTS_iv_bank)
SYN_LISTS_iv_mem      := $(SYN_COMMON) rtl/mem/mem.f
SYN_LISTS_iv_csr      := $(SYN_COMMON) rtl/csr/csr.f
SYN_LISTS_iv_io       := $(SYN_COMMON) rtl/io/io.f

# name : top : parameters (commas between them)
SYN_RUNS := \
  iv_port:iv_port:NUM_BANKS=8 \
  iv_dir:iv_dir:NUM_PORTS=16,NUM_MSHRS=16 \
  iv_dir_decide:iv_dir_decide: \
  iv_fifo-288x4:iv_fifo:WIDTH=288,DEPTH=4 \
  iv_rr_arb-17:iv_rr_arb:N=17 \
  iv_age_matrix-17:iv_age_matrix:N=17 \
  iv_crc32_bytes-8:iv_crc32_bytes:BYTES=8 \
  iv_secded_enc-64:iv_secded_enc:DATA_W=64 \
  iv_secded_dec-64:iv_secded_dec:DATA_W=64 \
  iv_plru_pick-16:iv_plru_pick:WAYS=16 \
  iv_plru_update-16:iv_plru_update:WAYS=16 \
  iv_ram_1p-288x8192:iv_ram_1p:WIDTH=288,DEPTH=8192 \
  iv_ram_1r1w-544x256:iv_ram_1r1w:WIDTH=544,DEPTH=256 \
  iv_xbar:iv_xbar:NUM_PORTS=16,NUM_BANKS=8 \
  iv_mem:iv_mem:NUM_BANKS=8 \
  iv_bank_order-16:iv_bank_order:NUM_MSHRS=16 \
  iv_bank_pin_turn:iv_bank_pin_turn: \
  iv_bank-small:iv_bank:NUM_PORTS=4,NUM_BANKS=2,NUM_WAYS=8,NUM_MSHRS=4,NUM_SETS=16 \
  iv_bank-layout:iv_bank:NUM_PORTS=4,NUM_BANKS=2,NUM_WAYS=16,NUM_MSHRS=16,NUM_SETS=32 \
  iv_bank-default:iv_bank:NUM_PORTS=16,NUM_BANKS=8,NUM_WAYS=16,NUM_MSHRS=16,NUM_SETS=256

syn_gparams = $(patsubst -G%,%,$(1))

# -----------------------------------------------------------------------------
# One synthesis run
# -----------------------------------------------------------------------------
# $(1) name  $(2) top  $(3) parameters  $(4) sources and lists  $(5) folder
# $(6) modules kept and built once (optional)
# $(7) a missed clock does not fail the run (optional)
SYN_EXTRA ?=

define syn_run
	@mkdir -p $(5)
	@rm -rf $(5)/run.json $(5)/summary.txt $(5)/stages
	@echo "synthesis of $(1) in $(5)"
	@$(SYNTH_TOOL) --run-record $(5)/run.json $(SYN_SCRIPT) \
	  top=$(2) "params=$(3)" "sources=$(4)" \
	  defines=IV_ASAP7_MACROS "blackboxes=$(SYN_MACROS)" \
	  "libs=$(SYN_LIBS)" "lefs=$(SYN_LEFS)" sdc=$(SYN_SDC) \
	  netlist=$(5)/netlist.v stages=$(5)/stages "keep=$(6)" $(SYN_EXTRA) \
	  effort=$(SYN_EFFORT) threads=$(SYN_THREADS) \
	  > $(5)/synth.log 2>&1 \
	  || { tail -30 $(5)/synth.log; echo "FAIL synth $(1)"; exit 1; }
	$(SYN_SUMMARY) $(5)/synth.log $(5)/run.json $(1) "$(3)" | tee $(5)/summary.txt$(if $(7), || test $$? -eq 1)
endef

.PHONY: synth synth-boundary synth-ports synth-ports-check synth-worst synth-unit synth-units \
        synth-paths synth-layout synth-layout-units synth-equiv synth-equiv-units pnr pnr-flow \
        pnr-equiv pnr-equiv-units equiv-unit

# make synth-unit UNIT=iv_port [PARAMS="NUM_BANKS=8"] [TAG=name]
UNIT   ?=
PARAMS ?=
TAG    ?=
synth-unit:
	@test -n "$(UNIT)" || { echo "FAIL synth-unit: UNIT is not set"; exit 1; }
	$(call syn_run,$(UNIT)$(if $(TAG),-$(TAG)),$(UNIT),$(PARAMS),$(SYN_BASE_FILES) $(or $(SYN_LISTS_$(UNIT)),$(SYN_COMMON)),$(SYN_DIR)/unit/$(UNIT)$(if $(TAG),-$(TAG)))

# every listed run, then one table
synth-units:
	@status=0; \
	for run in $(SYN_RUNS); do \
	  name=$${run%%:*}; rest=$${run#*:}; top=$${rest%%:*}; params=$${rest#*:}; \
	  tag=$${name#$$top}; tag=$${tag#-}; \
	  $(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) synth-unit UNIT=$$top TAG=$$tag "PARAMS=$$(echo $$params | tr , " ")" \
	    > /dev/null 2>&1 || status=1; \
	  summary=$(SYN_DIR)/unit/$$name/summary.txt; \
	  if [ -s $$summary ] && grep -q "^clock" $$summary; then \
	    printf "%-24s %s\n" "$$name" "$$(grep -E '^(cells|area|slack)' $$summary | awk -F'  +' '{printf "%s=%s  ", $$1, $$2}')"; \
	  else echo "$$name: FAIL (no summary)"; status=1; fi; \
	done; exit $$status

# worst path into each endpoint group of one unit run, by ideal clocks
# make synth-paths UNIT=iv_bank TAG=default ENDPOINTS="u_lookup.b3_hit*/D port:src*"
ENDPOINTS ?=
SYN_RUN_DIR = $(SYN_DIR)/unit/$(UNIT)$(if $(TAG),-$(TAG))
synth-paths:
	@test -n "$(UNIT)" || { echo "FAIL synth-paths: UNIT is not set"; exit 1; }
	@test -n "$(ENDPOINTS)" || { echo "FAIL synth-paths: ENDPOINTS is not set"; exit 1; }
	@test -s $(SYN_RUN_DIR)/netlist.v || { echo "FAIL synth-paths: no netlist in $(SYN_RUN_DIR)"; exit 1; }
	@$(SYNTH_TOOL) tools/syn/paths.tcl netlist=$(SYN_RUN_DIR)/netlist.v top=$(UNIT) \
	  "libs=$(SYN_LIBS)" sdc=$(SYN_SDC) "groups=$(ENDPOINTS)" > $(SYN_RUN_DIR)/paths.txt 2>&1 \
	  || { tail -5 $(SYN_RUN_DIR)/paths.txt; echo "FAIL synth-paths $(UNIT)"; exit 1; }
	@grep -q "^@@ end" $(SYN_RUN_DIR)/paths.txt || { echo "FAIL synth-paths: report incomplete"; exit 1; }
	@grep -E "^(@@ group|Endpoint|Startpoint)" $(SYN_RUN_DIR)/paths.txt

# -----------------------------------------------------------------------------
# Full default build (2 MiB), outside CI
# -----------------------------------------------------------------------------
# The bank is kept as its own module and built once for each parameter set,
# which bounds the memory of the run; the flat build ran out of memory.
# BANK_INDEX sets constants inside the bank, so each bank is its own variant.
SYN_KEEP_default   := iv_bank
SYN_EXPECT_default  = $(patsubst -GNUM_BANKS=%,iv_bank*=%,$(filter -GNUM_BANKS=%,$(PARAMS_default)))
SYN_CHECK          := python3 tools/syn/netlist_check.py

synth: SYN_EXTRA = cache=$(SYN_DIR)/default/cache

# With eight threads the full-size build was ended by the out-of-memory
# killer at 24.3 GB on a 24 GB machine, and four threads peaked at 21.2 GB.
# SYN_THREADS on the command line still counts.
SYN_FULL_THREADS ?= 4
synth: SYN_THREADS = $(SYN_FULL_THREADS)

synth:
	$(call syn_run,$(TOP)-default,$(TOP),$(call syn_gparams,$(PARAMS_default)),$(RTL_LIST),$(SYN_DIR)/default,$(SYN_KEEP_default))
	$(SYN_CHECK) $(SYN_DIR)/default/netlist.v $(TOP) "$(SYN_LIBS)" "$(SYN_EXPECT_default)" \
	  | tee $(SYN_DIR)/default/netlist_check.txt

# The written netlist timed again as a whole by OpenSTA, with ideal clocks and
# no wire estimate, including the worst paths into and out of the banks.
STA            ?= sta
SYN_BOUNDARY   := syn/boundary.tcl

synth-boundary:
	@test -s $(SYN_DIR)/default/netlist.v || { echo "FAIL synth-boundary: no netlist"; exit 1; }
	@NETLIST=$(SYN_DIR)/default/netlist.v TOP=$(TOP) LIBS="$(SYN_LIBS)" SDC=$(SYN_SDC) \
	  KEPT='g_bank*' $(STA) -no_init -exit $(SYN_BOUNDARY) > $(SYN_DIR)/default/boundary.log 2>&1 \
	  || { tail -20 $(SYN_DIR)/default/boundary.log; echo "FAIL synth-boundary"; exit 1; }
	@grep -q "^@@ end" $(SYN_DIR)/default/boundary.log || { echo "FAIL synth-boundary: report incomplete"; exit 1; }
	@test "$$(grep -c 'slack (' $(SYN_DIR)/default/boundary.log)" -eq 2 \
	  || { echo "FAIL synth-boundary: a boundary path is missing"; exit 1; }
	@grep -E "^(instances|input pins|output pins|worst slack|tns)|^Startpoint|^Endpoint|slack \(" \
	  $(SYN_DIR)/default/boundary.log | tee $(SYN_DIR)/default/boundary.txt

# -----------------------------------------------------------------------------
# Bank ports: no path with logic on both sides of a bank port
# -----------------------------------------------------------------------------
# A build with the bank kept, each bank pin then traced to the registers on
# both of its sides by OpenSTA (syn/ports.tcl). The layout build is the
# default: it has the bank's ports of the default build but for the widths
# set by NUM_PORTS, NUM_BANKS and NUM_SETS. A missed clock does not stop the
# check, a failed or incomplete run does.
SYN_PORTS_BUILD ?= layout
SYN_PORTS_DIR   ?= $(SYN_DIR)/ports-$(SYN_PORTS_BUILD)
SYN_PORTS       := syn/ports.tcl

synth-ports:
	$(call syn_run,$(TOP)-ports-$(SYN_PORTS_BUILD),$(TOP),$(call syn_gparams,$(PARAMS_$(SYN_PORTS_BUILD))),$(RTL_LIST),$(SYN_PORTS_DIR),$(SYN_KEEP_default),timing)
	@$(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) synth-ports-check SYN_PORTS_NETLIST=$(SYN_PORTS_DIR)/netlist.v

# the check alone, on any netlist with the banks kept (SYN_PORTS_NETLIST)
SYN_PORTS_NETLIST ?= $(SYN_PORTS_DIR)/netlist.v
synth-ports-check:
	@test -s $(SYN_PORTS_NETLIST) || { echo "FAIL synth-ports: no netlist $(SYN_PORTS_NETLIST)"; exit 1; }
	@log=$(dir $(SYN_PORTS_NETLIST))ports.log; \
	  code=0; NETLIST=$(SYN_PORTS_NETLIST) TOP=$(TOP) LIBS="$(SYN_LIBS)" SDC=$(SYN_SDC) \
	  KEPT='g_bank*' $(STA) -no_init -exit $(SYN_PORTS) > $$log 2>&1 || code=$$?; \
	  grep -E "^(instances|pins|FAIL|ERROR)" $$log | tee $(dir $(SYN_PORTS_NETLIST))ports.txt; \
	  grep -q "^@@ end" $$log || { echo "FAIL synth-ports: report incomplete"; exit 1; }; \
	  grep -q "^pins checked [1-9]" $$log || { echo "FAIL synth-ports: no bank pin checked"; exit 1; }; \
	  if [ $$code -ne 0 ]; then echo "FAIL synth-ports: bank ports with logic on both sides (exit $$code)"; exit 1; fi; \
	  echo "PASS synth-ports"

# Worst endpoints of a written netlist by OpenSTA, one per register, with the
# cells and the largest fan-out of each path (syn/worst.tcl).
SYN_WORST_NETLIST ?= $(SYN_PORTS_DIR)/netlist.v
SYN_WORST_COUNT   ?= 10
SYN_WORST         := syn/worst.tcl

synth-worst:
	@test -s $(SYN_WORST_NETLIST) || { echo "FAIL synth-worst: no netlist $(SYN_WORST_NETLIST)"; exit 1; }
	@log=$(dir $(SYN_WORST_NETLIST))worst.log; \
	  NETLIST=$(SYN_WORST_NETLIST) TOP=$(TOP) LIBS="$(SYN_LIBS)" SDC=$(SYN_SDC) COUNT=$(SYN_WORST_COUNT) \
	  $(STA) -no_init -exit $(SYN_WORST) > $$log 2>&1 || { tail -20 $$log; echo "FAIL synth-worst"; exit 1; }; \
	  grep -q "^@@ end" $$log || { echo "FAIL synth-worst: report incomplete"; exit 1; }; \
	  sed -n '/^@@ worst/,/^@@ end/p' $$log | grep -v '^@@' | tee $(dir $(SYN_WORST_NETLIST))worst.txt

# -----------------------------------------------------------------------------
# Layout build: synthesis, then the OpenROAD flow with the router
# -----------------------------------------------------------------------------
PNR_DIR        ?= $(BUILD_DIR)/pnr
PNR_CONFIG     := $(abspath syn/config.mk)
PNR_NETLIST    := $(abspath $(SYN_DIR)/layout/netlist.v)
PNR_RESULTS    := $(abspath $(PNR_DIR))/results/asap7/iv_l2_layout/base
PNR_TARGET     ?= finish

# The hook keeps the ports of the kept banks through every step of the
# router, so that each bank of the routed netlist can be proved alone.
PNR_KEEP_HOOK  := $(abspath tools/syn/keep_modules.tcl)

# -o keeps the flow from synthesizing again over the given netlist.
PNR_FLOW := $(MAKE) --no-print-directory -C $(PNR_DIR) -f $(FLOW_HOME)/Makefile \
              DESIGN_CONFIG=$(PNR_CONFIG) WORK_HOME=$(abspath $(PNR_DIR)) \
              OPENROAD_EXE=$(ROUTER) SYNTH_NETLIST_FILES=$(PNR_NETLIST) \
              PRE_FLOORPLAN_TCL=$(PNR_KEEP_HOOK) NUM_CORES=$(SYN_THREADS) \
              -o $(PNR_RESULTS)/1_2_yosys.v -o $(PNR_RESULTS)/1_2_yosys.sdc

# The banks are kept as in the default build, so that the layout netlist can
# be proved bank by bank and the top with the banks as boxes.
SYN_KEEP_layout   := iv_bank
SYN_EXPECT_layout  = $(patsubst -GNUM_BANKS=%,iv_bank*=%,$(filter -GNUM_BANKS=%,$(PARAMS_layout)))

synth-layout: SYN_EXTRA = keep_mode=in_place

synth-layout:
	$(call syn_run,$(TOP)-layout,$(TOP),$(call syn_gparams,$(PARAMS_layout)),$(RTL_LIST),$(SYN_DIR)/layout,$(SYN_KEEP_layout))
	$(SYN_CHECK) $(SYN_DIR)/layout/netlist.v $(TOP) "$(SYN_LIBS)" "$(SYN_EXPECT_layout)" \
	  | tee $(SYN_DIR)/layout/netlist_check.txt

pnr: synth-layout
	$(MAKE) --no-print-directory pnr-flow

# The flow on the last layout netlist. The netlist and constraints are copied
# only when they changed, so a second call goes on from the last stage made.
pnr-flow:
	@test -s $(PNR_NETLIST) || { echo "FAIL pnr: no layout netlist, run make synth-layout"; exit 1; }
	@if ! cmp -s $(PNR_NETLIST) $(PNR_RESULTS)/1_2_yosys.v || ! cmp -s syn/iv_l2.sdc $(PNR_RESULTS)/1_2_yosys.sdc; then \
	  echo "new netlist or constraints: the layout starts over"; \
	  rm -rf $(addprefix $(PNR_DIR)/,results logs reports objects flow.log flow.time summary.txt); \
	  mkdir -p $(PNR_RESULTS); \
	  cp $(PNR_NETLIST) $(PNR_RESULTS)/1_2_yosys.v; \
	  cp syn/iv_l2.sdc $(PNR_RESULTS)/1_2_yosys.sdc; \
	fi
	@echo "layout flow to $(PNR_TARGET) in $(PNR_DIR)"
	@/usr/bin/time -f "flow wall %e s, peak %M kB" -o $(PNR_DIR)/flow.time \
	  $(PNR_FLOW) $(PNR_TARGET) >> $(PNR_DIR)/flow.log 2>&1 \
	  || { tail -40 $(PNR_DIR)/flow.log; echo "FAIL pnr at $(PNR_TARGET)"; exit 1; }
	@cat $(PNR_DIR)/flow.time
ifeq ($(PNR_TARGET),finish)
	python3 tools/syn/pnr_summary.py $(abspath $(PNR_DIR)) | tee $(PNR_DIR)/summary.txt
else
	@echo "stopped at $(PNR_TARGET) on request, no summary"
endif

# -----------------------------------------------------------------------------
# Equivalence of a netlist with the RTL
# -----------------------------------------------------------------------------
EQUIV_WALL     ?= 3600
EQUIV_THREADS  ?=
EQUIV_RSS_GB   ?=
syn_sources = $(foreach word,$(1),$(if $(filter %.f,$(word)),-f $(word),$(word)))

# The checker refuses inputs in its own folder, so they go one folder below.
# $(1) name  $(2) top  $(3) parameters  $(4) sources  $(5) netlist  $(6) stages  $(7) folder
define equiv_run
	@rm -rf $(7) && mkdir -p $(7)/in
	@echo "equivalence of $(1) in $(7)"
	@cp $(5) $(7)/in/netlist.v
	@if [ -d "$(6)" ]; then cp -r $(6) $(7)/in/stages; fi
	@$(SYNTH_TOOL) ref --top $(2) $(foreach param,$(3),-G $(param)) -D IV_ASAP7_MACROS \
	  $(foreach box,$(SYN_MACROS),--blackbox $(box)) $(foreach lib,$(SYN_LIBS),--lib $(lib)) \
	  -o $(7)/in/ref.v --findings $(7)/in/ref.found $(call syn_sources,$(4)) \
	  > $(7)/ref.log 2>&1 || { tail -20 $(7)/ref.log; echo "FAIL equiv $(1): reference"; exit 1; }
	@{ echo "input_paths:"; \
	   echo "  - ['in/ref.v', 'in/ref.v.boxes']"; \
	   echo "  - ['in/netlist.v', 'in/ref.v.boxes']"; \
	   echo "verilog_design1_top: '$(2)'"; \
	   echo "verilog_design2_top: '$(2)'"; \
	   echo "liberty_files: [$$(printf "'%s', " $(SYN_LIBS) | sed 's/, $$//')]"; \
	   echo "mode: replace"; \
	   echo "golden_x: free"; \
	   echo "coarse_cells: true"; \
	   echo "clock: ['clk']"; \
	   if [ -d $(7)/in/stages ]; then echo "hints: ['in/stages']"; fi; \
	   echo "budget_wall_s: $(EQUIV_WALL)"; \
	   if [ -n "$(EQUIV_THREADS)" ]; then echo "threads: $(EQUIV_THREADS)"; fi; \
	   if [ -n "$(EQUIV_RSS_GB)" ]; then echo "budget_rss_gb: $(EQUIV_RSS_GB)"; fi; \
	   echo "report_json: equiv.json"; } > $(7)/job.yaml
	@cd $(7) && code=0; $(EQUIV_TOOL) --config job.yaml > equiv.log 2>&1 || code=$$?; \
	  tail -5 equiv.log; \
	  if [ $$code -eq 0 ]; then echo "PASS equiv $(1)"; else echo "FAIL equiv $(1) (exit $$code)"; exit 1; fi
endef

equiv-unit:
	@test -n "$(UNIT)" || { echo "FAIL equiv-unit: UNIT is not set"; exit 1; }
	$(call equiv_run,$(UNIT)$(if $(TAG),-$(TAG)),$(UNIT),$(PARAMS),$(SYN_BASE_FILES) $(or $(SYN_LISTS_$(UNIT)),$(SYN_COMMON)),$(SYN_DIR)/unit/$(UNIT)$(if $(TAG),-$(TAG))/netlist.v,$(abspath $(SYN_DIR)/unit/$(UNIT)$(if $(TAG),-$(TAG))/stages),$(SYN_DIR)/unit/$(UNIT)$(if $(TAG),-$(TAG))/equiv)

# The whole synthesized layout netlist against the RTL, in one job.
synth-equiv:
	$(call equiv_run,$(TOP)-layout,$(TOP),$(call syn_gparams,$(PARAMS_layout)),$(RTL_LIST),$(SYN_DIR)/layout/netlist.v,$(abspath $(SYN_DIR)/layout/stages),$(SYN_DIR)/layout/equiv)

# Unit by unit: each kept bank against the bank's RTL with its parameters, and
# the top against the RTL with the banks as boxes compared at their pins. Each
# job has its own wall budget, and every job must exit 0.
EQUIV_UNIT_WALL ?= 3600
EQUIV_JOBS      ?=
EQUIV_PARALLEL  ?= 1

# A box needs plain directions at its pins, so the bank's generic crossbar
# port is read as the crossbar's bank view in the top's reference.
EQUIV_BOX_MODPORTS := iv_bank_xbar_if.bank
EQUIV_UNITS     := python3 tools/syn/equiv_units.py

# The stages of the layout synthesis describe the design with the banks
# flattened, so they guide no unit. Each unit is synthesized once more alone
# for its own stages: the top with the banks as black boxes, and each bank
# with its own parameters. Their netlists are not used.
SYN_TOP_DIR    := $(SYN_DIR)/layout-top
SYN_BANK_RUNS   = $(shell seq 0 $$(( $(patsubst -GNUM_BANKS=%,%,$(filter -GNUM_BANKS=%,$(PARAMS_layout))) - 1 )))
EQUIV_BANK_STAGES = $(abspath $(SYN_DIR))/unit/iv_bank-layout-b{BANK_INDEX}/stages

synth-layout-units:
	@mkdir -p $(SYN_TOP_DIR)
	@sources="$$($(EQUIV_UNITS) sources $(SYN_TOP_DIR)/box "keep=$(SYN_KEEP_layout)" \
	    "sources=$(RTL_LIST)" "modports=$(EQUIV_BOX_MODPORTS)")"; \
	  echo "synthesis of $(TOP) with boxed banks in $(SYN_TOP_DIR)"; \
	  $(SYNTH_TOOL) --run-record $(SYN_TOP_DIR)/run.json $(SYN_SCRIPT) \
	    top=$(TOP) "params=$(call syn_gparams,$(PARAMS_layout))" "sources=$$sources" \
	    defines=IV_ASAP7_MACROS "blackboxes=$(SYN_MACROS) $(SYN_KEEP_layout)" \
	    "libs=$(SYN_LIBS)" "lefs=$(SYN_LEFS)" sdc=$(SYN_SDC) \
	    netlist=$(SYN_TOP_DIR)/netlist.v stages=$(SYN_TOP_DIR)/stages \
	    effort=$(SYN_EFFORT) threads=$(SYN_THREADS) > $(SYN_TOP_DIR)/synth.log 2>&1 \
	  || { tail -20 $(SYN_TOP_DIR)/synth.log; echo "FAIL synth $(TOP) with boxed banks"; exit 1; }
	@test -s $(SYN_TOP_DIR)/stages/ladder.txt || { echo "FAIL synth $(TOP) with boxed banks: no stages"; exit 1; }
	@for bank in $(SYN_BANK_RUNS); do \
	  $(MAKE) --no-print-directory synth-unit UNIT=iv_bank TAG=layout-b$$bank \
	    "PARAMS=BANK_INDEX=$$bank $(call syn_gparams,$(PARAMS_layout))" > /dev/null \
	  || test -s $(SYN_DIR)/unit/iv_bank-layout-b$$bank/stages/ladder.txt \
	  || { echo "FAIL synth iv_bank-layout-b$$bank: no stages"; exit 1; }; \
	  echo "stages of bank $$bank in $(SYN_DIR)/unit/iv_bank-layout-b$$bank/stages"; \
	done

# $(1) name  $(2) netlist  $(3) folder
define equiv_units_run
	@test -s $(2) || { echo "FAIL equiv $(1): no netlist $(2)"; exit 1; }
	$(EQUIV_UNITS) $(1) $(3) $(2) $(abspath $(SYN_TOP_DIR)/stages) \
	  top=$(TOP) "params=$(call syn_gparams,$(PARAMS_layout))" "keep=$(SYN_KEEP_layout)" \
	  "sources=$(RTL_LIST)" "macros=$(SYN_MACROS)" "libs=$(SYN_LIBS)" defines=IV_ASAP7_MACROS \
	  "modports=$(EQUIV_BOX_MODPORTS)" "unit_stages=$(EQUIV_BANK_STAGES)" "jobs=$(EQUIV_JOBS)" parallel=$(EQUIV_PARALLEL) \
	  wall=$(EQUIV_UNIT_WALL) threads=$(EQUIV_THREADS) rss=$(EQUIV_RSS_GB) \
	  | tee $(3).txt
endef

synth-equiv-units:
	$(call equiv_units_run,$(TOP)-layout,$(SYN_DIR)/layout/netlist.v,$(SYN_DIR)/layout/equiv-units)

# The whole routed netlist of the layout build against the RTL, in one job.
pnr-equiv:
	$(call equiv_run,$(TOP)-layout-routed,$(TOP),$(call syn_gparams,$(PARAMS_layout)),$(RTL_LIST),$(PNR_RESULTS)/6_final.v,$(abspath $(SYN_DIR)/layout/stages),$(PNR_DIR)/equiv)

# The routed netlist of the layout build, unit by unit.
pnr-equiv-units:
	$(call equiv_units_run,$(TOP)-layout-routed,$(PNR_RESULTS)/6_final.v,$(PNR_DIR)/equiv-units)
