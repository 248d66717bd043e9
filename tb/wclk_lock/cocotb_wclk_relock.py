"""Directed cocotb tests of wclk_lock: a loss, a re-acquisition and a lock edge within one
flywheel interval, so that the last tick before the lock edge is that of an accepted edge in
LOCKED.

The block locks to a word clock of a whole period (48 kHz at the clock, so A_int is that
period). FALL_AFTER clocks after its last accepted edge L the pin falls, and then a word clock
of FAST_PERIOD clocks runs, its first active edge a chosen offset after L. Its first LOSS_COUNT
edges are out of the window (bad events: HOLDOVER), the next enters ACQUIRE, and the edge
LOCK_COUNT + 1 after that is the lock edge. After L's tick the flywheel fires at the window
close, A_int + W after the reference (Tick generation), and counts on through HOLDOVER and
ACQUIRE. A lock edge before that fire, with since_tick at least A_int >> 1, makes its tick
and shortens the interval to at most the flywheel's own (Change of reference): here A_int + W,
more than the P_int + 1 of a flywheel interval that starts outside LOCKED.

WclkBench compares every tick, status change and error pulse with the model; each case checks
from the stimulus and the specification the state sequence and its cycles, the error pulses,
and the interval that ends at the lock edge's tick (or, from the close on, at the fire's).
"""

from __future__ import annotations

from dataclasses import dataclass

import cocotb

from wclk_env import WclkBench, check, params_from_env, state_at, ticks_between
from wclk_model import FRAC_W, Params, State, half_width
from wclk_stimulus import seen, start_scenario

# The parameter set the runner built (WCLK_LOCK_PARAMS).
PARAMS = params_from_env()
# start_scenario enables in cycle 8: the enabling edge is edge 9.
ENABLE_EDGE = 9
# The locked word clock: its rate, its first active edge (half a clock off the clock edges),
# and its edges after the lock edge.
LOCKED_RATE_HZ = 48_000
FIRST_EDGE = 400.5
ACCEPTED_AFTER_LOCK = 4
# After the last accepted edge the pin falls this many clocks later.
FALL_AFTER = 200
# The faster word clock that follows: its period (50 % duty) and its edges after its lock edge.
FAST_PERIOD = 522
FAST_AFTER_LOCK = 8


@dataclass(frozen=True)
class Relock:
    """The specification's figures of the case at a parameter set.

    base: the locked word clock's whole period, so A_int = base and P_int = base in LOCKED;
    w: W of that average; close: A_int + W, the clocks from L's tick to the flywheel's fire
    tick; lock_index: the fast clock's edge that is the lock edge (LOSS_COUNT bad events, one
    edge that enters ACQUIRE and seeds on the next, LOCK_COUNT in-window periods)."""

    params: Params

    @property
    def base(self) -> int:
        return round(self.params.clocks(LOCKED_RATE_HZ))

    @property
    def w(self) -> int:
        return half_width(self.base, self.params.tolerance)

    @property
    def close(self) -> int:
        return self.base + self.w

    @property
    def lock_index(self) -> int:
        return self.params.loss_count + self.params.lock_count + 1

    def start_for(self, interval: int) -> int:
        """The fast clock's first-edge offset after L that puts the lock edge interval clocks
        after L (the lock edge's tick that many clocks after L's tick)."""
        return interval - self.lock_index * FAST_PERIOD

    def usable(self, start: int) -> str:
        """Why a first-edge offset cannot give the case at these parameters ('' if it can)."""
        glitch = self.params.glitch_len
        if start < FALL_AFTER + glitch + 2:
            return f"first edge {start} clocks after L, within the {FALL_AFTER}-clock high phase"
        last_bad = start + (self.params.loss_count - 1) * FAST_PERIOD
        if last_bad >= self.base - self.w:
            return f"bad edge {last_bad} clocks after L in the window from A_int - W = {self.base - self.w}"
        if FAST_PERIOD // 2 <= glitch + 1:
            return "fast clock phases within GLITCH_LEN"
        return ""


def relock_scenario(params: Params, start: int) -> tuple:
    """The stimulus: the locked clock, LOCK_COUNT + 2 + ACCEPTED_AFTER_LOCK edges whose last
    pulse falls FALL_AFTER clocks after its edge L, then the fast clock from start clocks
    after L. Returns the scenario and the active edges of both clocks in ps."""
    case = Relock(params)
    scenario = start_scenario(params)
    wave = scenario.wave
    count = params.lock_count + 2 + ACCEPTED_AFTER_LOCK
    slow = list(wave.clock(FIRST_EDGE, float(case.base), count - 1).tolist())
    last_at = FIRST_EDGE + (count - 1) * case.base
    slow += wave.clock(last_at, float(case.base), 1, duty=FALL_AFTER / case.base).tolist()
    fast = wave.clock(last_at + start, float(FAST_PERIOD), case.lock_index + 1 + FAST_AFTER_LOCK).tolist()
    scenario.end = seen(fast, params)[-1] + FAST_PERIOD // 2
    return scenario, slow, fast


async def relock(dut, name: str, start: int) -> None:
    """Lock, lose the lock to a clock of FAST_PERIOD whose first edge is start clocks after
    the last accepted edge L, re-acquire it and lock; check the sequence and the interval."""
    params = PARAMS
    case = Relock(params)
    reason = case.usable(start)
    check(not reason, f"{name}: test error: {reason}")
    scenario, slow, fast = relock_scenario(params, start)
    slow_seen, fast_seen = seen(slow, PARAMS), seen(fast, PARAMS)

    # The specification's cycles: a state written at the edge after the cycle of its edge.
    lock_index = case.lock_index
    loss = params.loss_count
    expected_states = [
        (0, State.OFF),
        (ENABLE_EDGE, State.FREERUN),
        (slow_seen[0] + 1, State.ACQUIRE),
        (slow_seen[params.lock_count + 1] + 1, State.LOCKED),
        (fast_seen[loss - 1] + 1, State.HOLDOVER),
        (fast_seen[loss] + 1, State.ACQUIRE),
        (fast_seen[lock_index] + 1, State.LOCKED),
    ]
    l_tick = slow_seen[-1] + 1
    lock_edge = fast_seen[lock_index]
    interval = lock_edge + 1 - l_tick
    fire_tick = l_tick + case.close
    # The lock-edge rule, with A_int >> 1 of the average seeded and updated with FAST_PERIOD.
    half = FAST_PERIOD >> 1
    since = lock_edge - (l_tick if lock_edge < fire_tick else fire_tick)
    on_fire = lock_edge + 1 == fire_tick
    made = on_fire or since >= half
    # The case of interest: a lock-edge tick made, its interval beyond P_int + 1 of the last
    # tick (made in LOCKED, P_int = A_int = base) and within A_int + W.
    reaches = made and lock_edge < fire_tick and case.base + 1 < interval <= case.close
    dut._log.info(
        "%s: A_int %d, W %d, close A_int + W = %d after L's tick; fast clock %d clocks from %d after L; "
        "lock edge %d clocks after L (%s); shortened beyond P_int + 1 = %d: %s",
        name,
        case.base,
        case.w,
        case.close,
        FAST_PERIOD,
        start,
        interval,
        "on the fire" if on_fire else ("tick made" if made else "tick skipped"),
        case.base + 1,
        "yes" if reaches else "no",
    )

    bench = WclkBench(dut, params)
    await bench.start()
    trace, observed = await bench.run(scenario, name)

    states = observed.outputs["lock_state"]
    dut._log.info("%s: states %s", name, " ".join(f"{State(s).name}@{c}" for c, s in states))
    check(
        states == expected_states,
        f"{name}: lock_state changes {[(c, State(s).name) for c, s in states]}, the specification's "
        f"{[(c, s.name) for c, s in expected_states]}",
    )
    locked_at = expected_states[3][0]
    average = trace.average_at(l_tick)
    check(
        average == case.base << FRAC_W,
        f"{name}: A {average} at L, the specification's {case.base << FRAC_W} (a constant period of {case.base})",
    )
    periods = [value for cycle, value in observed.outputs["period"] if locked_at + 2 <= cycle <= l_tick]
    check(
        bool(periods) and set(periods) == {case.base << FRAC_W},
        f"{name}: period readings {sorted(set(periods))} in LOCKED, expected {case.base << FRAC_W}",
    )
    check(l_tick in observed.ticks, f"{name}: no tick for L in cycle {l_tick}")
    check(
        state_at(observed, l_tick - 1) == State.LOCKED,
        f"{name}: L's tick decided in state {state_at(observed, l_tick - 1)}, not in LOCKED",
    )
    bad_cycles = [cycle + 1 for cycle in fast_seen[:loss]]
    window_errors = [cycle for cycle in observed.pulses["err_window"] if cycle > l_tick]
    check(
        window_errors[:loss] == bad_cycles,
        f"{name}: err_window {window_errors[:loss]} after L, the bad edges give {bad_cycles}",
    )
    check(
        not [cycle for cycle in observed.pulses["err_missing"] if cycle > l_tick],
        f"{name}: err_missing after L: the close is not in LOCKED",
    )
    holdover = [(c, v) for c, v in observed.outputs["holdover"] if c > l_tick]
    check(
        holdover == [(expected_states[4][0], 1), (expected_states[6][0], 0)],
        f"{name}: holdover changes {holdover} after L, expected high from HOLDOVER through ACQUIRE",
    )

    after_l = [tick for tick in observed.ticks if tick > l_tick]
    check(bool(after_l), f"{name}: no tick after L's")
    if lock_edge < fire_tick:
        # Shortened: the lock edge's tick is the first after L's, since_tick + 1 after it.
        check(made, f"{name}: test error: since_tick {since} below A_int >> 1 = {half} before the close")
        measured = after_l[0] - l_tick
        dut._log.info(
            "%s: lock-edge tick in cycle %d, %d clocks after L's tick in cycle %d (state %s there); "
            "the flywheel's fire would tick in cycle %d",
            name,
            after_l[0],
            measured,
            l_tick,
            State(state_at(observed, l_tick - 1)).name,
            fire_tick,
        )
        check(
            after_l[0] == lock_edge + 1,
            f"{name}: first tick after L's in cycle {after_l[0]}, the lock edge's in {lock_edge + 1}",
        )
        check(
            measured == interval and half + 1 <= measured <= case.close,
            f"{name}: lock-edge tick {measured} clocks after the last, the specification's {interval}, "
            f"at least (A_int >> 1) + 1 = {half + 1} and at most A_int + W = {case.close}",
        )
    else:
        # From the close on the flywheel's fire ticks in ACQUIRE, A_int + W after L's tick.
        check(
            after_l[0] == fire_tick,
            f"{name}: first tick after L's in cycle {after_l[0]}, the fire's at A_int + W in {fire_tick}",
        )
        following = after_l[1] if len(after_l) > 1 else None
        if made:
            check(following == lock_edge + 1, f"{name}: no lock-edge tick in cycle {lock_edge + 1}")
        else:
            # Skipped: the next tick is the next accepted edge's.
            next_tick = fast_seen[lock_index + 1] + 1
            bound = half + FAST_PERIOD + half_width(FAST_PERIOD, params.tolerance)
            check(
                following == next_tick and following - fire_tick <= bound,
                f"{name}: after the skipped lock-edge tick the next tick in cycle {following}, "
                f"expected {next_tick}, at most (A_int >> 1) + A_int + W = {bound} after the fire's",
            )
        dut._log.info(
            "%s: fire's tick in cycle %d, %d clocks after L's; lock edge in cycle %d, its tick %s",
            name,
            fire_tick,
            fire_tick - l_tick,
            lock_edge,
            "made" if made else "skipped",
        )
    check(
        not ticks_between(observed, l_tick + 1, min(lock_edge, fire_tick - 1)),
        f"{name}: a tick between L's and the lock edge's or the fire's",
    )
    # Locked to the fast clock: one tick per accepted edge, GLITCH_LEN + 2 after its edge p.
    expected_ticks = [cycle + 1 for cycle in fast_seen[lock_index + 1 :]]
    check(
        [tick for tick in observed.ticks if tick > lock_edge + 1] == expected_ticks,
        f"{name}: ticks after the lock edge do not follow the fast clock's edges",
    )


def relock_case(name: str, place: str, value: int):
    """A cocotb test: the fast clock's first edge value clocks after L (place 'start'), or
    the lock edge value clocks past a figure of the case (place 'close': A_int + W,
    'flywheel': P_int + 1 of the locked clock)."""

    async def run(dut):
        case = Relock(PARAMS)
        if place == "start":
            start = value
        elif place == "close":
            start = case.start_for(case.close + value)
        else:
            start = case.start_for(case.base + 1 + value)
        await relock(dut, name, start)

    run.__doc__ = f"Loss, re-acquisition and lock within a flywheel interval: {name}."
    return cocotb.test(name=name)(run)


# (name, place, value): the fast clock's first edge one fast period after L (at the defaults the
# lock edge 6264 clocks after L, before the fire at 6300); the lock edge on P_int + 1 and one
# past it, one before the close, on the close (the fire) and three past it (after the fire's
# tick: the lock edge's tick skipped); the fast clock's first edge 300 clocks after L.
CASES = (
    ("relock_start_522", "start", FAST_PERIOD),
    ("relock_p_int_plus_1", "flywheel", 0),
    ("relock_p_int_plus_2", "flywheel", 1),
    ("relock_close_minus_1", "close", -1),
    ("relock_on_close", "close", 0),
    ("relock_close_plus_3", "close", 3),
    ("relock_start_300", "start", 300),
)

for _name, _place, _value in CASES:
    globals()[_name] = relock_case(_name, _place, _value)
