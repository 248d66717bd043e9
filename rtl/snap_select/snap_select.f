rtl/snap_select/snap_select_pkg.sv
rtl/snap_select/ss_fetch_ctrl_if.sv
rtl/snap_select/ss_entry_wr_if.sv
rtl/snap_select/ss_commit_if.sv
rtl/snap_select/ss_mix_if.sv
rtl/snap_select/ss_salvo_fetch.sv
rtl/snap_select/ss_salvo_tables.sv
rtl/snap_select/ss_take_ctrl.sv
rtl/snap_select/ss_xfade_ctrl.sv
rtl/snap_select/ss_mix_channel.sv
rtl/snap_select/ss_mix_bank.sv
rtl/snap_select/snap_select.sv
