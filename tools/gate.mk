# -----------------------------------------------------------------------------
# gate.mk : gate-level simulation of the layout netlist
# -----------------------------------------------------------------------------

GATE_DIR       ?= $(BUILD_DIR)/gate
GATE_NETLIST   ?= $(SYN_DIR)/layout/netlist.v
GATE_CELL_DIR  := $(ASAP7_DIR)/verilog/stdcell
GATE_CELLS     := $(sort $(wildcard $(GATE_CELL_DIR)/*RVT*.v)) $(wildcard $(GATE_CELL_DIR)/empty.v)
GATE_FILES     := $(GATE_DIR)/gate.f
GATE_TIMEOUT   ?= 3600

# Timing checks and paths are off: the cell models run as zero-delay logic.
# Four-state from time 0, so every register and macro word starts unknown.
GATE_SIM       := poppy sim --timescale 1ns/1ps
GATE_BENCH     := rtl/iv_pkg.sv dv/gate/tb_gate_reset.sv
GATE_BENCH_TOP := tb_gate_reset

.PHONY: gate-sim gate-sim-run gate-files gate-reset gate-top gate-reset-fault

# synthesis of the layout build, then both gate-level jobs
gate-sim: synth-layout
	$(MAKE) --no-print-directory gate-sim-run

# both jobs on the last layout netlist; the second runs when the first fails
gate-sim-run:
	@status=0; \
	$(MAKE) --no-print-directory gate-reset || status=1; \
	$(MAKE) --no-print-directory gate-top || status=1; \
	if [ $$status -eq 0 ]; then echo "PASS gate-sim"; else echo "FAIL gate-sim"; fi; \
	exit $$status

# cell models, the project's macro models and the netlist, in one list
gate-files:
	@test -s $(GATE_NETLIST) || { echo "FAIL gate-sim: no layout netlist, run make synth-layout"; exit 1; }
	@test "$(words $(GATE_CELLS))" -eq 6 \
	  || { echo "FAIL gate-sim: cell models missing in $(GATE_CELL_DIR)"; exit 1; }
	@mkdir -p $(GATE_DIR)
	@{ echo "-nospecify"; \
	   for file in $(GATE_CELLS); do echo $$file; done; \
	   echo "-f rtl/common/macros/macros.f"; \
	   echo "$(abspath $(GATE_NETLIST))"; } > $(GATE_FILES)

# $(1) name  $(2) file list  $(3) folder
define gate_reset_run
	@rm -rf $(3) && mkdir -p $(3)
	@echo "gate-level reset test $(1) in $(3)"
	@code=0; /usr/bin/time -f "wall %e s, peak %M kB" -o $(3)/sim.time \
	  timeout $(GATE_TIMEOUT) $(GATE_SIM) -f $(2) $(GATE_BENCH) --top $(GATE_BENCH_TOP) \
	  > $(3)/sim.log 2>&1 || code=$$?; \
	echo "simulator exit $$code" > $(3)/exit.txt; \
	cat $(3)/sim.time
endef

# Passes on exit 0, the bench's pass line and no error report.
gate-reset: gate-files
	$(call gate_reset_run,netlist,$(GATE_FILES),$(GATE_DIR)/reset)
	@grep -E "^(GATE_RESET|ERROR|Error|error|FATAL|Fatal)" $(GATE_DIR)/reset/sim.log | head -20 || true
	@if grep -qx "simulator exit 0" $(GATE_DIR)/reset/exit.txt \
	   && grep -q "^GATE_RESET PASS" $(GATE_DIR)/reset/sim.log \
	   && ! grep -qE "^(ERROR|Error|FATAL|Fatal)" $(GATE_DIR)/reset/sim.log; then \
	  echo "PASS gate-reset"; \
	else cat $(GATE_DIR)/reset/exit.txt; echo "FAIL gate-reset"; exit 1; fi

# one top-level cocotb test; the netlist has no bound checkers
gate-top: gate-files
	python3 dv/run_top.py --build-dir $(GATE_DIR)/top --list gate --backend gate --jobs 1 \
	  --timeout $(GATE_TIMEOUT) --file-list $(GATE_FILES)

# The reset test must fail on a copy of the netlist where the register
# behind irq holds its value through reset.
gate-reset-fault: gate-files
	@mkdir -p $(GATE_DIR)/fault
	python3 dv/gate/hold_register.py $(GATE_NETLIST) irq $(GATE_DIR)/fault/netlist.v
	@sed 's|^$(abspath $(GATE_NETLIST))$$|$(abspath $(GATE_DIR)/fault/netlist.v)|' $(GATE_FILES) \
	  > $(GATE_DIR)/fault/gate.f
	@grep -q "fault/netlist.v" $(GATE_DIR)/fault/gate.f || { echo "FAIL gate-reset-fault: list"; exit 1; }
	$(call gate_reset_run,fault,$(GATE_DIR)/fault/gate.f,$(GATE_DIR)/fault/run)
	@grep -E "^(GATE_RESET|ERROR|Error|error|FATAL|Fatal)" $(GATE_DIR)/fault/run/sim.log | head -20 || true
	@if grep -q "^GATE_RESET FAIL" $(GATE_DIR)/fault/run/sim.log \
	   && grep -qE "irq is" $(GATE_DIR)/fault/run/sim.log; then \
	  echo "PASS gate-reset-fault: the reset test caught the held register"; \
	else echo "FAIL gate-reset-fault: the reset test missed the held register"; exit 1; fi
