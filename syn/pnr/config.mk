# ============================================================================
# config.mk : layout of one unit of the two-PU 8x8 build on ASAP7
# ============================================================================

# make -C $FLOW_HOME DESIGN_CONFIG=<repo>/syn/pnr/config.mk PNR_UNIT=<module> ...
# The Makefile's pnr-<unit> targets run it, after the unit's RTLIL has been
# taken from the elaboration of the layout top (syn/pnr/unit.tcl).

include $(abspath $(dir $(DESIGN_CONFIG))/../common.mk)

export DESIGN_NAME          = $(PNR_UNIT)
export DESIGN_NICKNAME      = $(PNR_UNIT)

export PNR_HIER_DIR         ?= $(abspath $(WORK_HOME)/../hier)
export PNR_MACROS           = $(SYN_MACROS)

# The unit arrives flat, with its child units cut out
export SYNTH_HIERARCHICAL   = 0

# ----------------------------------------------------------------------------
# Floorplan and placement
# ----------------------------------------------------------------------------

export CORE_UTILIZATION     ?= 40
export PLACE_DENSITY        ?= 0.60

# ----------------------------------------------------------------------------
# Timing repair
# ----------------------------------------------------------------------------

# Hold is repaired after CTS and after global route to 20 ps above zero, so
# that the change from estimated to extracted parasitics does not leave a
# path just below zero.
export HOLD_SLACK_MARGIN    ?= 20

# The hold buffers of a unit with many inputs pass the repair's default cap
# (syn/pnr/repair.tcl).
export PNR_HOLD_BUFFER_PERCENT ?= 100
export PRE_CTS_TCL          = $(abspath $(dir $(DESIGN_CONFIG)))/repair.tcl
export PRE_GLOBAL_ROUTE_TCL = $(abspath $(dir $(DESIGN_CONFIG)))/repair.tcl

# ----------------------------------------------------------------------------
# Reports
# ----------------------------------------------------------------------------

# Slack per corner, routing and port delays after extraction
export POST_FINAL_REPORT_TCL = $(abspath $(dir $(DESIGN_CONFIG)))/final.tcl
