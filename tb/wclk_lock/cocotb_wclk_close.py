"""Directed cocotb tests of wclk_lock: a spurious edge a few clocks after an accepted edge in
LOCKED, right after a lower period has moved the average (and with it the window half-width)
down. The rejected edge ends the tracking of the window close by the flywheel while the window
registers may still follow the previous average; each case checks the close that follows, and
the tick gaps of LOCKED, against the specification's guarantees computed here from the
stimulus.

Reach of the offsets: two active edges of the filtered level are separated by a transition to
the other level, and each transition takes GLITCH_LEN consecutive samples, so a spurious edge
comes at least 2 * GLITCH_LEN clocks after the edge before it. An offset of 1 is unreachable at
every GLITCH_LEN; 2 and 3 only at GLITCH_LEN 1, where the cases below sweep 2, 3 and 4; the
other parameter sets run the nearest offsets they allow.

The model does not define the flywheel's countdown before the fourth cycle after a reference
(nor does the specification): a case whose spurious edge comes earlier is compared with the
model up to that edge, and after it with the specification's guarantees only.
"""

from __future__ import annotations

import cocotb
from cocotb.triggers import RisingEdge

from wclk_env import Observed, WclkBench, check, compare, params_from_env, state_at
from wclk_model import (
    AVG_SHIFT,
    FRAC_W,
    TOL_SHIFT,
    WINDOW_MARGIN,
    ModelUndefined,
    State,
    Stimulus,
    WclkModel,
)
from wclk_stimulus import sample_edge, start_scenario

PARAMS = params_from_env()
GLITCH = PARAMS.glitch_len
# The nearest spurious edge after an edge of the filtered level.
NEAREST_OFFSET = 2 * GLITCH
# The specification defines the flywheel's countdown from this cycle after a reference on.
TRACKED_FROM = 4
# Accepted edges at the lock period after the lock edge, before the period step.
LOCKED_EDGES = 3
# First word-clock edge, half a clock off the clock edges.
FIRST_EDGE = 400.5


def half_width(a_int: int) -> int:
    """W of the specification's tolerance window."""
    return WINDOW_MARGIN + ((a_int * PARAMS.tolerance) >> TOL_SHIFT)


def lock_period() -> int:
    """The whole period near 48 kHz at which W steps: W(M0) = W(M0 - 1) + 1, so that the first
    lower period, which takes A_int to M0 - 1, also lowers W."""
    step = round(PARAMS.clocks(48_000) * PARAMS.tolerance / (1 << TOL_SHIFT))
    return -(-(step << TOL_SHIFT) // PARAMS.tolerance)


def spec_average(periods: list[int]) -> int:
    """A after a seed with the first period and an update with each of the others."""
    state = periods[0] << (FRAC_W + AVG_SHIFT)
    for period in periods[1:]:
        state = state - (state >> AVG_SHIFT) + (period << FRAC_W)
    return state >> AVG_SHIFT


def seen(edge_ps: int) -> int:
    """The cycle in which the glitch filter shows an edge: p + GLITCH_LEN + 1."""
    return int(sample_edge([edge_ps])[0]) + GLITCH + 1


class CloseBench(WclkBench):
    """WclkBench with a run compared with the model only up to a cycle, for the stimuli that
    the model leaves undefined after it; the design runs the whole stimulus."""

    async def run_partial(self, scenario, model_end: int, name: str) -> tuple:
        if not self.started:
            await self.start()
        stimulus = scenario.stimulus()
        prefix = Stimulus(
            stimulus.toggles_ps, stimulus.clk_period_ps, model_end, stimulus.initial_level, stimulus.controls
        )
        trace = WclkModel(self.params).run(prefix)
        observed = Observed()
        play_errors: list[str] = []
        await self.play(stimulus, observed, self._record_ticks(observed), play_errors)
        before = Observed(
            ticks=[tick for tick in observed.ticks if tick < model_end],
            outputs={key: [c for c in values if c[0] < model_end] for key, values in observed.outputs.items()},
            pulses={key: [c for c in values if c < model_end] for key, values in observed.pulses.items()},
            pulse_widths=observed.pulse_widths,
        )
        errors = play_errors + compare(trace, before, model_end)
        expected_ticks = [tick for tick in trace.ticks if tick < model_end]
        if before.ticks != expected_ticks:
            wrong = sorted(set(before.ticks) ^ set(expected_ticks))
            errors.append(f"ticks before cycle {model_end} differ from the model's in cycles {wrong[:6]}")
        if errors:
            raise AssertionError(
                f"{name}: {len(errors)} mismatches with the model before cycle {model_end} ({self.params}):\n  "
                + "\n  ".join(errors)
            )
        self.log.info("%s: compared with the model up to cycle %d of %d", name, model_end, stimulus.end)
        return trace, observed

    async def _record_ticks(self, observed: Observed) -> None:
        while True:
            await RisingEdge(self.dut.sample_tick)
            cycle = self.cycle_now()
            self._read_status(observed.outputs, cycle, ("period", "rate"))
            observed.ticks.append(cycle)


async def spurious_after_step(dut, name: str, offset: int, step: int, base: int, after: str) -> None:
    """Lock at a whole period base, lower it by step for one accepted edge k (the average, and
    W where base is lock_period(), drop there), add a spurious edge offset clocks after k and
    then either stop the word clock ("stop") or give its next edge one clock past the close
    of the specification ("late")."""
    params = PARAMS
    check(offset >= NEAREST_OFFSET, f"offset {offset} below the nearest spurious edge {NEAREST_OFFSET}")
    scenario = start_scenario(params)
    wave = scenario.wave
    count = params.lock_count + 2 + LOCKED_EDGES
    edges_ps = list(wave.clock(FIRST_EDGE, float(base), count).tolist())
    lowered = base - step
    k_at = FIRST_EDGE + (count - 1) * base + lowered
    edges_ps += wave.clock(k_at, float(lowered), 1).tolist()
    # The spurious edge: the pin drops for GLITCH_LEN clocks inside the high phase of edge k
    # and rises again offset clocks after edge k's rise as the filter shows them.
    wave.glitch(k_at + GLITCH + (offset - NEAREST_OFFSET), float(GLITCH))

    # The specification's values after edge k's update.
    average = spec_average([base] * (count - 1) + [lowered])
    a_int = average >> FRAC_W
    w_new = half_width(a_int)
    w_old = half_width(base)
    k_seen = seen(edges_ps[-1])
    k_tick = k_seen + 1
    spurious_seen = k_seen + offset
    close = k_seen + a_int + w_new
    late_ps = None
    if after == "late":
        late_at = k_at + a_int + w_new + 1
        late_ps = int(wave.clock(late_at, float(lowered), 4)[0])
        scenario.end = seen(late_ps) + 4 * lowered
    else:
        scenario.end = close + 2 * a_int
    dut._log.info(
        "%s: period %d then %d; A_int %d -> %d, W %d -> %d; spurious edge %d clocks after edge k; "
        "close due in cycle %d",
        name,
        base,
        lowered,
        base,
        a_int,
        w_old,
        w_new,
        offset,
        close,
    )

    bench = CloseBench(dut, params)
    await bench.start()
    try:
        WclkModel(params).run(scenario.stimulus())
        defined = True
    except ModelUndefined as undefined:
        defined = False
        dut._log.info("%s: the model leaves the run undefined after the spurious edge (%s)", name, undefined)
    if defined:
        trace, observed = await bench.run(scenario, name)
    else:
        check(offset < TRACKED_FROM, f"{name}: the model is undefined at offset {offset}")
        trace, observed = await bench.run_partial(scenario, spurious_seen, name)

    check(
        trace.average_at(k_seen + 1) == average,
        f"{name}: the model's A after edge k is {trace.average_at(k_seen + 1)}, the specification's {average}",
    )
    lock_edge = seen(edges_ps[params.lock_count + 1])
    check(
        state_at(observed, lock_edge + 1) == State.LOCKED, f"{name}: not LOCKED after the lock edge (cycle {lock_edge})"
    )
    check(k_tick in observed.ticks, f"{name}: no tick for the accepted edge k in cycle {k_tick}")
    check(
        spurious_seen + 1 in observed.pulses["err_window"],
        f"{name}: no err_window in cycle {spurious_seen + 1} for the spurious edge; err_window in "
        f"{observed.pulses['err_window']}",
    )
    # Gaps of LOCKED: at most A_int + W of the period they end in.
    ticks = observed.ticks
    for earlier, later in zip(ticks, ticks[1:]):
        if earlier <= lock_edge + 1 or state_at(observed, later - 1) != State.LOCKED:
            continue
        bound = (a_int + w_new) if earlier >= k_tick else (base + w_old)
        check(
            later - earlier <= bound,
            f"{name}: ticks in cycles {earlier} and {later}, {later - earlier} clocks apart in LOCKED, "
            f"the bound A_int + W is {bound}",
        )
    after_k = [tick for tick in ticks if tick > k_tick]
    check(bool(after_k), f"{name}: no tick after edge k's")
    # The close: the missing-edge tick exactly A_int + W after edge k's tick, with err_missing.
    check(
        after_k[0] == close + 1,
        f"{name}: the first tick after edge k's (cycle {k_tick}) is in cycle {after_k[0]}, "
        f"{after_k[0] - k_tick} clocks later; the close of the specification is in cycle {close}, its tick "
        f"A_int + W = {a_int} + {w_new} = {a_int + w_new} clocks after edge k's",
    )
    check(
        close + 1 in observed.pulses["err_missing"],
        f"{name}: no err_missing in cycle {close + 1}; err_missing in {observed.pulses['err_missing']}",
    )
    if late_ps is not None:
        late_seen = seen(late_ps)
        check(late_seen == close + 1, f"{name}: the late edge in cycle {late_seen}, not one past the close")
        # One past the close: out of the window (LOCKED) or an edge of HOLDOVER; no tick.
        check(late_seen + 1 not in ticks, f"{name}: a tick for the edge one clock past the close (cycle {late_seen})")
    elif len(after_k) > 1 and state_at(observed, after_k[1] - 1) in (State.LOCKED, State.HOLDOVER):
        gap = after_k[1] - after_k[0]
        check(gap in (a_int, a_int + 1), f"{name}: {gap} clocks from the close to the next, P_int is {a_int}")


def close_case(name: str, offset: int, step: int, base: int, after: str):
    async def run(dut):
        await spurious_after_step(dut, name, offset, step, base, after)

    run.__doc__ = f"Spurious edge {offset} clocks after an accepted edge, period step {step}, then {after}."
    return cocotb.test(name=name)(run)


def offsets(glitch_len: int) -> list[int]:
    """The offsets up to TRACKED_FROM that the filter allows, at least the two nearest."""
    nearest = 2 * glitch_len
    return sorted({nearest, nearest + 1, *range(nearest, TRACKED_FROM + 1)})


# Period steps: name, clocks as a function of W at the lock period.
STEPS = {"step_1": lambda w: 1, "step_half_w": lambda w: w // 2, "step_w": lambda w: w}


def case_list(glitch_len: int) -> list[tuple[str, int, str, int, str]]:
    """(name, offset, step name, base-period offset, after): every offset with steps of 1, W / 2
    and W clocks at the period where W steps; one case at a period where it does not (three
    clocks above), and a late next edge at the nearest and the farthest offset."""
    allowed = offsets(glitch_len)
    cases = [(f"offset_{o}_{s}", o, s, 0, "stop") for o in allowed for s in STEPS]
    cases.append((f"offset_{allowed[0]}_step_1_same_w", allowed[0], "step_1", 3, "stop"))
    cases.append((f"offset_{allowed[0]}_step_1_late", allowed[0], "step_1", 0, "late"))
    cases.append((f"offset_{allowed[-1]}_step_1_late", allowed[-1], "step_1", 0, "late"))
    return cases


for _name, _offset, _step, _above, _after in case_list(GLITCH):
    globals()[_name] = close_case(
        _name, _offset, STEPS[_step](half_width(lock_period())), lock_period() + _above, _after
    )
