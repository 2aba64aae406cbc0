# OpenROAD flow settings for the ASAP7 placement and routing of one Rialto-NPU unit
# (make pnr, through syn/run_pnr.sh). The sources, defines, memory macros, corners and
# synthesis settings are those of syn/config.mk, included here unchanged; this file adds
# the layout settings and the layout constraints. Every setting below that is not the
# flow's or the platform's default says why.
# Used as make -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=syn/pnr.mk RI_UNIT=<unit> RI_CONFIG=1.
include $(dir $(lastword $(MAKEFILE_LIST)))config.mk

# One constraint file for every unit, the resets timed (syn/ri_unit_pnr.sdc says why);
# it creates the APB clock of the one unit that has an APB port.
export SDC_FILE = $(RI_ROOT)/syn/ri_unit_pnr.sdc

# Floorplan: the core is sized from the cell area (macros included) at CORE_UTILIZATION
# percent, square, 2 um from the die edge on every side. The flow has no default. 40%
# leaves room for what the layout adds to the synthesized cells (port, hold and timing
# repair buffers, the clock tree, tap cells: 2 to 11% more cell area on the units routed
# so far) and for the router to reach the pins of the densest logic. A unit that needs other
# room sets RI_UTIL_<unit> with its reason.
RI_UTIL_DEFAULT = 40
# The scratchpad is 8 fakeram7_2048x39 macros (20.3 x 166.6 um each, 27,100 um2, 90% of
# the unit's area) and about 3,000 um2 of cells. The detailed router's memory grows with
# the die area; at 50% the core is 246 um wide and the eight macros fit with their halos.
# The unit has not been routed to the end: global route has no overflow, but the detailed
# router's first pass had 6,600 violations and used 12.5 GB at 60% of its nets.
RI_UTIL_spm     = 50
export CORE_UTILIZATION  = $(or $(RI_UTIL_$(RI_UNIT)),$(RI_UTIL_DEFAULT))
# 2 um (the flow's default is 1): room between the pins on the die edge and the first
# cells, for the port buffers' wires.
export CORE_MARGIN       = 2

# Placement density: the platform's 0.60 is kept (PLACE_DENSITY is not set here).

# Corners: syn/config.mk sets CORNERS = WC BC with the platform's NLDM Liberty and the
# macros' Liberty at both; every timing step of the flow (placement, clock tree, timing
# repair, global route, the final report) times both, the slow WC corner for setup and the
# fast BC corner for hold. run_pnr.sh checks the finish report's worst setup and hold
# paths over both corners.

# Hold repair: the flow repairs hold (and setup) after the clock tree and again after
# global route, at every corner. A 20 ps margin: the repair works from placement and
# global-route parasitics, and the final report times the extracted routed wires, which
# can take a few picoseconds from a path that the repair left at zero slack.
export HOLD_SLACK_MARGIN = 20
# The repair's buffer allowance: 50% of the instances instead of the resizer's 20%
# (syn/pnr_repair.tcl says why), before the clock-tree and the global-route repair.
export PRE_CTS_TCL          = $(RI_ROOT)/syn/pnr_repair.tcl
export PRE_GLOBAL_ROUTE_TCL = $(RI_ROOT)/syn/pnr_repair.tcl
