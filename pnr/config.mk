# Layout settings of both tops for the OpenROAD flow scripts
export PLATFORM         = asap7
export DESIGN_NAME     ?= ous_1r
export DESIGN_NICKNAME  = $(DESIGN_NAME)

# Netlist from the project's own synthesis, constraints from syn/
export PROJECT_HOME    := $(realpath $(dir $(lastword $(MAKEFILE_LIST)))/..)
export SDC_FILE         = $(PROJECT_HOME)/syn/ous.sdc
export SYNTH_NETLIST_FILES = $(WORK_HOME)/synth/$(DESIGN_NAME).v

# Slow corner for the build, both corners for timing
export CORNER           = WC
export CORNERS          = WC BC
export WC_LIB_FILES     = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES     = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# RAM macros behind rtl/ous_ram_1p.v and rtl/ous_ram_1r1w.v
export ADDITIONAL_LEFS  = $(PLATFORM_DIR)/lef/fakeram7_256x32.lef \
                          $(PLATFORM_DIR)/lef/fakeregfile_64x64.lef
export ADDITIONAL_LIBS  = $(PLATFORM_DIR)/lib/NLDM/fakeram7_256x32.lib \
                          $(PLATFORM_DIR)/lib/NLDM/fakeregfile_64x64.lib
export MACRO_PLACE_HALO = 2 2

# The fake macros have no layout, so the merge leaves them empty
export GDS_ALLOW_EMPTY  = fake.*

# Floorplan and placement
export CORE_UTILIZATION = 45
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN      = 2
export PLACE_DENSITY    = 0.55

# Hold is repaired to 10 ps on the estimated wires, because the extracted
# wires of the routed design can take a few picoseconds back
export HOLD_SLACK_MARGIN = 10

# The synchronized reset is timed once the placer has buffered it, and its
# assertion through the clear arcs in every step from then on
export PRE_CTS_TCL      = $(PROJECT_HOME)/pnr/time_resets.tcl
export PRE_GLOBAL_ROUTE_TCL = $(PROJECT_HOME)/pnr/reset_arcs.tcl
export PRE_DETAIL_ROUTE_TCL = $(PROJECT_HOME)/pnr/reset_arcs.tcl
export PRE_FILLCELL_TCL = $(PROJECT_HOME)/pnr/reset_arcs.tcl
export PRE_DENSITY_FILL_TCL = $(PROJECT_HOME)/pnr/reset_arcs.tcl
export PRE_FINAL_REPORT_TCL = $(PROJECT_HOME)/pnr/reset_arcs.tcl

# Slack by corner and routed nets for scripts/pnr_report.py
export POST_FINAL_REPORT_TCL = $(PROJECT_HOME)/pnr/corner_report.tcl
