"""Directed cocotb tests of wclk_lock: a spurious edge a few clocks after an accepted edge or the
lock edge in LOCKED, just after that edge's update has changed the average and W: a lower period
that lowers them, or a climb of the average that the reference takes across a whole clock where
W steps up. Each case compares the whole run with the model and checks the specification's
figures from the stimulus: the close (or the first HOLDOVER fire) A_int + W after the
reference's tick, one tick per fire after it, the state changes, and the gaps after a tick in
LOCKED.
"""

from __future__ import annotations

import cocotb
import numpy as np

from wclk_env import WclkBench, check, params_from_env, state_at
from wclk_model import AVG_SHIFT, FRAC_W, MIN_PERIOD, TOL_SHIFT, State, flywheel_fires, iir_seed, iir_update
from wclk_model import half_width as window_half_width
from wclk_stimulus import seen as seen_cycles
from wclk_stimulus import start_scenario, to_ps

PARAMS = params_from_env()
GLITCH = PARAMS.glitch_len
# The nearest spurious edge after an edge of the filtered level: two active edges are separated
# by a transition to the other level, and each transition takes GLITCH_LEN consecutive samples.
# An offset of 1 is unreachable at every GLITCH_LEN; 2 and 3 only at GLITCH_LEN 1, where the
# cases sweep 2, 3 and 4; the other sets run the nearest offsets they allow.
NEAREST_OFFSET = 2 * GLITCH
# Through the third cycle after a re-phase the countdown tracks the window bound while the window
# registers may still follow the previous average, whatever the spurious edge does there (it
# disturbs the period or, at LOSS_COUNT 1, loses the lock); the cases sweep the offsets up to the
# first cycle after that.
TRACKED_FROM = 4
# Accepted edges at the lock period after the lock edge, before the period step.
LOCKED_EDGES = 3
# First word-clock edge, half a clock off the clock edges.
FIRST_EDGE = 400.5
# start_scenario enables in cycle 8: the flywheel starts at edge 9 and first fires NOM_INT - 1
# cycles later.
ENABLE_EDGE = 9


def half_width(a_int: int) -> int:
    """W of the specification's tolerance window at this set's TOLERANCE."""
    return window_half_width(a_int, PARAMS.tolerance)


def lock_period() -> int:
    """The whole period near 48 kHz at which W steps: W(M0) = W(M0 - 1) + 1, so that the first
    lower period, which takes A_int to M0 - 1, also lowers W."""
    step = round(PARAMS.clocks(48_000) * PARAMS.tolerance / (1 << TOL_SHIFT))
    return -(-(step << TOL_SHIFT) // PARAMS.tolerance)


def spec_average(periods: list[int]) -> int:
    """A after a seed with the first period and an update with each of the others."""
    state = iir_seed(periods[0])
    for period in periods[1:]:
        state = iir_update(state, period)
    return state >> AVG_SHIFT


def seen(edge_ps: int) -> int:
    """The cycle in which the glitch filter shows one edge."""
    return seen_cycles([edge_ps], PARAMS)[0]


def free_run_ticks(until: int) -> list[int]:
    """The ticks of FREERUN and ACQUIRE up to a cycle: the flywheel from the enabling edge at
    NOM_FX, which the edges of an acquisition leave alone."""
    fires = flywheel_fires(ENABLE_EDGE + PARAMS.nom_int - 1, PARAMS.nom_fx, until // PARAMS.nom_int + 2)
    return [int(fire) + 1 for fire in fires if fire + 1 <= until]


def lock_edge_shift(lock_at: float, half: int) -> int:
    """Whole clocks to move the word clock by so that its lock edge's tick is made: since_tick
    midway between A_int >> 1 and the next free-run tick, far from both ends of the rule."""
    lock_seen = seen(int(to_ps([lock_at])[0]))
    ticks = free_run_ticks(lock_seen + 2 * PARAMS.nom_int)
    last = max(tick for tick in ticks if tick <= lock_seen)
    gap = min(tick for tick in ticks if tick > last) - last
    check(half < gap, f"test error: A_int >> 1 = {half} is not below the free-run interval {gap}")
    shift = last + (half + gap) // 2 - lock_seen
    return shift if shift >= 0 else shift + gap


def lock_tick_made(lock_seen: int, half: int) -> bool:
    """The lock-edge rule: a flywheel fire in the lock edge's cycle or since_tick >= A_int >> 1."""
    ticks = free_run_ticks(lock_seen + 1)
    return lock_seen + 1 in ticks or lock_seen - max(tick for tick in ticks if tick <= lock_seen) >= half


def lowering_periods(reference: str, step: int, base: int) -> list[int]:
    """The periods of a lowering case, from the seed to the reference's: the whole period base,
    then base - step at the reference, an accepted edge after LOCKED_EDGES periods of LOCKED
    ("accepted") or the lock edge itself ("lock")."""
    lock_index = PARAMS.lock_count + 1
    count = lock_index + 1 + LOCKED_EDGES if reference == "accepted" else lock_index
    return [base] * (count - 1) + [base - step]


# Updates of the average at most in the climb of a raise case after an accepted edge (after
# the lock edge the climb has the LOCK_COUNT updates of the acquisition): a bound on its length.
CLIMB_LIMIT = 64


def w_step_periods(start: int):
    """The whole periods M from start on at which W steps up: W(M) = W(M - 1) + 1."""
    for period in range(max(start, MIN_PERIOD + 1), PARAMS.max_period + 1):
        if half_width(period) > half_width(period - 1):
            yield period


def climb_updates(low: int, high: int, limit: int) -> int | None:
    """The updates with a period high, after a seed with low, up to the first whose update
    takes A_int above low (None beyond limit), by the specification's IIR."""
    for updates in range(1, limit + 1):
        if spec_average([low] + [high] * updates) >> FRAC_W > low:
            return updates
    return None


def raising_periods(reference: str) -> tuple[list[int], int, int, int] | None:
    """The periods of a raise case, from the seed to the reference's, and (low, high, climb).

    A_int rises at an update only when the average crosses a whole clock upwards, and an update
    moves A by (M - A) / 2^K, at most W / 64 clocks for a period M in the window: the average
    has to climb towards that whole clock first. So the word clock runs at a whole period low,
    one below a period where W steps up, then at high = low + W - 1 (in the window, one clock
    inside its bound, so that no edge falls on the close) for as many periods as take A_int to
    low + 1 at the last of them, the reference: an accepted edge at least LOCKED_EDGES periods
    after the lock edge (the climb may start in ACQUIRE), or the lock edge, whose climb has at
    most the LOCK_COUNT updates of the acquisition. The first period where W steps, from the
    lowering cases' lock_period() up, at which the climb fits is taken. At TOLERANCE 8 (W near
    50 at 300 MHz and 48 kHz, 9 at 50 MHz and 48 kHz) the climb is two or nine periods at
    lock_period(). At 50 MHz with TOLERANCE 1, W is 2 there and a climb one clock inside it
    takes 390 updates; the accepted edge's climb runs at 2047 (W 3 -> 4, 44 updates), the lock
    edge's within LOCK_COUNT 8 at 9215 (W 10 -> 11, 8 updates). None when no period up to
    MAX_PERIOD gives a climb within the bound (for the lock edge, with A_int >> 1 below the
    free-run interval, so that the lock edge's tick can be made): the case then fails."""
    lock_index = PARAMS.lock_count + 1
    limit = CLIMB_LIMIT if reference == "accepted" else PARAMS.lock_count
    for raised in w_step_periods(lock_period()):
        low = raised - 1
        high = low + half_width(low) - 1
        if high > PARAMS.max_period or (reference == "lock" and low >> 1 >= PARAMS.nom_int):
            return None
        climb = climb_updates(low, high, limit)
        if climb is None:
            continue
        total = max(lock_index + 1 + LOCKED_EDGES, climb + 1) if reference == "accepted" else lock_index
        return [low] * (total - climb) + [high] * climb, low, high, climb
    return None


def runs(periods: list[int]) -> str:
    """The periods as runs: "6271 x 11, 6320 x 2"."""
    parts: list[list[int]] = []
    for period in periods:
        if parts and parts[-1][0] == period:
            parts[-1][1] += 1
        else:
            parts.append([period, 1])
    return ", ".join(f"{period} x {count}" for period, count in parts)


async def spurious_after_rephase(
    dut, name: str, reference: str, offset: int, periods: list[int], w_change: str, after: str
) -> None:
    """Lock with whole periods (the first seeds the average) whose last is the reference's: an
    accepted edge after the lock edge ("accepted"), or the lock edge itself ("lock"); its
    update lowers W, keeps it or raises it (w_change "lower", "same", "raise"). A spurious edge
    comes offset clocks after the reference; then the word clock stops ("stop") or gives its
    next edge one clock past the close of the specification ("late")."""
    params = PARAMS
    check(offset >= NEAREST_OFFSET, f"offset {offset} below the nearest spurious edge {NEAREST_OFFSET}")
    scenario = start_scenario(params)
    wave = scenario.wave
    lock_index = params.lock_count + 1
    # The specification's values before and after the reference's update.
    average = spec_average(periods)
    a_int = average >> FRAC_W
    a_old = spec_average(periods[:-1]) >> FRAC_W
    w_new = half_width(a_int)
    w_old = half_width(a_old)
    w_changed = {"lower": w_new < w_old, "same": w_new == w_old, "raise": w_new > w_old and a_int > a_old}
    check(
        w_changed[w_change],
        f"test error: A_int {a_old} -> {a_int}, W {w_old} -> {w_new} at the reference; the case should {w_change} W",
    )
    offsets_from_first = np.concatenate([[0.0], np.cumsum(periods, dtype=np.float64)])
    if reference == "accepted":
        check(len(periods) >= lock_index + 1, "test error: the reference is not after the lock edge")
        first = FIRST_EDGE
    else:
        # The lock edge is the reference: its tick is made (the phase is chosen by the lock-edge
        # rule), so that the first tick after it measures the interval from the reference's tick.
        check(len(periods) == lock_index, "test error: the reference is not the lock edge")
        first = FIRST_EDGE + lock_edge_shift(FIRST_EDGE + float(offsets_from_first[-1]), a_old >> 1)
    # Each edge high for half the period before it (the first for half the seed's).
    widths = np.array([periods[0], *periods], dtype=np.float64) / 2
    edges_ps = wave.pulses(first + offsets_from_first, widths).tolist()
    ref_at = first + float(offsets_from_first[-1])
    # The spurious edge: the pin drops for GLITCH_LEN clocks inside the high phase of the
    # reference edge and rises again offset clocks after its rise as the filter shows them.
    wave.glitch(ref_at + GLITCH + (offset - NEAREST_OFFSET), float(GLITCH))

    ref_seen = seen(edges_ps[-1])
    lock_edge = seen(edges_ps[lock_index])
    ref_tick = ref_seen + 1
    spurious_seen = ref_seen + offset
    close = ref_seen + a_int + w_new
    if reference == "lock":
        check(lock_edge == ref_seen, "test error: the reference is not the lock edge")
        check(lock_tick_made(lock_edge, a_old >> 1), f"test error: the lock edge in cycle {lock_edge} skips its tick")
    late_ps = None
    if after == "late":
        late_at = ref_at + a_int + w_new + 1
        late_ps = int(wave.clock(late_at, float(periods[-1]), 4)[0])
        scenario.end = seen(late_ps) + 4 * periods[-1]
    else:
        scenario.end = close + 3 * a_int
    # The fires from the close on, with the fraction from 0 at the re-phase and P = A: the
    # closes of LOCKED (A is not updated in a disturbed period) and the held period of HOLDOVER.
    fires = [int(fire) for fire in flywheel_fires(close, average, 4) if fire < scenario.end - 1]
    # Bad events: the spurious edge, then every close. LOSS_COUNT of them lose the lock.
    loss_count = params.loss_count
    if loss_count == 1:
        holdover_from = spurious_seen + 1
    elif after == "stop" or loss_count == 2:
        holdover_from = fires[loss_count - 2] + 1 if loss_count - 2 < len(fires) else None
    else:
        holdover_from = None
    dut._log.info(
        "%s: periods %s, the last at the %s edge in cycle %d; A %d/256 -> %d/256, A_int %d -> %d, W %d -> %d; "
        "spurious edge %d clocks after it; close due in cycle %d",
        name,
        runs(periods),
        reference,
        ref_seen,
        spec_average(periods[:-1]),
        average,
        a_old,
        a_int,
        w_old,
        w_new,
        offset,
        close,
    )

    bench = WclkBench(dut, params)
    trace, observed = await bench.run(scenario, name)

    check(
        trace.average_at(ref_seen + 1) == average,
        f"{name}: the model's A after the reference is {trace.average_at(ref_seen + 1)}, the specification's "
        f"{average}",
    )
    check(
        state_at(observed, lock_edge + 1) == State.LOCKED, f"{name}: not LOCKED after the lock edge (cycle {lock_edge})"
    )
    check(ref_tick in observed.ticks, f"{name}: no tick for the reference edge in cycle {ref_tick}")
    check(
        spurious_seen + 1 in observed.pulses["err_window"],
        f"{name}: no err_window in cycle {spurious_seen + 1} for the spurious edge; err_window in "
        f"{observed.pulses['err_window']}",
    )
    check(
        state_at(observed, spurious_seen) == State.LOCKED,
        f"{name}: state {state_at(observed, spurious_seen)} in the spurious edge's cycle, not LOCKED",
    )
    if holdover_from is not None:
        check(
            state_at(observed, holdover_from - 1) == State.LOCKED and state_at(observed, holdover_from) == State.HOLDOVER,
            f"{name}: HOLDOVER due from cycle {holdover_from} (LOSS_COUNT {loss_count}); lock_state changes "
            f"{observed.outputs['lock_state'][-4:]}",
        )
    # Gaps after a tick in LOCKED: at most A_int + W of the period they start in, also when the
    # lock is lost before the next tick.
    ticks = observed.ticks
    for earlier, later in zip(ticks, ticks[1:]):
        if earlier <= lock_edge or state_at(observed, earlier) != State.LOCKED:
            continue
        bound = (a_int + w_new) if earlier >= ref_tick else (a_old + w_old)
        check(
            later - earlier <= bound,
            f"{name}: ticks in cycles {earlier} and {later}, {later - earlier} clocks apart after a tick in LOCKED, "
            f"the bound A_int + W is {bound}",
        )
    after_ref = [tick for tick in ticks if tick > ref_tick]
    check(bool(after_ref), f"{name}: no tick after the reference edge's")
    # The close: the tick of the missing edge or of the first HOLDOVER fire exactly A_int + W
    # after the reference's tick, with err_missing where the close is in LOCKED.
    check(
        after_ref[0] == close + 1,
        f"{name}: the first tick after the reference edge's (cycle {ref_tick}) is in cycle {after_ref[0]}, "
        f"{after_ref[0] - ref_tick} clocks later; the close of the specification is in cycle {close}, its tick "
        f"A_int + W = {a_int} + {w_new} = {a_int + w_new} clocks after the reference edge's",
    )
    close_in_locked = loss_count > 1
    check(
        (close + 1 in observed.pulses["err_missing"]) == close_in_locked,
        f"{name}: err_missing {'due' if close_in_locked else 'not due'} in cycle {close + 1} (close in "
        f"{'LOCKED' if close_in_locked else 'HOLDOVER'}); err_missing in {observed.pulses['err_missing']}",
    )
    if late_ps is not None:
        late_seen = seen(late_ps)
        check(late_seen == close + 1, f"{name}: the late edge in cycle {late_seen}, not one past the close")
        # One past the close: out of the window (LOCKED) or an edge of HOLDOVER; no tick.
        check(late_seen + 1 not in ticks, f"{name}: a tick for the edge one clock past the close (cycle {late_seen})")
        fires = fires[:1]
    # One tick per fire: the word clock has stopped, so every tick after the reference's is a
    # fire of the flywheel (a missing edge of LOCKED or a fire of HOLDOVER).
    expected = [fire + 1 for fire in fires]
    check(
        after_ref[: len(expected)] == expected and (after == "late" or after_ref == expected),
        f"{name}: ticks after the reference edge's {after_ref[:6]}, the fires of the specification's flywheel "
        f"(P = A = {average}, the fraction from 0) tick in {expected}",
    )
    dut._log.info(
        "%s: checked: %s edge in cycle %d (tick %d), A_int %d -> %d, W %d -> %d; spurious edge in cycle %d, "
        "err_window in %d; %s; first tick after the reference's in cycle %d, %d = A_int + W clocks after it%s; "
        "%d ticks at the flywheel's fires %s; compared with the model over %d cycles",
        name,
        reference,
        ref_seen,
        ref_tick,
        a_old,
        a_int,
        w_old,
        w_new,
        spurious_seen,
        spurious_seen + 1,
        f"HOLDOVER from cycle {holdover_from}" if holdover_from is not None else "no loss due in the run",
        after_ref[0],
        after_ref[0] - ref_tick,
        f", err_missing in {close + 1}" if close_in_locked else ", no err_missing",
        len(expected),
        expected,
        scenario.end,
    )


def close_case(name: str, reference: str, offset: int, periods, w_change: str, after: str, what: str):
    """A cocotb test of one case; periods None (no stimulus found) fails it."""

    async def run(dut):
        check(periods is not None, f"{name}: test error: no stimulus for {what}")
        await spurious_after_rephase(dut, name, reference, offset, periods, w_change, after)

    run.__doc__ = f"Spurious edge {offset} clocks after the {reference} edge, {what}, then {after}."
    return cocotb.test(name=name)(run)


def offsets(glitch_len: int) -> list[int]:
    """The offsets up to TRACKED_FROM that the filter allows, at least the two nearest."""
    nearest = 2 * glitch_len
    return sorted({nearest, nearest + 1, *range(nearest, TRACKED_FROM + 1)})


# Period steps: name, clocks as a function of W at the lock period.
STEPS = {"step_1": lambda w: 1, "step_half_w": lambda w: w // 2, "step_w": lambda w: w}
# A base period where W does not change: three clocks above the one where it steps.
SAME_W_ABOVE = 3


def case_list(glitch_len: int) -> list[tuple[str, str, int, str, int, str]]:
    """(name, reference, offset, step name, base-period offset, after): after an accepted edge,
    every offset with steps of 1, W / 2 and W clocks at the period where W steps, one case at a
    period where it does not, and a late next edge at the nearest and the farthest offset; after
    the lock edge, every offset with a step of 1 where W steps and one where it does not."""
    allowed = offsets(glitch_len)
    cases = [(f"offset_{o}_{s}", "accepted", o, s, 0, "stop") for o in allowed for s in STEPS]
    cases.append((f"offset_{allowed[0]}_step_1_same_w", "accepted", allowed[0], "step_1", SAME_W_ABOVE, "stop"))
    cases.append((f"offset_{allowed[0]}_step_1_late", "accepted", allowed[0], "step_1", 0, "late"))
    cases.append((f"offset_{allowed[-1]}_step_1_late", "accepted", allowed[-1], "step_1", 0, "late"))
    cases += [(f"offset_{o}_step_1_lock_edge", "lock", o, "step_1", 0, "stop") for o in allowed]
    cases.append((f"offset_{allowed[0]}_step_1_same_w_lock_edge", "lock", allowed[0], "step_1", SAME_W_ABOVE, "stop"))
    return cases


def raise_case_list(glitch_len: int) -> list[tuple[str, str, int]]:
    """(name, reference, offset): a climb that raises W at the reference (raising_periods), after
    an accepted edge and after the lock edge, at every offset of offsets(); the word clock stops
    after the spurious edge. The runners choose among them per parameter set."""
    allowed = offsets(glitch_len)
    cases = [(f"offset_{o}_raise_w", "accepted", o) for o in allowed]
    cases += [(f"offset_{o}_raise_w_lock_edge", "lock", o) for o in allowed]
    return cases


for _name, _reference, _offset, _step, _above, _after in case_list(GLITCH):
    _w = half_width(lock_period())
    globals()[_name] = close_case(
        _name,
        _reference,
        _offset,
        lowering_periods(_reference, STEPS[_step](_w), lock_period() + _above),
        "lower" if _above == 0 else "same",
        _after,
        f"period step {STEPS[_step](_w)}",
    )

RAISING = {reference: raising_periods(reference) for reference in ("accepted", "lock")}
for _name, _reference, _offset in raise_case_list(GLITCH):
    _found = RAISING[_reference]
    globals()[_name] = close_case(
        _name,
        _reference,
        _offset,
        None if _found is None else _found[0],
        "raise",
        "stop",
        "a climb of the average that raises W"
        + ("" if _found is None else f" (periods {_found[1]}, then {_found[3]} of {_found[2]})"),
    )
