# Proof of wclk_lock's guarantees at the top level with any enable and
# reset, at the fastest free-run rate that the slowest legal clock gives
# (50 MHz against 192 kHz: 260 clocks): the state, status and error rules
# with any word clock at two sets of counts, and the tick timing (gap
# bounds, spacing, first tick) with no word clock, in free run. The tick
# timing with a word clock is not proved here: the harness's invariants for
# LOCKED are not yet inductive at a depth the solver finishes.
[tasks]
state_l1 state l1
state_l2 state l2
ticks_free ticks free l1

[options]
mode prove
depth 4
timeout 1200

[engines]
smtbmc yices

[script]
--pycode-begin--
counts = "-G LOCK_COUNT=1 -G LOSS_COUNT=1 -G TOLERANCE=1 -G GLITCH_LEN=1" if "l1" in tags else \
         "-G LOCK_COUNT=2 -G LOSS_COUNT=2 -G TOLERANCE=128 -G GLITCH_LEN=2"
free = " -G NO_WORD_CLOCK=1" if "free" in tags else ""
output(f"read_slang -G CLK_FREQ_HZ=50000000 -G NOMINAL_RATE_HZ=192000 -G PERIOD_W=16 {counts}{free}"
       " --top formal_wclk_lock sync_2ff.sv wclk_lock_pkg.sv wl_edge_if.sv wl_meas_if.sv"
       " wl_tick_if.sv wl_input_cond.sv wl_period_meas.sv wl_lock_fsm.sv wl_tick_gen.sv"
       " wl_rate_class.sv wclk_lock.sv formal_wclk_lock.sv")
output("prep -top formal_wclk_lock")
# The state tasks prove the state, status and error rules with the
# invariants they need; the tick tasks prove the tick timing with theirs.
tick_timing = "c:p_tick_one_clock c:p_tick_spacing c:p_first_tick_* c:p_tick_gap"
state_helpers = ("c:h_origin_legal c:h_acquire_origin c:h_average_range c:h_average_in_use"
                 " c:h_period_range c:h_rise_level c:h_fall_level c:h_glitch_ends_run")
output(f"select -set tick_timing {tick_timing}")
output(f"select -set state_helpers {state_helpers}")
if "state" in tags:
    output("chformal -assert -remove c:h_* @state_helpers %d @tick_timing")
else:
    output("chformal -assert -remove c:p_* @tick_timing %d")
--pycode-end--

[files]
../../../rtl/common/sync_2ff.sv
../../../rtl/wclk_lock/wclk_lock_pkg.sv
../../../rtl/wclk_lock/wl_edge_if.sv
../../../rtl/wclk_lock/wl_meas_if.sv
../../../rtl/wclk_lock/wl_tick_if.sv
../../../rtl/wclk_lock/wl_input_cond.sv
../../../rtl/wclk_lock/wl_period_meas.sv
../../../rtl/wclk_lock/wl_lock_fsm.sv
../../../rtl/wclk_lock/wl_tick_gen.sv
../../../rtl/wclk_lock/wl_rate_class.sv
../../../rtl/wclk_lock/wclk_lock.sv
formal_wclk_lock.sv
