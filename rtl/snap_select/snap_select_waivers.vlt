`verilator_config
// Lint waivers for snap-select, each with its reason.

// The package serves every unit and checker; a unit test wrapper elaborates
// one unit, which leaves the other units' constants unused there.
lint_off -rule UNUSEDPARAM -file "*/snap_select_pkg.sv" -match "Parameter is not used: '*'"

// The master never writes, so the write-channel inputs carry nothing for it.
lint_off -rule UNUSEDSIGNAL -file "*/ss_salvo_fetch.sv" -match "Signal is not used: 'm_axi_awready'"
lint_off -rule UNUSEDSIGNAL -file "*/ss_salvo_fetch.sv" -match "Signal is not used: 'm_axi_wready'"
lint_off -rule UNUSEDSIGNAL -file "*/ss_salvo_fetch.sv" -match "Signal is not used: 'm_axi_bid'"
lint_off -rule UNUSEDSIGNAL -file "*/ss_salvo_fetch.sv" -match "Signal is not used: 'm_axi_bresp'"
lint_off -rule UNUSEDSIGNAL -file "*/ss_salvo_fetch.sv" -match "Signal is not used: 'm_axi_bvalid'"
// One burst is outstanding, always with ARID 0, so RID tells the master nothing.
lint_off -rule UNUSEDSIGNAL -file "*/ss_salvo_fetch.sv" -match "Signal is not used: 'm_axi_rid'"

// A hard cut (XFADE_LEN = 1) has no non-target weight, so the mix channel
// ignores its weight inputs there.
lint_off -rule UNUSEDSIGNAL -file "*/ss_mix_channel.sv" -match "Signal is not used: 'weight_other'"
// Only bits S and up of the mix channel's pre-shift sum reach out_pcm: the
// lower bits carry into them, and the top bits keep an out-of-range mix from
// wrapping so that the range assertion sees it.
lint_off -rule UNUSEDSIGNAL -file "*/ss_mix_channel.sv" -match "Bits of signal are not used: 'pre_shift_sum'*"

// The take control wrapper sizes the commit bus for one output and ties its
// tables off; take control reads none of them.
lint_off -rule UNUSEDSIGNAL -file "*/ss_commit_if.sv" -match "Signal is not used: 'shadow_entry'"
lint_off -rule UNUSEDSIGNAL -file "*/ss_commit_if.sv" -match "Signal is not used: 'active_entry'"
// The crossfade control wrapper drives shadow_valid, which crossfade control
// does not read: the commit it receives already implies a valid shadow.
lint_off -rule UNUSEDSIGNAL -file "*/ss_commit_if.sv" -match "Signal is not used: 'shadow_valid'"
// The tables wrapper has no take control: nothing there drives or reads the
// pending flag, which only take control and crossfade control use.
lint_off -rule UNUSEDSIGNAL -file "*/ss_commit_if.sv" -match "Signal is not driven, nor used: 'pending'"
