"""Tests of the wclk-lock model (wclk_model.py) against the specification alone: its
worked figures (nominal periods, the window and rate tables, lock after LOCK_COUNT + 1
periods, the latency), values worked by hand from its formulas, and the equivalence of the
model's quiet-stretch skipping with plain cycle stepping. No simulator."""

import numpy as np
import pytest

from wclk_model import (
    FRAC_W,
    MIN_PERIOD,
    STANDARD_RATES_HZ,
    Params,
    Rate,
    State,
    WclkModel,
    classify,
    flywheel_fires,
    half_width,
    iir_seed,
    iir_update,
    nominal_period_fx,
    rate_window,
)
from wclk_stimulus import Scenario, Waveform, sample_edge, start_scenario

DEFAULT = Params()
# Enabled in cycle 8: the enabling edge is edge 9.
ENABLE_EDGE = 9


def run(scenario: Scenario, skip_quiet: bool = True):
    return WclkModel(scenario.params).run(scenario.stimulus(), skip_quiet=skip_quiet)


def edge_cycle(edge_ps, params: Params = DEFAULT) -> np.ndarray:
    """The cycle in which the filter shows an active edge (the latency table: p + G + 1)."""
    return sample_edge(edge_ps) + params.glitch_len + 1


def exact_clock(scenario: Scenario, first: float, periods) -> np.ndarray:
    """Active edges at first and then after each of the given periods (whole clocks, so
    that every measured period is exactly that number)."""
    edges = first + np.concatenate([[0], np.cumsum(periods)])
    return scenario.wave.pulses(edges, 40.0)


# Elaboration values -------------------------------------------------------------------


def test_nominal_period():
    assert DEFAULT.nom_fx == 1_600_000 and DEFAULT.nom_int == 6250
    fx = nominal_period_fx(300_000_000, 44_100)
    assert fx == 1_741_497
    assert (fx >> FRAC_W, fx & 0xFF) == (6802, 185)


def test_rate_windows_300mhz():
    table = {
        32_000: (9083, 9667),
        44_100: (6591, 7015),
        48_000: (6055, 6445),
        88_200: (3296, 3507),
        96_000: (3028, 3222),
        176_400: (1648, 1753),
        192_000: (1514, 1611),
    }
    for rate, window in table.items():
        assert rate_window(300_000_000, rate) == window
    assert classify(6055, DEFAULT) == Rate.R48K and classify(6445, DEFAULT) == Rate.R48K
    assert classify(6054, DEFAULT) == Rate.NONE and classify(6446, DEFAULT) == Rate.NONE
    assert classify(7015, DEFAULT) == Rate.R44K1 and classify(7016, DEFAULT) == Rate.NONE
    assert classify(1514, DEFAULT) == Rate.R192K and classify(1513, DEFAULT) == Rate.NONE
    assert classify(0, DEFAULT) == Rate.NONE


@pytest.mark.parametrize("clk", [50_000_000, 123_456_789, 300_000_000, 600_000_000])
def test_rate_windows_disjoint(clk):
    windows = sorted(rate_window(clk, rate) for rate in STANDARD_RATES_HZ)
    for (_, hi), (lo, _) in zip(windows, windows[1:]):
        assert hi < lo


def test_window_table_300mhz():
    # The specification's table of windows at 300 MHz for each standard rate.
    table = [(9375, 75), (6802, 55), (6250, 50), (3401, 28), (3125, 26), (1700, 15), (1562, 14)]
    for a_int, w in table:
        assert half_width(a_int, 8) == w
    assert half_width(6250, 8) == 50 and (6250 - 50, 6250 + 50) == (6200, 6300)
    # W stays below A_int / 8 + 3 at the widest tolerance, so A_int - W > 0.
    for a_int in (MIN_PERIOD, 1000, 65535, (1 << 24) - 1):
        assert half_width(a_int, 128) < a_int / 8 + 3


def test_parameter_ranges():
    with pytest.raises(ValueError):
        Params(lock_count=0)
    with pytest.raises(ValueError):
        Params(clk_freq_hz=600_000_000, period_w=16)
    assert Params(clk_freq_hz=600_000_000, period_w=17).max_period == 131071
    assert Params(clk_freq_hz=524_000_000, period_w=16)
    assert Params.from_hdl(Params(tolerance=3).hdl()) == Params(tolerance=3)


# Average ------------------------------------------------------------------------------


def test_iir_hand_worked():
    # Seed with 100: S = 100 << 14, A = 100.0. Update with 164: S - S/64 + 164 << 8
    # = 1638400 - 25600 + 41984 = 1654784, A = 1654784 >> 6 = 25856 = 101.0 clocks.
    state = iir_seed(100)
    assert state == 1_638_400 and state >> 6 == 100 << 8
    state = iir_update(state, 164)
    assert state == 1_654_784 and state >> 6 == 101 << 8
    # A constant period keeps A exact.
    state = iir_seed(6250)
    for _ in range(500):
        state = iir_update(state, 6250)
    assert state >> 6 == 6250 << 8


def test_iir_alternating_measurements():
    # 44.1 kHz at 300 MHz measures 6802 or 6803 (mean 6802.721); the average settles to
    # the mean of the measurements within 2^-K clock.
    period = 300e6 / 44_100
    edges = np.floor(np.arange(3000) * period)
    measured = np.diff(edges).astype(int)
    state = iir_seed(int(measured[0]))
    for m in measured[1:]:
        state = iir_update(state, int(m))
    mean = measured[-200:].mean()
    assert abs((state >> 6) / 256 - mean) < 2**-6 + 1 / 256


# Free run -----------------------------------------------------------------------------


def test_free_run_48k():
    scenario = start_scenario(DEFAULT)
    scenario.end = ENABLE_EDGE + 6250 * 6 + 1
    trace = run(scenario)
    assert trace.ticks == [ENABLE_EDGE + 6250 * k for k in range(1, 7)]
    assert trace.states == [(0, State.OFF), (ENABLE_EDGE, State.FREERUN)]
    assert trace.outputs["period"] == [(0, 0)] and trace.outputs["rate"] == [(0, 0)]


def test_free_run_fraction_44k1():
    # NOM_FX = 6802 + 185/256: the steps carry at 185 + 185 = 370 and 114 + 185 = 299, not
    # at 43 + 185 = 228: intervals 6802, 6803, 6803, 6802 after the first tick.
    params = Params(nominal_rate_hz=44_100)
    scenario = start_scenario(params)
    scenario.end = ENABLE_EDGE + 6803 * 400
    trace = run(scenario)
    ticks = np.array(trace.ticks)
    assert ticks[0] == ENABLE_EDGE + 6802
    assert list(np.diff(ticks[:5])) == [6802, 6803, 6803, 6802]
    assert np.array_equal(ticks, flywheel_fires(ENABLE_EDGE + 6802, params.nom_fx, len(ticks)))
    # Long-run rate: the period of NOM_FX within 2^-F clock.
    mean = (ticks[-1] - ticks[0]) / (len(ticks) - 1)
    assert abs(mean - params.nom_fx / 256) < 1 / 256


# Acquisition and lock -----------------------------------------------------------------


def test_lock_after_lock_count_periods():
    scenario = start_scenario(DEFAULT)
    edges = exact_clock(scenario, 1000.5, [6250] * 12)
    scenario.end = int(edges[-1] // 2000) + 200
    trace = run(scenario)
    seen = edge_cycle(edges)
    # The first edge enters ACQUIRE; the LOCK_COUNT-th in-window period after the seed (the
    # ninth edge after the first) is the lock edge.
    assert trace.states[2] == (seen[0] + 1, State.ACQUIRE)
    assert trace.states[3] == (seen[9] + 1, State.LOCKED)
    assert trace.events_of("lock") == [seen[9]]
    assert trace.value_at("locked", seen[9] + 1) == 1 and trace.value_at("holdover", seen[9] + 1) == 0
    # A = 6250.0 exactly; P := A at the lock edge, period shows P one clock later.
    assert trace.average_at(seen[9] + 1) == 6250 << 8
    assert trace.outputs["period"][1] == (seen[9] + 2, 6250 << 8)
    assert trace.outputs["rate"][1] == (seen[9] + 2, Rate.R48K)
    # Latency GLITCH_LEN + 2 from edge p at every accepted edge.
    locked_ticks = [t for t in trace.ticks if t > seen[9] + 1]
    assert locked_ticks == list(sample_edge(edges[10:]) + DEFAULT.glitch_len + 2)
    assert not any(trace.pulses.values())


def test_lock_count_one():
    params = Params(lock_count=1)
    scenario = start_scenario(params)
    edges = exact_clock(scenario, 700.5, [3125] * 4)
    scenario.end = int(edges[-1] // 2000) + 100
    trace = run(scenario)
    seen = edge_cycle(edges, params)
    assert (seen[2] + 1, State.LOCKED) in trace.states


@pytest.mark.parametrize(
    "first, since, made",
    [
        # Flywheel ticks at 9 + 6250 k; the lock edge y = p0 + 9 * 6250 + 5 sees
        # since_tick = (p0 + 5 - 6259) mod 6250; p0 = 9379 gives 3125 = A_int >> 1.
        (9378.5, 3125, True),
        (9377.5, 3124, False),
        (6252.5, 6249, True),  # the flywheel fires in the lock edge's cycle
        (6253.5, 0, False),  # a flywheel tick in the lock edge's cycle itself
    ],
)
def test_lock_edge_rule(first, since, made):
    scenario = start_scenario(DEFAULT)
    edges = exact_clock(scenario, first, [6250] * 11)
    scenario.end = int(edges[-1] // 2000) + 100
    trace = run(scenario)
    lock_cycle = int(edge_cycle(edges)[9])
    before = max(t for t in trace.ticks if t <= lock_cycle)
    assert lock_cycle - before == since
    after = [t for t in trace.ticks if t > lock_cycle]
    if made:
        assert trace.events_of("lock_tick") == [lock_cycle] and after[0] == lock_cycle + 1
        # Shortened: since_tick + 1, at least (A_int >> 1) + 1 or a flywheel interval.
        assert after[0] - before == since + 1
    else:
        assert trace.events_of("lock_skip") == [lock_cycle]
        # Stretched: the next tick is that of the next edge, at most half + A_int + W.
        assert after[0] == sample_edge(edges[10]) + 6
        assert after[0] - before <= 3125 + 6250 + 50


def test_skipped_lock_tick_gap_one_over_guarantee():
    # The lock edge's update can lower A_int >> 1 by one: A = 6250.0 (half 3125) and a lock
    # period of 6200 give A' = 6250 - 50/64, A'_int = 6249, half' = 3124, W' = 50. With
    # since_tick = 3124 at the lock edge the tick is skipped and the gap is
    # 3124 + 6249 + 50 + 1 = 9424, one more than (A'_int >> 1) + A'_int + W' = 9423.
    scenario = start_scenario(DEFAULT)
    # p0 = 9378 gives since_tick 3124 with periods of 6250; the lock period is 50 short.
    edges = exact_clock(scenario, 9377.5 + 50, [6250] * 8 + [6200, 6299])
    scenario.end = int(edges[-1] // 2000) + 100
    trace = run(scenario)
    lock_cycle = int(edge_cycle(edges)[9])
    assert trace.events_of("lock_skip") == [lock_cycle]
    average = trace.average_at(lock_cycle + 1)
    assert average >> FRAC_W == 6249 and half_width(6249, 8) == 50
    before = max(t for t in trace.ticks if t <= lock_cycle)
    after = min(t for t in trace.ticks if t > lock_cycle)
    assert lock_cycle - before == 3124
    assert after - before == 9424 == (6249 >> 1) + 6249 + 50 + 1


def test_lock_tick_by_fire_below_half_period():
    # The lock-edge rule makes the tick when the flywheel fires in the lock edge's cycle,
    # whatever since_tick is. With a word clock below half the nominal rate the interval is
    # then a flywheel interval, shorter than half of the new P_int: at 192 kHz nominal
    # (NOM_FX = 1562.5 clocks) and an 8 kHz clock (37500) it is 1562 or 1563 clocks where
    # P_int >> 1 is 18750. The flywheel fires at 8 + floor(k * 1562.5); k = 217 gives 339070,
    # the lock edge of a clock whose first edge is sampled at p0 = 339070 - 9 * 37500 - 5.
    params = Params(nominal_rate_hz=192_000)
    assert params.nom_fx == 400_000
    scenario = start_scenario(params)
    edges = exact_clock(scenario, 1564.5, [37500] * 10)
    scenario.end = int(edges[-1] // 2000) + 100
    trace = run(scenario)
    lock_cycle = int(edge_cycle(edges, params)[9])
    assert lock_cycle == 339070 and trace.events_of("lock_tick") == [lock_cycle]
    before = max(t for t in trace.ticks if t <= lock_cycle)
    assert lock_cycle + 1 - before in (1562, 1563)
    assert 2 * (lock_cycle + 1 - before) < trace.value_at("period", lock_cycle + 2) >> FRAC_W
    assert lock_cycle + 1 - before >= MIN_PERIOD // 2


# Window -------------------------------------------------------------------------------


def test_acquire_window_edge():
    # Seeded with 6250 (A_int 6250, W 50): a period of 6300 is in the window, 6301 not.
    for period, in_window in ((6300, True), (6301, False), (6200, True), (6199, False)):
        scenario = start_scenario(DEFAULT)
        edges = exact_clock(scenario, 1000.5, [6250, period])
        scenario.end = int(edges[-1] // 2000) + 50
        trace = run(scenario)
        seen = edge_cycle(edges)
        if in_window:
            assert trace.pulses["err_window"] == []
        else:
            assert trace.pulses["err_window"] == [seen[2] + 1]


def test_locked_edge_at_window_close():
    # Locked on 6250 exactly: the close is at count = A_int + W = 6300. An edge seen there
    # is accepted (one tick, not missing); one clock later the close has made the
    # missing-edge tick and the edge is out of the flywheel's window: two bad events, lost.
    for late, lost in ((50, False), (51, True)):
        scenario = start_scenario(DEFAULT)
        edges = exact_clock(scenario, 1000.5, [6250] * 10 + [6250 + late, 6250])
        scenario.end = int(edges[-1] // 2000) + 50
        trace = run(scenario)
        seen = edge_cycle(edges)
        if lost:
            assert trace.pulses["err_missing"] == [seen[11] - 1 + 1]
            assert trace.pulses["err_window"] == [seen[11] + 1]
            assert (seen[11] + 1, State.HOLDOVER) in trace.states
        else:
            assert trace.pulses["err_missing"] == [] and trace.pulses["err_window"] == []
            assert seen[11] + 1 in trace.ticks
            assert trace.state_at(seen[12] + 1) == State.LOCKED


def test_spurious_edges_and_loss():
    # One spurious edge costs a bad event; a second before an undisturbed period ends
    # loses the lock, a second after it does not.
    for gap_periods, lost in ((1, True), (2, False)):
        scenario = start_scenario(DEFAULT)
        edges = exact_clock(scenario, 1000.5, [6250] * 16)
        spurious = edges[11] / 2000 + 3000.25
        scenario.wave.pulses([spurious, spurious + 6250 * gap_periods], 40.0, active=False)
        scenario.end = int(edges[-1] // 2000) + 50
        trace = run(scenario)
        assert len(trace.pulses["err_window"]) == 2
        assert (State.HOLDOVER in [s for _, s in trace.states]) == lost


# Holdover -----------------------------------------------------------------------------


def test_holdover_accumulation():
    # Nine periods of 6250 lock with A = 6250.0; one more of 6256 updates it to
    # S = 102400000 - 1600000 + 1601536 = 102401536, A = 1600024 = 6250 + 24/256. Then the
    # clock stops: the first close is A_int + W = 6300 after the last tick, every later
    # fire P_int + carry with the fraction from 0: a carry at the 11th step (11 * 24 >= 256).
    scenario = start_scenario(DEFAULT)
    edges = exact_clock(scenario, 1000.5, [6250] * 9 + [6256])
    scenario.end = int(edges[-1] // 2000) + 6300 + 6250 * 40
    trace = run(scenario)
    seen = edge_cycle(edges)
    last = int(seen[10])
    assert trace.average_at(last + 1) == 1_600_024
    after = [t for t in trace.ticks if t > last + 1]
    close = last + 6300
    assert after[0] == close + 1
    assert trace.pulses["err_missing"][:2] == [close + 1, close + 6250 + 1]
    assert (close + 6250 + 1, State.HOLDOVER) in trace.states
    expected = flywheel_fires(close, 1_600_024, len(after)) + 1
    assert np.array_equal(after, expected)
    assert list(np.diff(after[:12])) == [6250] * 10 + [6251]
    # The held period shows as period, the rate stays 48 kHz, holdover is set.
    assert trace.value_at("period", close + 6250 + 3) == 1_600_024
    assert trace.value_at("holdover", close + 6250 + 1) == 1


def test_reacquire_from_holdover():
    scenario = start_scenario(DEFAULT)
    edges = exact_clock(scenario, 1000.5, [6250] * 12)
    restart = edges[-1] / 2000 + 6250 * 6 + 1234.5
    later = exact_clock(scenario, restart, [6802] * 12)
    scenario.end = int(later[-1] // 2000) + 100
    trace = run(scenario)
    seen = edge_cycle(later)
    # ACQUIRE entered from HOLDOVER keeps holdover set and the held period.
    assert trace.state_at(seen[0] + 1) == State.ACQUIRE
    assert trace.value_at("holdover", seen[0] + 1) == 1
    assert trace.value_at("period", seen[5]) == 6250 << 8
    assert trace.state_at(seen[9] + 1) == State.LOCKED
    assert trace.value_at("holdover", seen[9] + 1) == 0
    assert trace.value_at("rate", seen[11]) == Rate.R44K1


# Range --------------------------------------------------------------------------------


def test_too_slow_times_out():
    # 70000 clocks: the counter reaches MAX_PERIOD + 1 = 65536 in ACQUIRE: timeout.
    scenario = start_scenario(DEFAULT)
    edges = exact_clock(scenario, 1000.5, [70000] * 3)
    scenario.end = int(edges[-1] // 2000) + 70000
    trace = run(scenario)
    seen = edge_cycle(edges)
    for k in range(3):
        assert seen[k] + 65536 in trace.events_of("timeout")
        assert seen[k] + 65536 + 1 in trace.pulses["err_range"]
    assert State.LOCKED not in [s for _, s in trace.states]


def test_too_fast_out_of_range():
    scenario = start_scenario(DEFAULT)
    edges = exact_clock(scenario, 1000.5, [127] * 30)
    scenario.wave = Waveform()
    edges = scenario.wave.pulses(1000.5 + 127 * np.arange(30), 60.0)
    scenario.end = int(edges[-1] // 2000) + 200
    trace = run(scenario)
    seen = edge_cycle(edges)
    assert trace.pulses["err_range"] == list(seen[1:] + 1)
    assert State.LOCKED not in [s for _, s in trace.states]


def test_min_period_locks():
    scenario = start_scenario(DEFAULT)
    edges = scenario.wave.pulses(1000.5 + 128 * np.arange(30), 60.0)
    scenario.end = int(edges[-1] // 2000) + 200
    trace = run(scenario)
    assert trace.state_at(int(edge_cycle(edges)[9]) + 1) == State.LOCKED
    ticks = np.array(trace.ticks)
    assert np.diff(ticks).min() >= 64


# Glitch filter ------------------------------------------------------------------------


@pytest.mark.parametrize("glitch_len", [1, 4, 16])
def test_glitch_filter_runs(glitch_len):
    params = Params(glitch_len=glitch_len)
    for samples in range(1, glitch_len + 2):
        scenario = start_scenario(params)
        # A pulse over `samples` clock edges: edges 1001 .. 1000 + samples.
        scenario.wave.glitch(1000.5, samples)
        scenario.end = 1100
        trace = run(scenario)
        stim_level_change = samples >= glitch_len
        edges = trace.events_of("edge")
        if stim_level_change:
            # Sampled at edge p = 1001, the level rises in cycle p + G + 1.
            assert edges == [1001 + glitch_len + 1]
            assert trace.pulses["err_glitch"] == []
        else:
            assert edges == []
            # The run ends in cycle 1002 + samples; glitch one clock later, err one more.
            assert trace.pulses["err_glitch"] == [1002 + samples + 2]


# Enable and reset ---------------------------------------------------------------------


def test_disable_in_locked():
    scenario = start_scenario(DEFAULT)
    edges = exact_clock(scenario, 1000.5, [6250] * 14)
    seen = edge_cycle(edges)
    off = int(seen[12]) + 1000
    scenario.set(off, "enable", 0)
    scenario.set(off + 500, "enable", 1)
    scenario.end = off + 500 + 6250 * 2 + 10
    trace = run(scenario)
    assert (off + 1, State.OFF) in trace.states
    assert trace.value_at("locked", off + 1) == 0
    assert trace.value_at("period", off + 1) != 0 and trace.value_at("period", off + 2) == 0
    # Restarted: the first tick NOM_INT after the enabling edge.
    assert [t for t in trace.ticks if t > off] == [off + 501 + 6250, off + 501 + 12500]


def test_no_tick_on_disabling_edge():
    scenario = start_scenario(DEFAULT)
    # The flywheel fires in cycle 9 + 6249; enable sampled low at that edge.
    scenario.set(9 + 6249, "enable", 0)
    scenario.end = 9 + 6250 * 2
    trace = run(scenario)
    assert trace.ticks == []


def test_reset_mid_run():
    scenario = start_scenario(DEFAULT)
    edges = exact_clock(scenario, 1000.5, [6250] * 14)
    seen = edge_cycle(edges)
    release = int(seen[11]) + 14
    scenario.set(release - 4, "rst_n", 0)
    scenario.set(release, "rst_n", 1)
    scenario.end = release + 6250 * 3
    trace = run(scenario)
    assert trace.state_at(release - 3) == State.OFF
    assert trace.value_at("period", release - 3) == 0 and trace.value_at("locked", release - 3) == 0
    # enable is still high: the edge after the release starts the flywheel from OFF.
    assert trace.state_at(release + 1) == State.FREERUN
    assert [t for t in trace.ticks if t > seen[11] + 2][:2] == [release + 1 + 6250, release + 1 + 12500]


def test_cfg_falling_edge_sampled_at_enable():
    scenario = start_scenario(DEFAULT, falling=True)
    # Falling edges every 6250 with a low phase of 500 clocks (asymmetric duty).
    edges = scenario.wave.pulses(1000.5 + 6250 * np.arange(14), 500.0)
    scenario.set(3000, "cfg_falling_edge", 0)  # no effect until the next enable
    scenario.end = int(edges[-1] // 2000) + 100
    trace = run(scenario)
    seen = edge_cycle(edges)
    assert trace.state_at(int(seen[9]) + 1) == State.LOCKED
    assert trace.ticks[-1] == sample_edge(edges[-1]) + 6


# Tracking of the window bound after a re-phase ------------------------------------------

# GLITCH_LEN 1, where two active edges can be seen two cycles apart. Locked on 6272 clocks
# (A = 6272.0, W = 2 + 6272 * 8 / 1024 = 51); the accepted edge k of a 6271-clock period
# updates S = (6272 << 14) - (6272 << 8) + (6271 << 8) = (6272 << 14) - 256: A = 6272 - 4/256,
# A_int 6271, W 50, so that its settled close is A_int + W = 6321 after it where the previous
# bounds gave 6323. With the first edge at 1000.5 (sampled at edge 1001, seen in cycle 1003),
# the lock edge is seen in cycle 1003 + 9 * 6272 = 57451 and k in r = 1003 + 10 * 6272 + 6271
# = 69994.
GLITCH_1 = {"glitch_len": 1}
K_SEEN = 69994
A_AFTER_K = (6272 << 8) - 4


def step_at_k(params: Params, base: int = 6272, lowered: int = 6271) -> tuple[Scenario, float]:
    """Locked on base, then the accepted edge k after a period of lowered; returns the scenario
    and k's pin time in clocks."""
    scenario = start_scenario(params)
    edges = exact_clock(scenario, 1000.5, [base] * 10 + [lowered])
    return scenario, edges[-1] / 2000


def add_edge(scenario: Scenario, reference: float, offset: int) -> None:
    """An active edge seen offset clocks after the edge at reference (clocks, x.5): the pin low
    for the one sample edge reference + offset - 0.5, high again at the next (GLITCH_LEN 1)."""
    scenario.wave.glitch(reference + offset - 1.0, 1.0)


def run_both(scenario: Scenario):
    """The trace, checked equal with the quiet stretches skipped and stepped."""
    fast = run(scenario)
    slow = run(scenario, skip_quiet=False)
    assert fast.ticks == slow.ticks and fast.outputs == slow.outputs and fast.pulses == slow.pulses
    assert fast.events == slow.events and fast.states == slow.states
    return fast


@pytest.mark.parametrize("offset", [2, 3])
def test_loss_within_three_clocks_of_accepted_edge(offset):
    # LOSS_COUNT 1: the edge offset clocks after k, in LOCKED, is out of the window (fw_count
    # is above 2 W there), err_window, and loses the lock at once. The countdown still tracks
    # win_hi - count - 1 through cycle r + 3, so the first HOLDOVER fire is at r + 6321 =
    # 76315, its tick 76316, 6321 after k's tick in 69995. Then steps of P = A = 6271 + 252/256
    # with the fraction from 0: 252 (no carry, 6271), 504 (carry, 6272), 248 + 252 = 500
    # (carry, 6272): the fires are at 76315 + floor(j * A / 256).
    params = Params(loss_count=1, **GLITCH_1)
    scenario, k_at = step_at_k(params)
    add_edge(scenario, k_at, offset)
    scenario.end = K_SEEN + 4 * 6321
    trace = run_both(scenario)
    assert trace.events_of("accept")[-1] == K_SEEN and trace.average_at(K_SEEN + 1) == A_AFTER_K
    assert half_width(6272, 8) == 51 and half_width(A_AFTER_K >> FRAC_W, 8) == 50
    assert trace.events_of("reject") == [K_SEEN + offset]
    assert trace.pulses == {"err_glitch": [], "err_window": [K_SEEN + offset + 1], "err_range": [], "err_missing": []}
    assert trace.states[-2:] == [(57452, State.LOCKED), (K_SEEN + offset + 1, State.HOLDOVER)]
    assert trace.value_at("holdover", K_SEEN + offset + 1) == 1
    after = [t for t in trace.ticks if t > K_SEEN + 1]
    assert K_SEEN + 1 in trace.ticks and after[0] == 76316 == K_SEEN + 1 + 6271 + 50
    assert list(np.diff(after)) == [6271, 6272, 6272][: len(after) - 1]
    assert np.array_equal(after, flywheel_fires(76315, A_AFTER_K, len(after)) + 1)


@pytest.mark.parametrize("base, lowered, close", [(6272, 6271, 6321), (6275, 6274, 6325)])
def test_disturbed_within_three_clocks_closes_at_settled_bound(base, lowered, close):
    # LOSS_COUNT 2: the edge two clocks after k is one bad event; the period is disturbed and
    # closes at the flywheel's fire, k + A_int + W with the settled bounds: 6321 where k lowers
    # W (51 to 50), 6325 where it does not (6275 and 6274 + 252/256 both have W = 51). The close
    # is a missing edge, the second bad event: HOLDOVER from the cycle after it.
    params = Params(loss_count=2, **GLITCH_1)
    scenario, k_at = step_at_k(params, base, lowered)
    add_edge(scenario, k_at, 2)
    k_seen = 1003 + 10 * base + lowered
    scenario.end = k_seen + 3 * close
    trace = run_both(scenario)
    average = trace.average_at(k_seen + 1)
    assert average == (base << 8) - 4 and (average >> FRAC_W) + half_width(average >> FRAC_W, 8) == close
    assert trace.pulses["err_window"] == [k_seen + 3]
    assert trace.pulses["err_missing"] == [k_seen + close + 1]
    assert trace.states[-1] == (k_seen + close + 1, State.HOLDOVER)
    assert [t for t in trace.ticks if t > k_seen + 1][0] == k_seen + 1 + close


def test_loss_within_three_clocks_of_lock_edge():
    # The lock edge's update lowers W: seeded with 6272, seven updates with 6272 and the lock
    # edge's with 6271 give A = 6272 - 4/256 as above. The first edge at 3000.5 puts the lock
    # edge in y = 3003 + 8 * 6272 + 6271 = 59450, 3191 clocks after the free-run tick in
    # 9 + 9 * 6250 = 56259: at least A_int >> 1 = 3136 of the average before the update, so
    # the lock edge's tick is made, in 59451. An edge two clocks later loses the lock
    # (LOSS_COUNT 1); the first HOLDOVER fire is at y + 6321 = 65771, its tick 65772.
    params = Params(loss_count=1, **GLITCH_1)
    scenario = start_scenario(params)
    edges = exact_clock(scenario, 3000.5, [6272] * 8 + [6271])
    add_edge(scenario, edges[-1] / 2000, 2)
    lock_edge = 59450
    scenario.end = lock_edge + 3 * 6321
    trace = run_both(scenario)
    assert trace.events_of("lock_tick") == [lock_edge] and trace.average_at(lock_edge + 1) == A_AFTER_K
    assert trace.pulses["err_window"] == [lock_edge + 3] and trace.pulses["err_missing"] == []
    assert trace.states[-2:] == [(lock_edge + 1, State.LOCKED), (lock_edge + 3, State.HOLDOVER)]
    after = [t for t in trace.ticks if t > 56259]
    assert after[:2] == [lock_edge + 1, 65772] and after[1] - after[0] == 6321
    assert np.array_equal(after[1:], flywheel_fires(65771, A_AFTER_K, len(after) - 1) + 1)


def test_edge_in_holdover_restarts_count_not_flywheel():
    # After the loss two clocks after k, an edge in r + 4 in HOLDOVER enters ACQUIRE and
    # restarts count; the flywheel counts on from the value the tracking left in r + 4
    # (win_hi - 4): the fire, now of ACQUIRE, is still at r + 6321, with holdover kept.
    params = Params(loss_count=1, **GLITCH_1)
    scenario, k_at = step_at_k(params)
    add_edge(scenario, k_at, 2)
    add_edge(scenario, k_at, 4)
    scenario.end = K_SEEN + 2 * 6321
    trace = run_both(scenario)
    assert trace.states[-2:] == [(K_SEEN + 3, State.HOLDOVER), (K_SEEN + 5, State.ACQUIRE)]
    assert trace.value_at("holdover", K_SEEN + 5) == 1
    after = [t for t in trace.ticks if t > K_SEEN + 1]
    assert after == [76316, 76316 + 6271]


# The model's quiet-stretch skipping ---------------------------------------------------


@pytest.mark.parametrize("seed", range(6))
def test_skipping_equals_stepping(seed):
    rng = np.random.default_rng(seed)
    params = [DEFAULT, Params(glitch_len=2, lock_count=2, loss_count=1, tolerance=64)][seed % 2]
    scenario = start_scenario(params)
    stimulus_end = 500.5
    for _ in range(5):
        period = rng.choice([128.0, 300.7, 1562.5, 3000.0])
        count = int(rng.integers(2, 14))
        scenario.wave.clock(stimulus_end, period, count, rng=rng, jitter=3.0, skip=[int(rng.integers(0, count))])
        stimulus_end += period * count + rng.uniform(100, 3000)
        for _ in range(3):
            scenario.wave.glitch(rng.uniform(500, stimulus_end), rng.uniform(0.5, 6))
    scenario.set(int(stimulus_end * 0.6), "enable", 0)
    scenario.set(int(stimulus_end * 0.6) + 37, "enable", 1)
    scenario.end = int(stimulus_end) + 4000
    fast = run(scenario)
    slow = run(scenario, skip_quiet=False)
    assert fast.ticks == slow.ticks
    assert fast.outputs == slow.outputs and fast.pulses == slow.pulses
    assert fast.events == slow.events and fast.averages == slow.averages
