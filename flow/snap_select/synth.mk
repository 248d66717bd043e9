# make synth: ASAP7 synthesis of snap_select with the OpenROAD flow scripts and
# OpenSTA setup timing at the slow corner, at the defaults and the widest set.
# Outside CI; the flow's files go to SYNTH_WORK_HOME, by default $(BUILD)/synth.
.PHONY: synth
synth:
	SYNTH_WORK_HOME=$${SYNTH_WORK_HOME:-$(BUILD)/synth} bash flow/snap_select/synth.sh
