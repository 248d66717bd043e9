# OpenROAD flow scripts layout of snap_select on ASAP7 at 300 MHz: the
# synthesis of config.mk, then floorplan through detailed route and the final
# report, with setup repaired at the slow corner (WC) and hold at the fast
# corner (BC), and both timed at both corners. The clock and I/O delays are
# those of constraint.sdc.
include $(dir $(lastword $(MAKEFILE_LIST)))config.mk

# Floorplan. Synthesis gives 8,640 um^2 of cells at the defaults, most of it
# small gates of the carry-save trees and select muxes; the flow's ASAP7 jpeg
# encoder, of about the same size and cell mix, routes at 30 %. At 40 % the
# defaults take a core of about 21,600 um^2 (a 147 um square). Placement and
# timing repair add about 2 % of cell area, and at two outputs global route
# uses under 27 % of any layer, so the tracks have room for the inputs that
# every mix channel reads.
export CORE_UTILIZATION = 40
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2

# Placement: no bin fuller than 60 %, which leaves the multiplier trees room
# to route without spreading the whole core out to the wire-length cost.
export PLACE_DENSITY = 0.60
export GPL_TIMING_DRIVEN = 1
export GPL_ROUTABILITY_DRIVEN = 1

# Timing repair after CTS and after global route works on every violating
# endpoint. Hold is repaired at every corner, so at BC, the fastest; the
# margins cover the step from global-route estimates to the extracted
# parasitics of the routed block.
export TNS_END_PERCENT = 100
export SETUP_SLACK_MARGIN = 20
export HOLD_SLACK_MARGIN = 20
export SKIP_INCREMENTAL_REPAIR = 0

# Detailed route: the flow's iteration limit, stated so that a change shows.
export DETAILED_ROUTE_END_ITERATION = 64
