# ============================================================================
# config.mk : ASAP7 layout settings of lyr_pmc
# ============================================================================

PNR_HOME := $(patsubst %/,%,$(dir $(abspath $(lastword $(MAKEFILE_LIST)))))
REPO_HOME := $(patsubst %/,%,$(dir $(PNR_HOME)))

# ----------------------------------------------------------------------------
# Design
# ----------------------------------------------------------------------------
export PLATFORM         = asap7
export DESIGN_NAME      = lyr_pmc
export DESIGN_NICKNAME  = lyr_pmc
export VERILOG_FILES    = $(SYNTH_NETLIST_FILES)
export SDC_FILE         = $(REPO_HOME)/syn/lyr_pmc.sdc

# ----------------------------------------------------------------------------
# RAM macros
# ----------------------------------------------------------------------------
MACROS                  = fakeram7_256x32 fakeram7_128x64
export ADDITIONAL_LEFS  = $(foreach m,$(MACROS),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS  = $(foreach m,$(MACROS),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY  = fake.*

# ----------------------------------------------------------------------------
# Corners
# ----------------------------------------------------------------------------
# The macros have one Liberty view, so both corners read it.
export CORNER           = WC
export CORNERS          = WC BC
export WC_LIB_FILES     = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES     = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# ----------------------------------------------------------------------------
# Floorplan and placement
# ----------------------------------------------------------------------------
export CORE_UTILIZATION = 45
export PLACE_DENSITY    = 0.60

# ----------------------------------------------------------------------------
# Timing repair
# ----------------------------------------------------------------------------
# Hold is repaired 15 ps past zero, because the estimate that steers the
# repair reads a few ps more hold slack than extraction of the routed wires.
export HOLD_SLACK_MARGIN = 15

# ----------------------------------------------------------------------------
# Reports
# ----------------------------------------------------------------------------
export POST_FINAL_REPORT_TCL = $(PNR_HOME)/corner_report.tcl
