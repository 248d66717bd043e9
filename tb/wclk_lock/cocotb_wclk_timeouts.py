"""cocotb tests of wclk_lock for the cases the other top-level tests leave out: an acquisition
from HOLDOVER that times out, and silences of the word clock longer than the period counter's
range, in FREERUN and in HOLDOVER. WclkBench checks every tick, status change and error pulse
against the model; each test checks what the specification states from the stimulus alone.
"""

from __future__ import annotations

import zlib

import cocotb
import numpy as np

from wclk_env import WclkBench, check, params_from_env, state_at
from wclk_model import FRAC_W, State
from wclk_stimulus import CLK_PERIOD_PS, seen, start_scenario

PARAMS = params_from_env()
# Clocks of silence beyond the counter's saturation value, so that it holds there a while.
SATURATED_CLOCKS = 5000


def rng_for(name: str) -> np.random.Generator:
    """A generator seeded by the test's name and the parameter set."""
    return np.random.default_rng(zlib.crc32(f"{name} {PARAMS}".encode()))


def state_changes(observed) -> list[tuple[int, int]]:
    return observed.outputs["lock_state"]


def first_change_to(observed, state: int, after: int = 0) -> int | None:
    cycles = [cycle for cycle, value in state_changes(observed) if value == state and cycle > after]
    return cycles[0] if cycles else None


def check_locked_by(observed, edges_ps) -> int:
    """LOCKED from the cycle after the edge LOCK_COUNT + 1 after the one that entered ACQUIRE."""
    entered = seen(edges_ps[:1], PARAMS)[0]
    lock_edge = seen(edges_ps[PARAMS.lock_count + 1 : PARAMS.lock_count + 2], PARAMS)[0]
    locked_at = first_change_to(observed, State.LOCKED, entered)
    check(locked_at == lock_edge + 1, f"LOCKED from cycle {locked_at}, expected {lock_edge + 1}")
    return lock_edge


def check_spacing(observed, first: int, last: int, period_int: int, what: str) -> None:
    """Ticks in [first, last] are period_int or period_int + 1 apart (a fractional period)."""
    ticks = [tick for tick in observed.ticks if first <= tick <= last]
    check(len(ticks) >= 2, f"{what}: {len(ticks)} ticks in cycles {first} .. {last}")
    gaps = set(int(gap) for gap in np.diff(ticks))
    check(gaps <= {period_int, period_int + 1}, f"{what}: tick spacing {sorted(gaps)}, expected {period_int}")


def held_period_int(observed, first: int, last: int) -> int:
    """The integer part of the period output, which must hold one value over [first, last]."""
    readings = {value for cycle, value in observed.outputs["period"] if first <= cycle <= last}
    check(len(readings) == 1, f"period readings {sorted(readings)} in cycles {first} .. {last}, expected one")
    return readings.pop() >> FRAC_W


def clock_48k(scenario, rng, start: float, count: int) -> tuple[np.ndarray, float]:
    period = PARAMS.clocks(48_000) * (1 + float(rng.uniform(-300e-6, 300e-6)))
    edges = scenario.wave.clock(start + rng.uniform(0, period), period, count)
    return edges, period


async def bench_for(dut) -> WclkBench:
    bench = WclkBench(dut, PARAMS)
    await bench.start()
    return bench


@cocotb.test()
async def holdover_acquire_timeout(dut):
    """Locked at 48 kHz, then the word clock stops: HOLDOVER on the held period, past the
    counter's range. One edge starts ACQUIRE from HOLDOVER; with no second edge ACQUIRE times
    out MAX_PERIOD + 1 clocks after it (err_range) back to HOLDOVER, holdover high all along.
    The clock then returns and locks again."""
    bench = await bench_for(dut)
    params = PARAMS
    rng = rng_for("holdover_acquire_timeout")
    scenario = start_scenario(params)
    edges, period = clock_48k(scenario, rng, 400.0, params.lock_count + 6)
    last = edges[-1] / CLK_PERIOD_PS
    single_at = last + params.count_max + SATURATED_CLOCKS + rng.uniform(0, period)
    single = scenario.wave.clock(single_at, period, 1)
    back_at = single_at + params.max_period + 3 * period
    later, _ = clock_48k(scenario, rng, back_at, params.lock_count + 6)
    scenario.end = seen(later[-1:], PARAMS)[0] + int(period) // 2
    _, observed = await bench.run(scenario, "holdover, acquisition timeout")

    check_locked_by(observed, edges)
    holdover_from = first_change_to(observed, State.HOLDOVER)
    check(holdover_from is not None, "no HOLDOVER after the clock stopped")
    single_seen = seen(single, PARAMS)[0]
    check(state_at(observed, single_seen + 1) == State.ACQUIRE, "the single edge did not start ACQUIRE")
    timeout_at = single_seen + params.max_period + 2
    errors = [cycle for cycle in observed.pulses["err_range"] if single_seen < cycle <= timeout_at]
    check(errors == [timeout_at], f"err_range {errors} after the single edge, the timeout in cycle {timeout_at}")
    check(
        state_at(observed, timeout_at) == State.HOLDOVER,
        f"state {state_at(observed, timeout_at)} after the timeout, expected HOLDOVER ({State.HOLDOVER})",
    )
    holdover = [(cycle, value) for cycle, value in observed.outputs["holdover"] if holdover_from <= cycle <= timeout_at]
    check(
        holdover == [(holdover_from, 1)],
        f"holdover changes {holdover} from HOLDOVER through the timeout, expected it high throughout",
    )
    back_seen = seen(later[:1], PARAMS)[0]
    held = held_period_int(observed, holdover_from + 1, back_seen)
    check(abs(held - period) < 2, f"held period {held} clocks, the clock's {period:.2f}")
    check_spacing(observed, holdover_from + 1, single_seen, held, "HOLDOVER before the single edge")
    check_spacing(observed, timeout_at + 1, back_seen, held, "HOLDOVER after the timeout")
    check_locked_by(observed, later)


@cocotb.test()
async def freerun_counter_saturation(dut):
    """No word clock for longer than the counter's range after enable: free-run ticks at the
    nominal period throughout, then a 48 kHz clock locks after LOCK_COUNT + 1 periods."""
    bench = await bench_for(dut)
    params = PARAMS
    rng = rng_for("freerun_counter_saturation")
    scenario = start_scenario(params)
    silence = params.count_max + SATURATED_CLOCKS
    edges, period = clock_48k(scenario, rng, float(silence), params.lock_count + 6)
    scenario.end = seen(edges[-1:], PARAMS)[0] + int(period) // 2
    _, observed = await bench.run(scenario, "free run past the counter's range")

    first_seen = seen(edges[:1], PARAMS)[0]
    check(
        [value for cycle, value in state_changes(observed) if cycle <= first_seen] == [0, State.FREERUN],
        "left FREERUN before the first edge",
    )
    check_spacing(observed, 0, first_seen, params.nom_int, "FREERUN")
    check_locked_by(observed, edges)
