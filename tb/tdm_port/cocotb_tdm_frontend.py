"""Cocotb unit tests of tdm_bclk_frontend through tb_tdm_frontend: BCLK and the lines are
driven as pins along one timeline, the framer's run level (monitor) as a synchronous input,
and every output is compared in every clock with a reference computed here from the
specification's pin timing (the capture edge C, the synchronized lines from C+1, the edge
strobe from C+1 to C+2) and its BCLK loss count; each test also checks its case directly.
"""

from __future__ import annotations

import json
import os
import random

import cocotb
import numpy as np
from cocotb.triggers import Timer
from cocotb.utils import get_sim_time

from tdm_bus import CLK_PERIOD_PS, CLK_T0_PS, EDGE_GUARD_PS, OutputMonitor, capture_edge, drive, edge_time, start_clock

PARAMS_ENV = "TDM_HDL_PARAMS"
BCLK_LOSS_CLKS = 4096
MIN_PHASE_CLKS = 5
RESET_CLKS = 4
# Synchronous inputs of cycle j are driven a quarter clock after edge j and sampled at
# edge j+1; outputs are read three quarters into the cycle.
INPUT_OFFSET_PS = CLK_PERIOD_PS // 4
READ_OFFSET_PS = 3 * CLK_PERIOD_PS // 4
OUTPUTS = ("bclk_rise", "bclk_fall", "lines", "timeout")
MAX_REPORTED = 8


def lines_count() -> int:
    return int(json.loads(os.environ.get(PARAMS_ENV, "{}")).get("LINES", 2))


def case_rng(name: str) -> random.Random:
    return random.Random(f"{cocotb.RANDOM_SEED}:{name}")


def guard(time_ps: int) -> int:
    """time_ps moved later, if needed, to keep EDGE_GUARD_PS from every clk edge (a pin
    change on a clock edge would race it in a simulation)."""
    offset = (time_ps - CLK_T0_PS) % CLK_PERIOD_PS
    if offset < EDGE_GUARD_PS:
        return time_ps + EDGE_GUARD_PS - offset
    if offset > CLK_PERIOD_PS - EDGE_GUARD_PS:
        return time_ps + (CLK_PERIOD_PS - offset) + EDGE_GUARD_PS
    return time_ps


class FrontendPlan:
    """The pins (BCLK and the lines, as changes in time) and the synchronous inputs (rst_n
    and monitor, per cycle) of one test."""

    def __init__(self, rng: random.Random, lines: int, bclk: int = 0):
        self.rng = rng
        self.lines = lines
        self.initial = {"bclk": bclk, "lines_in": 0}
        self.bclk_changes: list[tuple[int, int]] = []
        self.line_changes: list[tuple[int, int]] = []
        self.bclk_level = bclk
        self.line_level = 0
        # Cycle values from a cycle on: (cycle, value).
        self.rst_n_changes: list[tuple[int, int]] = [(0, 0), (RESET_CLKS - 1, 1)]
        self.monitor_changes: list[tuple[int, int]] = [(0, 0)]
        self.cursor = edge_time(RESET_CLKS + 2) + rng.randrange(CLK_PERIOD_PS)
        self.last_bclk = -(10**12)
        self.notes: list[str] = []

    # -- pins ----------------------------------------------------------------------------

    def bclk_edge(self, time_ps: int) -> int:
        """A BCLK edge at time_ps (guarded), at least a minimum phase after the last."""
        time_ps = guard(max(time_ps, self.last_bclk + MIN_PHASE_CLKS * CLK_PERIOD_PS))
        self.bclk_level ^= 1
        self.bclk_changes.append((time_ps, self.bclk_level))
        self.last_bclk = time_ps
        self.cursor = max(self.cursor, time_ps)
        return time_ps

    def set_lines(self, time_ps: int, value: int) -> int:
        time_ps = guard(time_ps)
        if self.line_changes and self.line_changes[-1][0] >= time_ps:
            time_ps = guard(self.line_changes[-1][0] + EDGE_GUARD_PS)
        if value != self.line_level:
            self.line_changes.append((time_ps, value))
            self.line_level = value
        return time_ps

    def clocks(self, phases_clks, jitter_ps: int = 0, lines_with_edges: bool = True) -> list[int]:
        """BCLK edges phases_clks apart (in clocks, fractions allowed), each moved by up to
        jitter_ps; with lines_with_edges the lines take a random value within a clock of
        each edge, before or after it. Returns the edges' pin times."""
        times = []
        for phase in phases_clks:
            nominal = self.cursor + round(phase * CLK_PERIOD_PS)
            if jitter_ps:
                nominal += self.rng.randint(-jitter_ps, jitter_ps)
            t = self.bclk_edge(nominal)
            times.append(t)
            if lines_with_edges and self.lines:
                skew = self.rng.randint(-CLK_PERIOD_PS + EDGE_GUARD_PS, CLK_PERIOD_PS - EDGE_GUARD_PS)
                line_time = max(t + skew, (self.line_changes[-1][0] if self.line_changes else 0) + EDGE_GUARD_PS)
                self.set_lines(line_time, self.rng.getrandbits(self.lines))
        return times

    def hold(self, clocks: float) -> None:
        self.cursor += round(clocks * CLK_PERIOD_PS)

    # -- synchronous inputs --------------------------------------------------------------

    def cycle_now(self) -> int:
        """The cycle of the cursor."""
        return (self.cursor - CLK_T0_PS) // CLK_PERIOD_PS

    def monitor(self, cycle: int, value: int) -> None:
        self._set(self.monitor_changes, cycle, value)

    def reset(self, cycle: int, clocks: int) -> None:
        """rst_n low in cycles cycle .. cycle+clocks-1 (sampled at the edges after them),
        with monitor low then, as the framer gives it in reset."""
        self._set(self.rst_n_changes, cycle, 0)
        self._set(self.rst_n_changes, cycle + clocks, 1)
        self._set(self.monitor_changes, cycle, 0)

    @staticmethod
    def _set(changes: list[tuple[int, int]], cycle: int, value: int) -> None:
        while changes and changes[-1][0] >= cycle:
            if changes[-1][0] > cycle:
                raise ValueError(f"input set out of order at cycle {cycle}")
            changes.pop()
        changes.append((cycle, value))

    # -- arrays --------------------------------------------------------------------------

    def n_cycles(self, tail: int = 24) -> int:
        last = max(
            [capture_edge(self.cursor)]
            + [c for c, _ in self.rst_n_changes]
            + [c for c, _ in self.monitor_changes]
        )
        return last + tail

    @staticmethod
    def per_cycle(changes: list[tuple[int, int]], n: int, initial: int = 0) -> np.ndarray:
        values = np.full(n, initial, dtype=np.int64)
        for cycle, value in changes:
            if cycle < n:
                values[cycle:] = value
        return values

    def levels_at_edges(self, changes: list[tuple[int, int]], initial: int, n: int) -> np.ndarray:
        """The pin level just before each clk edge: what the first rank takes there."""
        times = np.array([t for t, _ in changes], dtype=np.int64)
        values = np.array([initial] + [v for _, v in changes], dtype=np.int64)
        edges = CLK_T0_PS + np.arange(n, dtype=np.int64) * CLK_PERIOD_PS
        return values[np.searchsorted(times, edges, side="left")]

    def events(self, n: int) -> list[tuple[int, list[tuple[str, int]]]]:
        by_time: dict[int, list[tuple[str, int]]] = {}
        for t, value in self.bclk_changes:
            by_time.setdefault(t, []).append(("bclk", value))
        for t, value in self.line_changes:
            by_time.setdefault(t, []).append(("lines_in", value))
        for name, changes in (("rst_n", self.rst_n_changes), ("monitor", self.monitor_changes)):
            for cycle, value in changes:
                if 0 < cycle < n:
                    by_time.setdefault(edge_time(cycle) + INPUT_OFFSET_PS, []).append((name, value))
        return sorted(by_time.items())


def reference(plan: FrontendPlan, n: int) -> dict[str, np.ndarray]:
    """Every output in every cycle (the cycle after edge k is cycle k), from the
    specification: the first rank takes the pins at each edge (0 in reset), the second
    shows them from the next, the previous BCLK one clock later, the strobes from these;
    the loss count since the last edge cycle while monitor is high, cleared by a cycle
    with monitor low, and the timeout in its 4096th clock."""
    rst_c = plan.per_cycle(plan.rst_n_changes, n)
    monitor = plan.per_cycle(plan.monitor_changes, n)
    # rst_n and monitor of cycle j are sampled at edge j+1.
    rst = np.zeros(n, dtype=bool)
    rst[1:] = rst_c[:-1].astype(bool)
    pins_bclk = plan.levels_at_edges(plan.bclk_changes, plan.initial["bclk"], n)
    pins_lines = plan.levels_at_edges(plan.line_changes, plan.initial["lines_in"], n)
    rank1_bclk = np.where(rst, pins_bclk, 0)
    rank1_lines = np.where(rst, pins_lines, 0)
    sync_bclk = np.zeros(n, dtype=np.int64)
    sync_lines = np.zeros(n, dtype=np.int64)
    sync_bclk[1:] = np.where(rst[1:], rank1_bclk[:-1], 0)
    sync_lines[1:] = np.where(rst[1:], rank1_lines[:-1], 0)
    prev = np.zeros(n, dtype=np.int64)
    prev[1:] = np.where(rst[1:], sync_bclk[:-1], 0)
    rise = (sync_bclk == 1) & (prev == 0)
    fall = (sync_bclk == 0) & (prev == 1)
    strobe = rise | fall
    timeout = np.zeros(n, dtype=bool)
    idle = 0
    for k in range(1, n):
        if not rst[k] or not monitor[k - 1] or strobe[k - 1]:
            idle = 0
        else:
            idle = min(idle + 1, BCLK_LOSS_CLKS)
        timeout[k] = bool(monitor[k]) and idle == BCLK_LOSS_CLKS - 1 and not strobe[k]
    return {
        "bclk_rise": rise.astype(np.int64),
        "bclk_fall": fall.astype(np.int64),
        "lines": sync_lines,
        "timeout": timeout.astype(np.int64),
    }


def cycle_values(monitor: OutputMonitor, name: str, n: int) -> np.ndarray:
    """An output's value in every cycle, read three quarters into it, from its changes."""
    changes = monitor.changes[name]
    times = np.array([t for t, _ in changes], dtype=np.int64)
    values = np.array([monitor.initial[name]] + [v for _, v in changes], dtype=np.int64)
    reads = CLK_T0_PS + np.arange(n, dtype=np.int64) * CLK_PERIOD_PS + READ_OFFSET_PS
    index = np.searchsorted(times, reads, side="right")
    return values[index]


class FrontendRun:
    """What the design gave in every cycle, next to the reference."""

    def __init__(self, plan: FrontendPlan, n: int, actual: dict[str, np.ndarray], expected: dict[str, np.ndarray]):
        self.plan = plan
        self.n = n
        self.actual = actual
        self.expected = expected

    def cycles(self, name: str) -> list[int]:
        return np.flatnonzero(self.actual[name]).tolist()


async def run_plan(dut, plan: FrontendPlan, first_check: int = 1) -> FrontendRun:
    """Plays the plan and compares every output in every cycle from first_check on (the
    cycle after the first reset edge) with the reference."""
    n = plan.n_cycles()
    expected = reference(plan, n)
    base = await start_clock(dut, {"bclk": plan.initial["bclk"], "lines_in": 0, "rst_n": 0, "monitor": 0})
    monitor = OutputMonitor(dut, OUTPUTS, base)
    monitor.start()
    await drive(dut, plan.events(n), base=base)
    end = base + edge_time(n) + READ_OFFSET_PS
    now = get_sim_time("step")
    if end > now:
        await Timer(end - now, unit="step")
    monitor.stop()
    actual = {name: cycle_values(monitor, name, n) for name in OUTPUTS}
    problems = []
    for name in OUTPUTS:
        bad = np.flatnonzero(actual[name][first_check:] != expected[name][first_check:]) + first_check
        for cycle in bad[:3].tolist():
            problems.append(
                f"{name} in cycle {cycle} ({edge_time(cycle) / 1000:.3f} ns): expected {expected[name][cycle]}, "
                f"design gave {actual[name][cycle]}"
            )
    if problems:
        dut._log.error("plan: " + "; ".join(plan.notes[:8]))
        raise AssertionError("front end differs from the reference:\n  " + "\n  ".join(problems[: 3 * MAX_REPORTED]))
    return FrontendRun(plan, n, actual, expected)


def check_strobes_at_capture(run: FrontendRun, times: list[int], what: str) -> None:
    """Each BCLK edge at the pin at time t gives its strobe, of its direction, in the cycle
    from C+1 to C+2 (C the first clock edge after t), and the edge cycle shows the lines
    the pins had at C."""
    plan = run.plan
    level_after = {t: v for t, v in plan.bclk_changes}
    line_times = np.array([t for t, _ in plan.line_changes], dtype=np.int64)
    line_values = [plan.initial["lines_in"]] + [v for _, v in plan.line_changes]
    for t in times:
        cycle = capture_edge(t) + 1
        name = "bclk_rise" if level_after[t] else "bclk_fall"
        other = "bclk_fall" if level_after[t] else "bclk_rise"
        assert run.actual[name][cycle] == 1, f"{what}: no {name} in the edge cycle {cycle} of the pin edge at {t} ps"
        assert run.actual[other][cycle] == 0, f"{what}: {other} in the edge cycle of a {name[5:]} at {t} ps"
        for d in (-1, 1):
            assert run.actual[name][cycle + d] == 0, f"{what}: {name} longer than the edge cycle at {t} ps"
        pins_at_c = line_values[int(np.searchsorted(line_times, edge_time(capture_edge(t)), side="left"))]
        assert run.actual["lines"][cycle] == pins_at_c, (
            f"{what}: lines {run.actual['lines'][cycle]:b} in the edge cycle of the pin edge at {t} ps, the pins "
            f"had {pins_at_c:b} at its capture edge"
        )


def strobe_count(run: FrontendRun, first: int, last: int) -> int:
    return int(run.actual["bclk_rise"][first:last].sum() + run.actual["bclk_fall"][first:last].sum())


# ----------------------------------------------------------------------------------------
# Tests
# ----------------------------------------------------------------------------------------


@cocotb.test()
async def fe_edge_latency(dut):
    """BCLK at clk/12 (even, 5/7, 7/5), clk/16 with jitter, clk/37 and clk/100, the lines
    changing within a clock of each BCLK edge: every pin edge gives one strobe of its
    direction in its edge cycle C+1, the lines of the edge cycle are the pins at C, and
    every output matches the reference in every clock."""
    rng = case_rng("fe_edge_latency")
    plan = FrontendPlan(rng, lines_count())
    plan.monitor(plan.cycle_now(), 1)
    times = []
    for phases, jitter in (
        ([6, 6] * 12, 0),
        ([5, 7] * 12, 0),
        ([7, 5] * 12, 0),
        ([8, 8] * 8, 2500),
        ([18.5, 18.5] * 4, 1000),
        ([37, 63] * 2, 0),
    ):
        plan.notes.append(f"phases {phases[:2]} clocks, jitter {jitter} ps")
        times += plan.clocks(phases, jitter)
    plan.hold(20)
    run = await run_plan(dut, plan)
    check_strobes_at_capture(run, times, "edge latency")
    assert strobe_count(run, 0, run.n) == len(times), "strobes without a pin edge"
    assert not run.actual["timeout"].any(), "a timeout while BCLK runs"


@cocotb.test()
async def fe_fastest_slowest(dut):
    """The limits of the specification: 5-clock phases at clk/12 (5/7 and 7/5, random
    sub-clock phase and jitter that keeps every phase at 5 clocks or more) give exactly one
    strobe per edge, never two together; phases just below 4096 clocks, the slowest BCLK,
    give no BCLK loss, and phases just above give one per phase."""
    rng = case_rng("fe_fastest_slowest")
    plan = FrontendPlan(rng, lines_count())
    plan.monitor(plan.cycle_now(), 1)
    fast = []
    for _ in range(60):
        fast += plan.clocks([5, 7] if rng.getrandbits(1) else [7, 5], jitter_ps=rng.choice([0, 400, 1200]))
    slow_start = plan.cycle_now()
    slow = plan.clocks([BCLK_LOSS_CLKS - 0.5] * 3, lines_with_edges=False)
    slow_end = plan.cycle_now()
    slower = plan.clocks([BCLK_LOSS_CLKS + 1.5] * 2, lines_with_edges=False)
    plan.hold(12)
    run = await run_plan(dut, plan)
    check_strobes_at_capture(run, fast + slow + slower, "fastest and slowest BCLK")
    assert not (run.actual["bclk_rise"] & run.actual["bclk_fall"]).any(), "rise and fall strobes together"
    strobes = np.flatnonzero(run.actual["bclk_rise"] | run.actual["bclk_fall"])
    directions = run.actual["bclk_rise"][strobes]
    assert (directions[1:] != directions[:-1]).all(), "two strobes of one direction in a row"
    assert not run.actual["timeout"][: slow_end + 2].any(), (
        f"a BCLK loss with phases below {BCLK_LOSS_CLKS} clocks (from cycle {slow_start})"
    )
    timeouts = run.cycles("timeout")
    assert len(timeouts) == 2, f"{len(timeouts)} timeouts for two phases above {BCLK_LOSS_CLKS} clocks"
    for t in slower:
        previous = max(c for c in strobes.tolist() if c < capture_edge(t) + 1)
        assert previous + BCLK_LOSS_CLKS in timeouts, (
            f"the timeout after the strobe in cycle {previous} is not in its 4096th clock ({timeouts})"
        )


@cocotb.test()
async def fe_bclk_loss(dut):
    """The loss count: the timeout in the 4096th clock after the last edge cycle, once per
    absence, re-armed by the next edge; a strobe spacing of exactly 4096 clocks is no loss
    and 4097 is one; a cycle with monitor low clears the count, and the first cycle with
    monitor high is clock 1; no timeout while monitor is low."""
    rng = case_rng("fe_bclk_loss")
    plan = FrontendPlan(rng, lines_count())
    plan.monitor(plan.cycle_now(), 1)
    plan.clocks([6] * 8)
    # BCLK stops for two loss times: one timeout only.
    plan.hold(2 * BCLK_LOSS_CLKS + 100)
    plan.clocks([6] * 6)
    # Pin edges an exact number of clocks apart give strobes as far apart.
    base_edge = plan.clocks([8])[0]
    exact_4096 = plan.clocks([BCLK_LOSS_CLKS])[0]
    exact_4097 = plan.clocks([BCLK_LOSS_CLKS + 1])[0]
    assert exact_4096 - base_edge == BCLK_LOSS_CLKS * CLK_PERIOD_PS
    plan.clocks([6] * 4)
    # monitor low for one cycle at 3000 clocks into an absence: the count starts again.
    plan.hold(3000)
    drop = plan.cycle_now()
    plan.monitor(drop, 0)
    plan.monitor(drop + 1, 1)
    plan.hold(BCLK_LOSS_CLKS + 50)
    # monitor low through a whole absence, then high again with BCLK still stopped.
    plan.clocks([6] * 4)
    low_from = plan.cycle_now() + 5
    plan.monitor(low_from, 0)
    plan.hold(BCLK_LOSS_CLKS + 200)
    rise_again = plan.cycle_now()
    plan.monitor(rise_again, 1)
    plan.hold(BCLK_LOSS_CLKS + 20)
    plan.clocks([6] * 2)
    plan.hold(10)
    run = await run_plan(dut, plan)
    timeouts = run.cycles("timeout")
    strobes = np.flatnonzero(run.actual["bclk_rise"] | run.actual["bclk_fall"]).tolist()

    def last_strobe_before(cycle: int) -> int:
        return max(c for c in strobes if c < cycle)

    first_stop = [c for c in timeouts if c < capture_edge(base_edge)]
    assert len(first_stop) == 1, f"timeouts {first_stop} in one absence of two loss times"
    assert first_stop[0] == last_strobe_before(first_stop[0]) + BCLK_LOSS_CLKS
    gap_4096 = [c for c in timeouts if capture_edge(base_edge) < c <= capture_edge(exact_4096) + 1]
    gap_4097 = [c for c in timeouts if capture_edge(exact_4096) + 1 < c <= capture_edge(exact_4097) + 1]
    assert not gap_4096, f"a timeout with strobes 4096 clocks apart: {gap_4096}"
    assert gap_4097 == [capture_edge(exact_4096) + 1 + BCLK_LOSS_CLKS], f"timeouts {gap_4097} with strobes 4097 apart"
    after_drop = [c for c in timeouts if drop <= c < low_from]
    assert after_drop == [drop + 1 + BCLK_LOSS_CLKS - 1], (
        f"timeouts {after_drop} after monitor rose again in cycle {drop + 1}: due in its 4096th cycle"
    )
    assert not [c for c in timeouts if low_from <= c < rise_again], "a timeout while monitor is low"
    late = [c for c in timeouts if c >= rise_again]
    assert late == [rise_again + BCLK_LOSS_CLKS - 1], f"timeouts {late} after monitor rose in cycle {rise_again}"


@cocotb.test()
async def fe_reset(dut):
    """Reset mid-run, of one and of several clocks, with BCLK high and low at its end: the
    outputs are 0 in reset and in the cycle after, the synchronizer shows the pins from two
    clocks after reset (one rising strobe there when BCLK is high), the loss count starts
    from 0; every output matches the reference."""
    rng = case_rng("fe_reset")
    plan = FrontendPlan(rng, lines_count(), bclk=1)
    plan.monitor(plan.cycle_now(), 1)
    resets = []
    for clocks in (1, 3, 2, 1):
        plan.clocks([6] * rng.randint(3, 9), jitter_ps=800)
        cycle = plan.cycle_now() + rng.randint(1, 4)
        plan.reset(cycle, clocks)
        plan.monitor(cycle + clocks + 1, 1)
        resets.append((cycle, clocks, plan.bclk_level))
        plan.hold(clocks + 8)
    plan.clocks([6] * 6)
    plan.hold(BCLK_LOSS_CLKS + 30)
    run = await run_plan(dut, plan)
    for cycle, clocks, level in resets:
        # rst_n low in cycles cycle .. cycle+clocks-1 is sampled at edges cycle+1 .. cycle+clocks.
        for c in range(cycle + 1, cycle + clocks + 2):
            for name in OUTPUTS:
                assert run.actual[name][c] == 0, f"{name} in cycle {c}, in or just after the reset at cycle {cycle}"
        first_out = cycle + clocks + 1
        rises = run.actual["bclk_rise"][first_out : first_out + 3].tolist()
        want = [0, 1, 0] if level else [0, 0, 0]
        assert rises == want, f"bclk_rise {rises} after the reset at cycle {cycle} with BCLK at {level}"
    assert len(run.cycles("timeout")) == 1, "one timeout after BCLK stops"


@cocotb.test()
async def fe_random(dut):
    """Random BCLK periods from clk/12 to clk/60 and duty cycles within the 5-clock limit,
    jitter, stops short and beyond a loss time, monitor drops, resets and line changes, on
    the run's seed; every output matches the reference in every clock."""
    rng = case_rng("fe_random")
    plan = FrontendPlan(rng, lines_count(), bclk=rng.getrandbits(1))
    plan.monitor(plan.cycle_now(), 1)
    for _ in range(40):
        period = rng.randint(12, 60)
        first = rng.randint(MIN_PHASE_CLKS, period - MIN_PHASE_CLKS)
        phases = [first + rng.random() * 0.9, period - first] * rng.randint(2, 12)
        plan.clocks(phases, jitter_ps=rng.choice([0, 0, 500, 1500]))
        event = rng.choice(["none", "none", "stop", "long_stop", "monitor", "reset", "lines"])
        if event == "stop":
            plan.hold(rng.randint(20, 3000))
        elif event == "long_stop":
            plan.hold(rng.randint(BCLK_LOSS_CLKS - 10, BCLK_LOSS_CLKS + 300))
        elif event == "monitor":
            cycle = plan.cycle_now() + rng.randint(-20, 5)
            cycle = max(cycle, max(c for c, _ in plan.monitor_changes + plan.rst_n_changes) + 1)
            plan.monitor(cycle, 0)
            plan.monitor(cycle + rng.randint(1, 200), 1)
            plan.hold(rng.randint(0, 250))
        elif event == "reset":
            cycle = max(plan.cycle_now(), max(c for c, _ in plan.monitor_changes + plan.rst_n_changes) + 1)
            clocks = rng.randint(1, 4)
            plan.reset(cycle, clocks)
            plan.monitor(cycle + clocks + rng.randint(1, 3), 1)
            plan.hold(clocks + 10)
        elif event == "lines":
            for _ in range(rng.randint(1, 6)):
                plan.set_lines(plan.cursor + rng.randrange(8 * CLK_PERIOD_PS), rng.getrandbits(plan.lines))
                plan.hold(rng.randint(1, 8))
        plan.notes.append(f"clk/{period}, {event}")
    plan.hold(BCLK_LOSS_CLKS + 40)
    run = await run_plan(dut, plan)
    assert run.actual["bclk_rise"].sum() > 200, "too few BCLK edges for a random run"
