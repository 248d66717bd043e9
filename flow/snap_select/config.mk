# OpenROAD flow scripts design configuration: snap_select on ASAP7 at 300 MHz,
# mapped and timed at the slow corner (WC), synthesized with the slang frontend.
SNAP_SELECT_FLOW_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
SNAP_SELECT_REPO := $(abspath $(SNAP_SELECT_FLOW_DIR)/../..)
SNAP_SELECT_FILE_LIST := $(SNAP_SELECT_REPO)/rtl/snap_select/snap_select.f

export PLATFORM = asap7

export DESIGN_NAME ?= snap_select
export DESIGN_NICKNAME ?= $(DESIGN_NAME)

# The synthesizable sources in compile order; the checkers are not read.
export VERILOG_FILES ?= $(addprefix $(SNAP_SELECT_REPO)/,$(shell sed -e '/^[[:space:]]*\(\/\/\|\#\|$$\)/d' $(SNAP_SELECT_FILE_LIST)))
export SDC_FILE = $(SNAP_SELECT_FLOW_DIR)/constraint.sdc

export SYNTH_HDL_FRONTEND = slang
# Each large unit (every mix channel, crossfade control, the fetch) is mapped
# on its own: ABC's timing-driven passes then reach more slack than on the
# flattened block, for about 6 % more area.
export SYNTH_HIERARCHICAL = 1
# The flow's own ABC run, timed against the SDC clock, maps the logic; the
# generic synth script runs none.
export SYNTH_ARGS = -noabc
# The carry-save trees' full adders are left to ABC as gates instead of
# being mapped onto the library's full-adder cells.
export ADDER_MAP_FILE =

export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
