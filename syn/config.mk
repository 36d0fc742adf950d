# -----------------------------------------------------------------------------
# config.mk : layout build settings for the OpenROAD flow on ASAP7
# -----------------------------------------------------------------------------

# The caller gives SYNTH_NETLIST_FILES, the synthesized netlist of the layout
# build (4 ports, 2 banks, 16 ways, 16 MSHRs, 32 sets per bank).
ifeq ($(strip $(SYNTH_NETLIST_FILES)),)
$(error SYNTH_NETLIST_FILES must name the layout netlist)
endif

# -----------------------------------------------------------------------------
# Design
# -----------------------------------------------------------------------------
export PLATFORM            = asap7
export DESIGN_NAME         = iv_l2
export DESIGN_NICKNAME     = iv_l2_layout
export VERILOG_FILES       = $(SYNTH_NETLIST_FILES)
export SDC_FILE            = $(DESIGN_DIR)/iv_l2.sdc

# -----------------------------------------------------------------------------
# Macros
# -----------------------------------------------------------------------------
IV_MACROS                  = $(basename $(notdir $(wildcard $(DESIGN_DIR)/../rtl/common/macros/fake*.sv)))
export ADDITIONAL_LEFS     = $(foreach macro,$(IV_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS     = $(foreach macro,$(IV_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY     = fake.*

# Halo in um on each side, as the RAM wrappers assume when they pick a tiling.
export MACRO_PLACE_HALO    = 2 2

# -----------------------------------------------------------------------------
# Corners
# -----------------------------------------------------------------------------
export CORNER               = WC
export CORNERS              = WC BC
export WC_LIB_FILES         = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES         = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# -----------------------------------------------------------------------------
# Floorplan and placement
# -----------------------------------------------------------------------------
# At 40 % the standard cells take about 34 % of the core beside the 184 macros,
# and the placer's routing estimate stays under its target.
export CORE_UTILIZATION     = 40
export CORE_ASPECT_RATIO    = 1
export CORE_MARGIN          = 2
export PLACE_DENSITY        = 0.60

# -----------------------------------------------------------------------------
# Hierarchy
# -----------------------------------------------------------------------------
# The banks come from synthesis as modules of their own and stay so through
# the layout, so that the routed netlist can be proved bank by bank.
export OPENROAD_HIERARCHICAL = 1

# -----------------------------------------------------------------------------
# Design repair
# -----------------------------------------------------------------------------
# Slew and capacitance are repaired to 80 % of their limits, because the
# routed wires can load a net more than the estimates of the last repair. With
# no margin the layout ended with one net over its slew limit.
export SLEW_MARGIN          = 20
export CAP_MARGIN           = 20

# Hold is repaired to 30 ps in hand (the check itself stays at 0), because the
# extracted wires of the routed layout are faster at the fast corner than the
# estimates of the last repair, by up to about 22 ps on the input paths into
# the ports and on the memory read-data paths.
export HOLD_SLACK_MARGIN    = 30

# -----------------------------------------------------------------------------
# Hooks
# -----------------------------------------------------------------------------
# The reset paths are cut in the constraints until the reset net is buffered.
# The flow's finish target does not run the timing repair after placement, so
# its hook acts only when that step is run on its own. In the full flow the
# reset paths are timed from the clock tree on, and from there the input and
# output delays count from a register on the tree (pre_cts.tcl).
export PRE_REPAIR_TIMING_POST_PLACE_TCL = $(DESIGN_DIR)/time_reset.tcl
export PRE_CTS_TCL                      = $(DESIGN_DIR)/pre_cts.tcl

# The final report gives the worst over both corners, so each corner's slacks
# and worst paths are written again to 6_corners.rpt. The same hook writes the
# unrouted nets and the nets over their limits to 6_checks.rpt, and the worst
# paths to the outputs and from the inputs of each corner to 6_ports.rpt.
export POST_FINAL_REPORT_TCL            = $(DESIGN_DIR)/corner_report.tcl
