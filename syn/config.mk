# =============================================================================
# config.mk : place and route settings for the layout build
# =============================================================================

SYN_DIR := $(dir $(abspath $(lastword $(MAKEFILE_LIST))))

# -----------------------------------------------------------------------------
# Design and inputs
# -----------------------------------------------------------------------------
export PLATFORM            = asap7
export DESIGN_NAME         = pbr_top
export DESIGN_NICKNAME     = pbr_layout

# Netlist from the project's own synthesis, with the RAM wrapper already on
# the register-file macros
export SYNTH_NETLIST_FILES ?= $(error SYNTH_NETLIST_FILES must name the synthesized netlist)
export SDC_FILE            = $(SYN_DIR)layout.sdc

# -----------------------------------------------------------------------------
# Macros
# -----------------------------------------------------------------------------
export ADDITIONAL_LEFS     = $(PLATFORM_DIR)/lef/fakeregfile_128x64.lef
export ADDITIONAL_LIBS     = $(PLATFORM_DIR)/lib/NLDM/fakeregfile_128x64.lib
export MACRO_PLACE_HALO    = 2 2

# Rows stop 6 um short of the pin edges of each macro, to keep cells out of
# the escape of its 212 pins on M4
export MACRO_ROWS_HALO_X   = 6
export MACRO_ROWS_HALO_Y   = 2
export GDS_ALLOW_EMPTY     = fake.*

# -----------------------------------------------------------------------------
# Corners
# -----------------------------------------------------------------------------
export CORNER              = WC
export CORNERS             = WC BC
export WC_LIB_FILES        = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES        = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# -----------------------------------------------------------------------------
# Floorplan and placement
# -----------------------------------------------------------------------------
export CORE_UTILIZATION    ?= 30
export CORE_ASPECT_RATIO   = 1
export CORE_MARGIN         = 2
export PLACE_DENSITY       ?= 0.50

# -----------------------------------------------------------------------------
# Routing
# -----------------------------------------------------------------------------
# Detailed route stops after six passes. On this floorplan the violation
# count levels off near 20,000 by the fifth pass, and the full 64 passes
# would take hours without converging.
export DETAILED_ROUTE_END_ITERATION ?= 6

# -----------------------------------------------------------------------------
# Reset timing
# -----------------------------------------------------------------------------
export PRE_FLOORPLAN_TCL   = $(SYN_DIR)reset_untimed.tcl
export POST_FLOORPLAN_TCL  = $(SYN_DIR)reset_timed.tcl
export POST_FINAL_REPORT_TCL = $(SYN_DIR)signoff_report.tcl
