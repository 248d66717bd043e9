"""cocotb tests of wclk_lock for cases the other tests leave open, with every bound checker:
WclkBench compares every tick, status change and error pulse with the model, and each test
checks what the specification states for its case from the stimulus alone.
"""

from __future__ import annotations

import cocotb

from wclk_env import WclkBench, check, params_from_env
from wclk_stimulus import sample_edge, start_scenario, to_ps

# The parameter set the runner built (WCLK_LOCK_PARAMS).
PARAMS = params_from_env()
# Clocks between the end of a short run at the pin and its err_glitch pulse: the
# synchronizer's second flop, the filter's registered glitch pulse and the registered output.
GLITCH_DELAY = 3


@cocotb.test()
async def glitch_bursts(dut):
    """Runs of 1 .. GLITCH_LEN - 1 samples of the other level one or two samples apart, in
    the low phase (rising-edge mode, the pin low) and in the high phase (falling-edge mode,
    the pin high): each run is one glitch, one err_glitch pulse of one clock, and none is an
    edge, so the block stays in FREERUN."""
    params = PARAMS
    if params.glitch_len < 2:
        raise AssertionError(f"GLITCH_LEN {params.glitch_len}: the filter reports no glitch; choose another set")
    bench = WclkBench(dut, params)
    await bench.start()
    widths = list(range(1, params.glitch_len))
    for falling in (False, True):
        scenario = start_scenario(params, falling=falling)
        # After reset the filter level is 0: with the pin high it rises GLITCH_LEN + 2
        # clocks after reset, an edge of the inactive kind in falling-edge mode.
        at = 200.5
        ends = []
        for gap in (1, 2, 1):
            for width in widths:
                scenario.wave.glitch(at, width)
                ends.append(at + width)
                at += width + gap
            at += 3 * params.glitch_len + 40
        scenario.end = int(at) + 100
        mode = "falling" if falling else "rising"
        _, observed = await bench.run(scenario, f"glitch bursts, {mode}-edge mode")
        pulses = observed.pulses["err_glitch"]
        expected = [int(edge) + GLITCH_DELAY for edge in sample_edge(to_ps(ends))]
        check(pulses == expected, f"{mode}: err_glitch in cycles {pulses}, the runs end for {expected}")
        check(
            all(width == 1 for width in observed.pulse_widths["err_glitch"]),
            f"{mode}: err_glitch pulses {observed.pulse_widths['err_glitch']} clocks wide",
        )
        states = {value for _, value in observed.outputs["lock_state"]}
        check(states <= {0, 1}, f"{mode}: lock_state took {sorted(states)}, only OFF and FREERUN are due")
