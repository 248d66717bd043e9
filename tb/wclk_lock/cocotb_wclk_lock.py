"""cocotb tests of wclk_lock at its top level, with every bound checker: WclkBench checks every
tick, status change and error pulse against the model, and each test checks what the
specification states for its case from the stimulus alone (the lock time, the tick latency in
LOCKED, the timeout cycles, the tick count against the word-clock edges, the held intervals).
"""

from __future__ import annotations

import zlib

import cocotb
import numpy as np

from wclk_env import WclkBench, check, params_from_env, state_at, ticks_between
from wclk_model import (
    FRAC_W,
    MIN_PERIOD,
    MIN_TICK_SPACING,
    RATE_OF_HZ,
    STANDARD_RATES_HZ,
    Params,
    Rate,
    State,
    WclkModel,
    flywheel_fires,
    half_width,
)
from wclk_stimulus import CLK_PERIOD_PS, Scenario, sample_edge, seen, start_scenario

# The parameter set the runner built (WCLK_LOCK_PARAMS).
PARAMS = params_from_env()
# start_scenario enables in cycle 8: the enabling edge is edge 9.
ENABLE_EDGE = 9
# An off-standard rate (between the 48 and 88.2 kHz windows at every clock): rate NONE.
OFF_STANDARD_HZ = 60_000


def rng_for(name: str) -> np.random.Generator:
    """A generator seeded by the test's name and the parameter set, so that a test draws the
    same values whichever other tests share its simulation."""
    return np.random.default_rng(zlib.crc32(f"{name} {PARAMS}".encode()))


def jitter_clocks(params: Params) -> float:
    """Edge jitter of a few ns, less where the window is a few clocks wide."""
    return params.clocks_of_ns(3.0 if params.tolerance >= 8 else 0.3)


def ppm_offset(rng: np.random.Generator) -> float:
    return float(rng.uniform(-300e-6, 300e-6))


def fits(params: Params, period: float, margin: float = 0.0) -> bool:
    return MIN_PERIOD + margin <= period <= params.max_period - margin


def cycle_of(ps) -> int:
    return int(ps) // CLK_PERIOD_PS


def change_cycles(changes: list, value: int) -> list[int]:
    return [cycle for cycle, v in changes if v == value]


def check_lock(observed, edges_ps, first_index: int = 0, params: Params = PARAMS) -> int:
    """LOCKED from the cycle after the LOCK_COUNT-th in-window period after the seed: the edge
    LOCK_COUNT + 1 after the one that entered ACQUIRE. Returns the lock edge's cycle."""
    lock_index = first_index + params.lock_count + 1
    lock_edge = seen(edges_ps[lock_index : lock_index + 1], PARAMS)[0]
    entered = seen(edges_ps[first_index : first_index + 1], PARAMS)[0]
    locked_at = [c for c in change_cycles(observed.outputs["lock_state"], State.LOCKED) if c > entered]
    check(bool(locked_at), f"never LOCKED; lock edge expected in cycle {lock_edge}")
    check(
        locked_at[0] == lock_edge + 1,
        f"LOCKED from cycle {locked_at[0]}, expected {lock_edge + 1} "
        f"(LOCK_COUNT + 1 = {params.lock_count + 1} periods)",
    )
    return lock_edge


def check_latency(observed, edges_ps, lock_edge: int, params: Params = PARAMS) -> None:
    """Every tick after the lock edge's follows an edge by GLITCH_LEN + 2 from edge p."""
    tick_cycles = sample_edge(edges_ps) + params.glitch_len + 2
    expected = [int(t) for t in tick_cycles if t > lock_edge + 1]
    actual = [t for t in observed.ticks if lock_edge + 1 < t <= expected[-1]] if expected else []
    check(actual == expected, f"ticks in LOCKED {actual[:4]}..., the edges give {expected[:4]}...")


async def bench_for(dut) -> WclkBench:
    bench = WclkBench(dut, PARAMS)
    await bench.start()
    return bench


# Free run -----------------------------------------------------------------------------


@cocotb.test()
async def free_run(dut):
    """Ticks at NOM_FX from NOM_INT after the enabling edge; again after a re-enable."""
    bench = await bench_for(dut)
    params = PARAMS
    scenario = start_scenario(params)
    off = ENABLE_EDGE + 5 * params.nom_int + params.nom_int // 3
    scenario.set(off, "enable", 0)
    scenario.set(off + 77, "enable", 1)
    scenario.end = off + 78 + 6 * params.nom_int + 20
    _, observed = await bench.run(scenario, "free run")
    first = flywheel_fires(ENABLE_EDGE + params.nom_int, params.nom_fx, 6)
    second = flywheel_fires(off + 78 + params.nom_int, params.nom_fx, 6)
    expected = [int(t) for t in first if t <= off] + [int(t) for t in second if t < scenario.end]
    check(observed.ticks == expected, f"free-run ticks {observed.ticks}, NOM_FX gives {expected}")
    gaps = set(np.diff(observed.ticks[:5]))
    check(gaps <= {params.nom_int, params.nom_int + 1}, f"free-run spacing {gaps}")


# Acquisition and lock -----------------------------------------------------------------


@cocotb.test()
async def lock_every_rate(dut):
    """Every standard rate and an off-standard one, with a ppm offset and edge jitter: lock
    after LOCK_COUNT + 1 periods, the latency, period and rate."""
    bench = await bench_for(dut)
    params = PARAMS
    rng = rng_for("lock_every_rate")
    # Every rate at 300 MHz; the ends and 48 kHz at the other clocks, where they cost more.
    rates = STANDARD_RATES_HZ if params.clk_freq_hz == 300_000_000 else (32_000, 48_000, 192_000)
    for rate_hz in (*rates, OFF_STANDARD_HZ):
        period = params.clocks(rate_hz) * (1 + ppm_offset(rng))
        if not fits(params, period, 2 * half_width(int(period), params.tolerance)):
            bench.log.info("%d Hz: period %.1f clocks out of range at these parameters", rate_hz, period)
            continue
        scenario = start_scenario(params)
        count = params.lock_count + 7
        edges = scenario.wave.clock(
            400.0 + rng.uniform(0, period), period, count, rng=rng, jitter=jitter_clocks(params)
        )
        scenario.end = seen(edges[-1:], PARAMS)[0] + int(period) // 2
        trace, observed = await bench.run(scenario, f"{rate_hz} Hz")
        lock_edge = check_lock(observed, edges)
        check_latency(observed, edges, lock_edge)
        rate = observed.outputs["rate"][-1][1]
        expected_rate = RATE_OF_HZ.get(rate_hz, Rate.NONE)
        check(rate == expected_rate, f"{rate_hz} Hz: rate {rate}, expected {expected_rate}")
        shown = observed.outputs["period"][-1][1] / (1 << FRAC_W)
        check(
            abs(shown - period) < 3 + 3 * jitter_clocks(params),
            f"{rate_hz} Hz: period {shown:.2f} clocks, the clock's {period:.2f}",
        )


@cocotb.test()
async def lock_edge_phases(dut):
    """Both branches of the lock-edge rule at the nominal period: the lock edge's tick made
    (the interval shortened) and skipped (the interval stretched)."""
    bench = await bench_for(dut)
    params = PARAMS
    rng = rng_for("lock_edge_phases")
    period = params.nom_fx / (1 << FRAC_W)
    found = {}
    for _ in range(60):
        scenario = start_scenario(params)
        edges = scenario.wave.clock(400.0 + rng.uniform(0, period), period, params.lock_count + 4)
        scenario.end = seen(edges[-1:], PARAMS)[0] + int(period) // 2
        trace = WclkModel(params).run(scenario.stimulus())
        branch = "made" if trace.events_of("lock_tick") else "skipped"
        found.setdefault(branch, (scenario, edges))
        if len(found) == 2:
            break
    check(len(found) == 2, f"no phase found for both branches: {list(found)}")
    for branch, (scenario, edges) in found.items():
        _, observed = await bench.run(scenario, f"lock tick {branch}")
        lock_edge = check_lock(observed, edges)
        before = max(t for t in observed.ticks if t <= lock_edge)
        after = min(t for t in observed.ticks if t > lock_edge)
        if branch == "made":
            check(after == lock_edge + 1, f"lock tick in cycle {after}, expected {lock_edge + 1}")
            check(after - before >= int(period) // 2 + 1 - 1, f"shortened interval {after - before}")
        else:
            next_edge = (
                int(sample_edge(edges[params.lock_count + 2 : params.lock_count + 3])[0]) + params.glitch_len + 2
            )
            check(after == next_edge, f"after a skipped lock tick the next tick in {after}, expected {next_edge}")


@cocotb.test()
async def lock_edge_on_fire(dut):
    """A lock edge that falls on a flywheel fire, with a word clock below half the free-run
    rate: the fire's tick is the lock edge's, one flywheel interval after the last tick and
    less than half the new period (Change of reference); the bound checkers accept it."""
    bench = await bench_for(dut)
    params = PARAMS
    period = params.clocks(8_000)
    if not fits(params, period, 2 * half_width(int(period), params.tolerance)) or period < 2 * params.clocks(
        params.nominal_rate_hz
    ):
        bench.log.info("8 kHz: period %.1f clocks out of range or not below half the free-run rate", period)
        return
    lock_index = params.lock_count + 1
    # The free-run ticks (Free run) and the lock edge's cycle, p + GLITCH_LEN + 1 from the
    # sampling edge p of its pin edge: the first fire whose tick leaves room for the first
    # edge after enabling is the one the lock edge is put on, half a clock after the edge
    # that samples it.
    fires = flywheel_fires(ENABLE_EDGE + params.nom_int, params.nom_fx, int(lock_index * period) // params.nom_int + 8)
    span = lock_index * period
    target = int(fires[np.searchsorted(fires, span + 400 + params.glitch_len + 3)])
    start = target - 1 - (params.glitch_len + 2) - span + 0.5
    scenario = start_scenario(params)
    edges = scenario.wave.clock(start, period, params.lock_count + 3, duty=40 / period)
    scenario.end = seen(edges[-1:], PARAMS)[0] + int(params.nom_int) + 100
    trace = WclkModel(params).run(scenario.stimulus())
    lock_edge = seen(edges[lock_index : lock_index + 1], PARAMS)[0]
    check(trace.events_of("lock") == [lock_edge], f"test error: model lock edges {trace.events_of('lock')}")
    check(trace.events_of("lock_tick") == [lock_edge], "test error: the model skips the lock edge's tick")
    model_before = max(t for t in trace.ticks if t <= lock_edge)
    check(
        lock_edge + 1 in trace.ticks and lock_edge + 1 - model_before in (params.nom_int, params.nom_int + 1),
        f"test error: the model's lock tick is not a fire's (ticks {model_before}, {lock_edge + 1})",
    )
    _, observed = await bench.run(scenario, "lock edge on a fire")
    check(check_lock(observed, edges) == lock_edge, "lock edge not where the stimulus puts it")
    before = max(t for t in observed.ticks if t <= lock_edge)
    after = min(t for t in observed.ticks if t > lock_edge)
    gap = after - before
    check(after == lock_edge + 1, f"lock tick in cycle {after}, expected {lock_edge + 1}")
    # The fire's tick: one flywheel interval of the free-run period after the last.
    check(gap in (params.nom_int, params.nom_int + 1), f"lock-edge interval {gap}, the flywheel's {params.nom_int}")
    # Below (A_int >> 1) + 1 of the average before the lock edge's update: the case the
    # lock-edge rule's since_tick branch alone would not give.
    a_int = trace.average_at(lock_edge) >> FRAC_W
    check(gap < (a_int >> 1) + 1, f"lock-edge interval {gap} not below half the period {a_int}")
    check_latency(observed, edges, lock_edge)
    bench.log.info("lock edge on a fire: lock edge in cycle %d, tick %d clocks after the last", lock_edge, gap)


@cocotb.test()
async def long_run(dut):
    """More than 1,000 periods at the fastest standard rate in range, +100 ppm and jitter: one
    tick per word-clock edge, each GLITCH_LEN + 2 after it."""
    bench = await bench_for(dut)
    params = PARAMS
    rng = rng_for("long_run")
    period = params.clocks(192_000) * (1 - 100e-6)
    scenario = start_scenario(params)
    count = params.lock_count + 2 + 1000
    edges = scenario.wave.clock(400.0 + rng.uniform(0, period), period, count, rng=rng, jitter=jitter_clocks(params))
    scenario.end = seen(edges[-1:], PARAMS)[0] + int(period) // 2
    _, observed = await bench.run(scenario, "long run")
    lock_edge = check_lock(observed, edges)
    check_latency(observed, edges, lock_edge)
    after_lock = [t for t in observed.ticks if t > lock_edge + 1]
    check(
        len(after_lock) == count - (params.lock_count + 2),
        f"{len(after_lock)} ticks after the lock edge for {count - (params.lock_count + 2)} word-clock edges",
    )
    check(state_at(observed, scenario.end - 1) == State.LOCKED, "lost the lock in the long run")
    bench.log.info("long run: %d word-clock periods locked, one tick each", len(after_lock))


@cocotb.test()
async def min_period(dut):
    """MIN_PERIOD: a word clock of 128.3 clocks locks; ticks stay at least 64 clocks apart."""
    bench = await bench_for(dut)
    params = PARAMS
    scenario = start_scenario(params)
    edges = scenario.wave.clock(300.5, 128.3, params.lock_count + 60)
    scenario.end = seen(edges[-1:], PARAMS)[0] + 60
    _, observed = await bench.run(scenario, "MIN_PERIOD")
    lock_edge = check_lock(observed, edges)
    check_latency(observed, edges, lock_edge)
    check(int(np.diff(observed.ticks).min()) >= MIN_TICK_SPACING, "ticks closer than 64 clocks")


@cocotb.test()
async def slowest_rate(dut):
    """The slowest word clock in range, a few clocks inside MAX_PERIOD - W: it locks."""
    bench = await bench_for(dut)
    params = PARAMS
    period = params.max_period - half_width(params.max_period, params.tolerance) - 8.5
    scenario = start_scenario(params)
    edges = scenario.wave.clock(500.25, period, params.lock_count + 3)
    scenario.end = seen(edges[-1:], PARAMS)[0] + 100
    _, observed = await bench.run(scenario, "slowest rate")
    lock_edge = check_lock(observed, edges)
    check_latency(observed, edges, lock_edge)
    check(observed.outputs["rate"][-1][1] == Rate.NONE, "a rate for a clock below every window")


@cocotb.test()
async def lock_8k(dut):
    """An 8 kHz word clock, the slowest the counter must hold (PERIOD_W)."""
    bench = await bench_for(dut)
    params = PARAMS
    rng = rng_for("lock_8k")
    period = params.clocks(8_000) * (1 + ppm_offset(rng))
    scenario = start_scenario(params)
    edges = scenario.wave.clock(
        500.0 + rng.uniform(0, 100), period, params.lock_count + 3, rng=rng, jitter=jitter_clocks(params)
    )
    scenario.end = seen(edges[-1:], PARAMS)[0] + 100
    _, observed = await bench.run(scenario, "8 kHz")
    lock_edge = check_lock(observed, edges)
    check_latency(observed, edges, lock_edge)


# Glitches, missing and spurious edges -------------------------------------------------


def locked_48k(scenario: Scenario, rng, extra: int, skip=()) -> tuple[np.ndarray, float]:
    params = scenario.params
    period = params.clocks(48_000) * (1 + ppm_offset(rng))
    edges = scenario.wave.clock(
        400.0 + rng.uniform(0, period),
        period,
        params.lock_count + 2 + extra,
        rng=rng,
        jitter=jitter_clocks(params),
        skip=skip,
    )
    return edges, period


@cocotb.test()
async def glitches(dut):
    """Runs of 1 .. GLITCH_LEN - 1 samples in both phases are filtered (err_glitch only);
    runs of GLITCH_LEN and more are spurious edges (err_window, bad events); two of them
    before an undisturbed period lose the lock."""
    bench = await bench_for(dut)
    params = PARAMS
    rng = rng_for("glitches")
    scenario = start_scenario(params)
    short = list(range(1, params.glitch_len))
    edges, period = locked_48k(scenario, rng, extra=len(short) + 24)
    base = params.lock_count + 3
    t_edges = edges / CLK_PERIOD_PS
    for k, samples in enumerate(short):
        # A pulse of exactly `samples` clock periods covers that many clock edges.
        phase = 0.25 if k % 2 == 0 else 0.75
        scenario.wave.glitch(np.floor(t_edges[base + k] + phase * period) + 0.5, samples)
    index = base + len(short) + 1
    for samples in (params.glitch_len, params.glitch_len + 3):
        scenario.wave.glitch(np.floor(t_edges[index] + 0.75 * period) + 0.5, samples)
        index += 3
    for _ in range(2):
        scenario.wave.glitch(np.floor(t_edges[index] + 0.7 * period) + 0.5, params.glitch_len + 1)
        index += 1
    scenario.end = seen(edges[-1:], PARAMS)[0] + int(period) // 2
    _, observed = await bench.run(scenario, "glitches")
    check_lock(observed, edges)
    check(
        len(observed.pulses["err_glitch"]) == len(short),
        f"{len(observed.pulses['err_glitch'])} err_glitch pulses for {len(short)} short runs",
    )
    check(len(observed.pulses["err_window"]) >= 4, "the long runs were not spurious edges")


@cocotb.test()
async def missing_edges(dut):
    """Single missing edges (err_missing, the missing-edge tick), then two in a row; the
    clock goes on and is locked again. One tick per accepted edge or close in LOCKED."""
    bench = await bench_for(dut)
    params = PARAMS
    rng = rng_for("missing_edges")
    scenario = start_scenario(params)
    base = params.lock_count + 3
    skip = [base + 1, base + 5, base + 12, base + 13]
    edges, period = locked_48k(scenario, rng, extra=params.lock_count + 30, skip=skip)
    scenario.end = seen(edges[-1:], PARAMS)[0] + int(period) // 2
    _, observed = await bench.run(scenario, "missing edges")
    check_lock(observed, edges)
    check(len(observed.pulses["err_missing"]) >= 3, f"err_missing {observed.pulses['err_missing']}")
    # A tick decided in LOCKED follows a word-clock edge by GLITCH_LEN + 2 or comes with
    # err_missing (a window close); every err_missing comes with a tick.
    edge_ticks = set(int(t) for t in sample_edge(edges) + params.glitch_len + 2)
    missing = set(observed.pulses["err_missing"])
    for tick in observed.ticks:
        if state_at(observed, tick - 1) == State.LOCKED:
            check(tick in edge_ticks or tick in missing, f"tick in cycle {tick} in LOCKED: not an edge's nor a close's")
    check(missing <= set(observed.ticks), f"err_missing without a tick: {sorted(missing - set(observed.ticks))}")


@cocotb.test()
async def dropout(dut):
    """A dropout of many periods: HOLDOVER on the held period, then re-acquisition (holdover
    set through ACQUIRE) when the clock comes back with another phase."""
    bench = await bench_for(dut)
    params = PARAMS
    rng = rng_for("dropout")
    scenario = start_scenario(params)
    edges, period = locked_48k(scenario, rng, extra=4)
    back = edges[-1] / CLK_PERIOD_PS + period * (params.loss_count + 18) + rng.uniform(0, period)
    later = scenario.wave.clock(back, period, params.lock_count + 5, rng=rng, jitter=jitter_clocks(params))
    scenario.end = seen(later[-1:], PARAMS)[0] + int(period) // 2
    _, observed = await bench.run(scenario, "dropout")
    check_lock(observed, edges)
    holdover_from = change_cycles(observed.outputs["lock_state"], State.HOLDOVER)
    check(bool(holdover_from), "no HOLDOVER in the dropout")
    held = observed.outputs["period"][-1][1]
    held_ticks = ticks_between(observed, holdover_from[0] + 1, seen(later[:1], PARAMS)[0])
    gaps = set(int(g) for g in np.diff(held_ticks))
    p_int = None
    for cycle, value in observed.outputs["period"]:
        if cycle <= holdover_from[0] + 2:
            p_int = value >> FRAC_W
    check(gaps <= {p_int, p_int + 1}, f"HOLDOVER intervals {sorted(gaps)}, the held P_int {p_int}")
    check(state_at(observed, seen(later[:1], PARAMS)[0] + 1) == State.ACQUIRE, "the returning clock did not start ACQUIRE")
    check(observed.outputs["holdover"][-1][1] == 0 and held != 0, "not locked again after the dropout")
    check_lock(observed, later)


@cocotb.test()
async def frequency_step(dut):
    """48 kHz to 44.1 kHz without a gap: lost within two periods, HOLDOVER, locked at 44.1."""
    bench = await bench_for(dut)
    params = PARAMS
    rng = rng_for("frequency_step")
    scenario = start_scenario(params)
    edges, period = locked_48k(scenario, rng, extra=6)
    new_period = params.clocks(44_100) * (1 + ppm_offset(rng))
    step_at = edges[-1] / CLK_PERIOD_PS + new_period
    later = scenario.wave.clock(step_at, new_period, 2 * params.lock_count + 14, rng=rng, jitter=jitter_clocks(params))
    scenario.end = seen(later[-1:], PARAMS)[0] + int(new_period) // 2
    _, observed = await bench.run(scenario, "48 to 44.1 kHz")
    check_lock(observed, edges)
    lost = change_cycles(observed.outputs["lock_state"], State.HOLDOVER)
    if abs(new_period - period) + 4 * jitter_clocks(params) < half_width(int(period), params.tolerance):
        # A window this wide holds the new rate: the lock slides to it like a varispeed.
        check(not lost, "lost the lock to a rate inside the window")
        check(state_at(observed, scenario.end - 1) == State.LOCKED, "not locked after the step")
        return
    check(state_at(observed, scenario.end - 1) == State.LOCKED, "not locked at 44.1 kHz")
    check(observed.outputs["rate"][-1][1] == Rate.R44K1, f"rate {observed.outputs['rate'][-1][1]} at 44.1 kHz")
    check(bool(lost), "the step did not lose the lock")
    first_new = seen(later[:1], PARAMS)[0]
    # Within two periods at LOSS_COUNT = 2; each period of the new rate is at least one bad event.
    bound = max(2, params.loss_count) * int(new_period) + 10
    check(lost[0] - first_new <= bound, f"lost {lost[0] - first_new} clocks after the step, bound {bound}")


# Out of range -------------------------------------------------------------------------


@cocotb.test()
async def too_fast(dut):
    """Periods of 100 clocks (below MIN_PERIOD): err_range at every edge, never locked, the
    flywheel ticks on. Levels of GLITCH_LEN - 1 samples: filtered out entirely."""
    bench = await bench_for(dut)
    params = PARAMS
    scenario = start_scenario(params)
    edges = scenario.wave.clock(300.5, 100.0, 300)
    scenario.end = seen(edges[-1:], PARAMS)[0] + 2 * params.nom_int + 10
    _, observed = await bench.run(scenario, "periods of 100 clocks")
    check(State.LOCKED not in [v for _, v in observed.outputs["lock_state"]], "locked to a clock too fast")
    expected = [c + 1 for c in seen(edges[1:], PARAMS)]
    check(
        observed.pulses["err_range"] == expected,
        f"err_range {observed.pulses['err_range'][:4]}..., the edges give {expected[:4]}...",
    )
    gaps = set(int(g) for g in np.diff(observed.ticks))
    check(gaps <= {params.nom_int, params.nom_int + 1}, f"flywheel spacing {gaps} under a clock out of range")
    if params.glitch_len == 1:
        bench.log.info("GLITCH_LEN = 1: every level counts, no clock is filtered out entirely")
        return
    scenario = start_scenario(params)
    run = params.glitch_len - 1
    scenario.wave.clock(300.5, 2.0 * run, 400, duty=0.5)
    scenario.end = 300 + 2 * run * 400 + params.nom_int + 10
    _, observed = await bench.run(scenario, f"levels of {run} samples")
    check([v for _, v in observed.outputs["lock_state"]] == [0, State.FREERUN], "an edge from a clock filtered out")
    # Each high run ends as a glitch; the low runs are the level itself.
    glitch_count = len(observed.pulses["err_glitch"])
    check(glitch_count == 400, f"{glitch_count} err_glitch pulses for 400 runs")


@cocotb.test()
async def too_slow(dut):
    """A period longer than MAX_PERIOD: ACQUIRE times out MAX_PERIOD + 1 clocks after each
    edge (err_range) back to FREERUN; never locked."""
    bench = await bench_for(dut)
    params = PARAMS
    period = params.max_period * 1.08
    scenario = start_scenario(params)
    edges = scenario.wave.clock(700.5, period, 3)
    scenario.end = seen(edges[-1:], PARAMS)[0] + params.max_period + 20
    _, observed = await bench.run(scenario, "too slow")
    expected = [c + params.max_period + 2 for c in seen(edges, PARAMS)]
    check(observed.pulses["err_range"] == expected, f"err_range {observed.pulses['err_range']}, timeouts at {expected}")
    check(State.LOCKED not in [v for _, v in observed.outputs["lock_state"]], "locked to a clock too slow")
    check(state_at(observed, scenario.end - 1) == State.FREERUN, "not back in FREERUN after the timeout")


# Enable, reset, cfg_falling_edge ------------------------------------------------------


TARGETS = ("FREERUN", "ACQUIRE", "LOCKED", "HOLDOVER", "ACQUIRE_FROM_HOLDOVER")


def spans(trace, state: State) -> list[tuple[int, int]]:
    """[first, last] cycles of each stretch of a state in the model's trace."""
    result = []
    states = trace.states + [(1 << 40, State.OFF)]
    for (cycle, value), (following, _) in zip(states, states[1:]):
        if value == state:
            result.append((cycle, following - 1))
    return result


@cocotb.test()
async def enable_reset_states(dut):
    """enable low and reset, mid-period, in every state: no tick at the disabling edge, the
    state outputs cleared, the first tick NOM_INT after enabling again."""
    bench = await bench_for(dut)
    params = PARAMS
    rng = rng_for("enable_reset_states")
    period = params.clocks(192_000) if params.clocks(192_000) >= MIN_PERIOD else params.clocks(96_000)
    for target in TARGETS:
        for action in ("disable", "reset"):
            scenario = start_scenario(params)
            start = ENABLE_EDGE + 1.5 * params.nom_int + rng.uniform(0, period)
            first = scenario.wave.clock(start, period, params.lock_count + 4, rng=rng, jitter=jitter_clocks(params))
            back = first[-1] / CLK_PERIOD_PS + (params.loss_count + 5) * period + rng.uniform(0, period)
            scenario.wave.clock(back, period, params.lock_count + 4, rng=rng, jitter=jitter_clocks(params))
            scenario.end = int(back + (params.lock_count + 5) * period) + params.nom_int
            trace = WclkModel(params).run(scenario.stimulus())
            if target == "FREERUN":
                window = spans(trace, State.FREERUN)[0]
            elif target == "ACQUIRE":
                window = spans(trace, State.ACQUIRE)[0]
            elif target == "ACQUIRE_FROM_HOLDOVER":
                window = spans(trace, State.ACQUIRE)[-1]
            else:
                window = spans(trace, State[target])[0]
            at = int(rng.integers(window[0] + 1, max(window[0] + 2, window[1] - 1)))
            if target == "ACQUIRE_FROM_HOLDOVER":
                check(trace.value_at("holdover", at) == 1, "test error: the last ACQUIRE is not from HOLDOVER")
            length = int(rng.integers(1, 300 if action == "disable" else 10))
            if action == "disable":
                scenario.set(at, "enable", 0)
                scenario.set(at + length, "enable", 1)
            else:
                scenario.set(at, "rst_n", 0)
                scenario.set(at + length, "rst_n", 1)
            _, observed = await bench.run(scenario, f"{action} in {target}")
            check(state_at(observed, at) == State[target.split("_")[0]], f"{target}: not in the state at cycle {at}")
            check(state_at(observed, at + 1) == State.OFF, f"{action} in {target}: not OFF in cycle {at + 1}")
            check(not ticks_between(observed, at + 1, at + length), f"{action} in {target}: a tick while off")
            for name in ("locked", "holdover"):
                set_while_off = [c for c, v in observed.outputs[name] if at + 1 <= c <= at + length and v]
                check(not set_while_off, f"{action} in {target}: {name} set in cycles {set_while_off}")
            check(state_at(observed, at + length + 1) == State.FREERUN, f"{action} in {target}: not restarted")
            enabling = at + length + 1
            locks = [c for c in change_cycles(observed.outputs["lock_state"], State.LOCKED) if c > enabling]
            if not locks or locks[0] > enabling + params.nom_int:
                following = [t for t in observed.ticks if t > at]
                check(
                    bool(following) and following[0] == enabling + params.nom_int,
                    f"{action} in {target}: first tick {following[:1]} after enabling in {enabling}, "
                    f"NOM_INT {params.nom_int}",
                )


@cocotb.test()
async def falling_edge_mode(dut):
    """cfg_falling_edge = 1 with a low phase of 20 %: locked on the falls; the input changed
    while enabled has no effect until enable rises again, then the rises are the edges."""
    bench = await bench_for(dut)
    params = PARAMS
    rng = rng_for("falling_edge_mode")
    period = params.clocks(48_000) * (1 + ppm_offset(rng))
    scenario = start_scenario(params, falling=True)
    count = 2 * params.lock_count + 24
    falls = scenario.wave.clock(
        400.0 + rng.uniform(0, period), period, count, rng=rng, jitter=jitter_clocks(params), duty=0.2
    )
    t_falls = falls / CLK_PERIOD_PS
    rises = np.sort(scenario.wave.compile())[1::2]
    change = int(t_falls[params.lock_count + 4] + 0.5 * period)
    scenario.set(change, "cfg_falling_edge", 0)
    off = int(t_falls[params.lock_count + 8] + 0.5 * period)
    scenario.set(off, "enable", 0)
    scenario.set(off + 10, "enable", 1)
    scenario.end = seen(falls[-1:], PARAMS)[0] + int(period) // 2
    _, observed = await bench.run(scenario, "falling edge")
    lock_edge = check_lock(observed, falls)
    expected = [int(t) for t in sample_edge(falls) + params.glitch_len + 2 if lock_edge + 1 < t < off]
    check(
        ticks_between(observed, lock_edge + 2, off - 1) == expected,
        "ticks do not follow the falls before the re-enable",
    )
    relock = [c for c in change_cycles(observed.outputs["lock_state"], State.LOCKED) if c > off]
    check(bool(relock), "not locked again after the re-enable")
    expected = [int(t) for t in sample_edge(rises) + params.glitch_len + 2 if relock[0] < t < scenario.end]
    check(
        ticks_between(observed, relock[0] + 1, scenario.end)[: len(expected)] == expected,
        "ticks do not follow the rises after the re-enable",
    )
