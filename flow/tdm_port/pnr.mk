# OpenROAD flow scripts layout of one tdm_port top (tdm_rx or tdm_tx, chosen
# by the caller's DESIGN_NAME) on ASAP7 at 300 MHz: the synthesis of
# config.mk, then floorplan through detailed route and the final report, with
# setup repaired at the slow corner (WC) and hold at the fast corner (BC), and
# both timed at both corners. The clock and I/O delays are those of
# constraint.sdc.
include $(dir $(lastword $(MAKEFILE_LIST)))config.mk

# Floorplan. Synthesis gives 307 um^2 of cells for tdm_rx and 352 um^2 for
# tdm_tx at the defaults, half of it flip-flops (the slot buffer and the
# frame register or load register). At 40 % the core is a square of about
# 28 um (rx) or 30 um (tx); its edge of some 110 um carries the 200-odd pins
# of rx_pcm or tx_pcm at about 0.5 um each, ten M4 or M5 tracks, so the pins
# and the wide registers behind them do not crowd one side. The same 40 %
# routes snap_select's small layouts with no DRC error; a fuller core would
# save a few hundred um^2 only.
export CORE_UTILIZATION = 40
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2

# Placement: no bin fuller than 60 %, so that the registers that load from or
# drive the pins can sit near them and the hold buffers of the shift paths
# still find room next to their flip-flops.
export PLACE_DENSITY = 0.60
export GPL_TIMING_DRIVEN = 1
export GPL_ROUTABILITY_DRIVEN = 1

# Timing repair after CTS and after global route works on every violating
# endpoint. Hold is repaired at every corner, so at BC, the fastest, where the
# shift registers' flip-flop to flip-flop paths are the shortest; the margins
# cover the step from global-route estimates to the extracted parasitics of
# the routed block.
export TNS_END_PERCENT = 100
export SETUP_SLACK_MARGIN = 20
export HOLD_SLACK_MARGIN = 20
export SKIP_INCREMENTAL_REPAIR = 0

# Detailed route: the flow's iteration limit, stated so that a change shows.
export DETAILED_ROUTE_END_ITERATION = 64
