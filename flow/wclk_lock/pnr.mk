# OpenROAD flow scripts layout of wclk_lock on ASAP7 at 300 MHz: the
# synthesis of config.mk, then floorplan through detailed route and the final
# report, with setup repaired at the slow corner (WC) and hold at the fast
# corner (BC), and both timed at both corners. The clock and I/O delays are
# those of constraint.sdc.
include $(dir $(lastword $(MAKEFILE_LIST)))config.mk

# Floorplan. Synthesis gives 250 um^2 of cells at the defaults, a third of it
# flip-flops; the rest is the adders and compares of the period measurement,
# the averaging and the lock window, whose nets span the block. At 40 % the
# core is a square of about 25 um with 42 pins, and the same 40 % routes
# snap_select's small layouts, of the same kind of logic, with no DRC error; a
# fuller core would save about 100 um^2 only.
export CORE_UTILIZATION = 40
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2

# Placement: no bin fuller than 60 %, which leaves the adder and compare
# logic room to route without spreading the small core out.
export PLACE_DENSITY = 0.60
export GPL_TIMING_DRIVEN = 1
export GPL_ROUTABILITY_DRIVEN = 1

# Timing repair after CTS and after global route works on every violating
# endpoint. Hold is repaired at every corner, so at BC, the fastest, where the
# counters' and the input conditioner's flip-flop to flip-flop paths are the
# shortest; the margins cover the step from global-route estimates to the
# extracted parasitics of the routed block.
export TNS_END_PERCENT = 100
export SETUP_SLACK_MARGIN = 20
export HOLD_SLACK_MARGIN = 20
export SKIP_INCREMENTAL_REPAIR = 0

# Detailed route: the flow's iteration limit, stated so that a change shows.
export DETAILED_ROUTE_END_ITERATION = 64
