# =============================================================================
# config.mk : place and route settings of one layout unit
# =============================================================================

SYN_DIR := $(dir $(abspath $(lastword $(MAKEFILE_LIST))))

# -----------------------------------------------------------------------------
# Design and inputs
# -----------------------------------------------------------------------------
UNIT ?= $(error UNIT must name the layout unit)

export PLATFORM            = asap7
export DESIGN_NAME         = $(UNIT)
export DESIGN_NICKNAME     = pbr_layout
export FLOW_VARIANT        = $(UNIT)

# Netlist of the unit and the modules below it, cut from the project's own
# synthesis with the RAM wrapper already on the register-file macros
export SYNTH_NETLIST_FILES ?= $(error SYNTH_NETLIST_FILES must name the unit netlist)
export SDC_FILE            = $(SYN_DIR)layout.sdc

# Commit group borders and their generated arrivals, which the constraints
# read by these names because the flow runs a copy of them
export PORT_BORDERS        = $(SYN_DIR)port_borders.txt
export PORT_BUDGETS        = $(SYN_DIR)port_budgets.txt

# Generated port clock latency of each unit, and the report after the tree
# that it is generated from
export PORT_LATENCY        = $(SYN_DIR)port_latency.txt
export POST_CTS_TCL        = $(SYN_DIR)clock_insertion.tcl

# -----------------------------------------------------------------------------
# Macros
# -----------------------------------------------------------------------------
export ADDITIONAL_LEFS     = $(PLATFORM_DIR)/lef/fakeregfile_64x64.lef \
                             $(PLATFORM_DIR)/lef/fakeregfile_128x64.lef
export ADDITIONAL_LIBS     = $(PLATFORM_DIR)/lib/NLDM/fakeregfile_64x64.lib \
                             $(PLATFORM_DIR)/lib/NLDM/fakeregfile_128x64.lib
# The macro placer keeps the horizontal halo clear in front of the pin edge
# only, so each register file gets a 10 um channel for its 208 signal pins.
# With 2 um, two facing 128-word macros left 4 um for 424 pins and thousands
# of faults.
export MACRO_PLACE_HALO    = 10 2

# Rows stop 6 um short of the pin edges of each macro, to keep cells out of
# the escape of its pins on M4
export MACRO_ROWS_HALO_X   = 6
export MACRO_ROWS_HALO_Y   = 2
export GDS_ALLOW_EMPTY     = fake.*

# Macro pin columns are set on the M5 tracks after placement
export POST_MACRO_PLACE_TCL = $(SYN_DIR)macro_align.tcl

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

# Hold is repaired to a 20 ps margin, because detailed route takes some of
# the slack that repair leaves. The pair table lost 8 ps that way, and the
# audit unit ended at -1.1 ps at BC with no margin.
export HOLD_SLACK_MARGIN   = 20

# pbr_static_check ended at -3.6 ps of hold at BC on a registered output
# (result.data) with the 20 ps margin, so it repairs to 40 ps
ifeq ($(UNIT),pbr_static_check)
export HOLD_SLACK_MARGIN   = 40
endif

# The order book's clock tree comes out about 90 ps earlier than its port
# latency, so the hold check of its outputs at BC asks for about half that
# much more. With the 20 ps margin the cost outputs ended 9.0 ps short,
# because detailed route took up to 53 ps off the hold slack that repair
# after global route had left there, so the book repairs to 80 ps.
ifeq ($(UNIT),pbr_order_book)
export HOLD_SLACK_MARGIN   = 80
endif

# The pair table's 576 macros spread its 62,000 cells over a 684 um core, and
# paths from the macro rows to the bucket view crossed it in buffer chains
# (-453 ps after global route at 0.50), so its cells are placed denser
ifeq ($(UNIT),pbr_pair_table)
export PLACE_DENSITY       = 0.65
endif

# pbr_verdict passes the op and verdict records through 2,852 ports, which
# need a longer die edge than its 6,000 cells give at 30% utilization
ifeq ($(UNIT),pbr_verdict)
export CORE_UTILIZATION    = 20
endif

# -----------------------------------------------------------------------------
# Reset timing
# -----------------------------------------------------------------------------
export PRE_FLOORPLAN_TCL   = $(SYN_DIR)reset_untimed.tcl
export POST_FLOORPLAN_TCL  = $(SYN_DIR)reset_timed.tcl
export POST_FINAL_REPORT_TCL = $(SYN_DIR)signoff_report.tcl
