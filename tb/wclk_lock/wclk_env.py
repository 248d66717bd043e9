"""cocotb environment of wclk_lock: the clock, the word-clock and control drivers, the tick
and status monitors, and their comparison with the model.
"""

from __future__ import annotations

import json
import os
from dataclasses import dataclass, field

import cocotb
from cocotb.clock import Clock
from cocotb.handle import Immediate
from cocotb.triggers import FallingEdge, RisingEdge, Timer, ValueChange
from cocotb.utils import get_sim_time

from wclk_model import OUTPUTS, PULSES, Params, State, Trace, WclkModel
from wclk_stimulus import CLK_PERIOD_PS, Scenario

PARAMS_ENV = "WCLK_LOCK_PARAMS"
# Mismatches listed in a failure report.
REPORT_LIMIT = 12


def params_from_env() -> Params:
    return Params.from_hdl(json.loads(os.environ.get(PARAMS_ENV, "{}")))


def run_wclk_tests(test_module: str, params: Params, tests, seed: int = 1) -> None:
    """pytest side: builds wclk_lock at params and runs the cocotb tests of test_module."""
    from sim_runner import run_cocotb

    run_cocotb(
        "wclk_lock",
        "wclk_lock",
        test_module,
        parameters=params.hdl(),
        extra_env={PARAMS_ENV: json.dumps(params.hdl())},
        seed=seed,
        testcases=tests,
    )


@dataclass
class Observed:
    """What the design did in a run, in cycles from its edge 0."""

    ticks: list[int] = field(default_factory=list)
    # lock_state, locked, holdover: every change; period, rate: readings (cycle, value) at
    # every change of lock_state and every tick.
    outputs: dict[str, list[tuple[int, int]]] = field(default_factory=dict)
    pulses: dict[str, list[int]] = field(default_factory=dict)
    pulse_widths: dict[str, list[int]] = field(default_factory=dict)


def check(condition: bool, message: str) -> None:
    """A test's own check: fails the cocotb test with message."""
    if not condition:
        raise AssertionError(message)


def state_at(observed: Observed, cycle: int) -> int:
    """lock_state in a cycle, from the recorded changes."""
    value = 0
    for changed, state in observed.outputs["lock_state"]:
        if changed > cycle:
            break
        value = state
    return value


def ticks_between(observed: Observed, first: int, last: int) -> list[int]:
    """The ticks from cycle first through cycle last."""
    return [tick for tick in observed.ticks if first <= tick <= last]


class WclkBench:
    """Runs scenarios on the design and compares them with the model."""

    def __init__(self, dut, params: Params):
        self.dut = dut
        self.params = params
        self.started = False
        self.t0 = 0
        self.log = dut._log

    async def start(self) -> None:
        # Every input is low from time 0, written at once, so that the first clock edge
        # already samples reset.
        for name in ("clk", "rst_n", "enable", "cfg_falling_edge", "wclk"):
            getattr(self.dut, name).value = Immediate(0)
        Clock(self.dut.clk, CLK_PERIOD_PS, unit="ps").start(start_high=False)
        self.started = True

    def cycle_now(self) -> int:
        offset = round(get_sim_time("ps")) - self.t0
        if offset % CLK_PERIOD_PS:
            raise AssertionError(f"an output changed {offset} ps after edge 0, not on a clock edge")
        return offset // CLK_PERIOD_PS

    async def run(self, scenario: Scenario, name: str = "") -> tuple[Trace, Observed]:
        """Play the scenario and compare the design with the model; raises AssertionError with
        the first mismatches. Returns the model's trace and the observation for further checks.

        The run starts from a fresh clock edge 0 with reset asserted. The model predicts the
        whole run first; the drivers play the pin toggles and the control changes with Timer
        waits, so that nothing in Python runs per clock. The tick monitor checks every tick's
        cycle and spacing as it comes; the status monitors record every change of lock_state
        and of the error pulses, compared at the end."""
        if not self.started:
            await self.start()
        stimulus = scenario.stimulus()
        trace = WclkModel(self.params).run(stimulus)
        observed = Observed()
        errors: list[str] = []
        await self.play(stimulus, observed, self._watch_ticks(trace, observed, errors), errors)
        errors += compare(trace, observed, stimulus.end)
        label = f"{name}: " if name else ""
        if errors:
            more = f"\n... and {len(errors) - REPORT_LIMIT} more" if len(errors) > REPORT_LIMIT else ""
            raise AssertionError(
                f"{label}{len(errors)} mismatches with the model ({self.params}):\n  "
                + "\n  ".join(errors[:REPORT_LIMIT])
                + more
            )
        self.log.info(
            "%s%d cycles, %d ticks, states %s, errors %s",
            label,
            stimulus.end,
            len(observed.ticks),
            " ".join(f"{State(s).name}@{c}" for c, s in trace.states[1:8]) + (" ..." if len(trace.states) > 8 else ""),
            {k: len(v) for k, v in trace.pulses.items() if v},
        )
        return trace, observed

    async def play(self, stimulus, observed: Observed, tick_watcher, errors: list[str]) -> None:
        """Reset the design, play the stimulus to its end and record its outputs, error
        pulses and (through tick_watcher, a coroutine that watches sample_tick) its ticks into
        observed; the run's own findings go to errors."""
        dut = self.dut
        # Mid-cycle: reset, enable low, the pin's initial level; the next edge is edge 0.
        await FallingEdge(dut.clk)
        dut.rst_n.value = 0
        dut.enable.value = 0
        dut.cfg_falling_edge.value = 0
        dut.wclk.value = stimulus.initial_level
        await RisingEdge(dut.clk)
        self.t0 = round(get_sim_time("ps"))
        tasks = [
            cocotb.start_soon(self._drive_wclk(stimulus.toggles_ps, stimulus.initial_level)),
            cocotb.start_soon(self._drive_controls(stimulus.controls)),
        ]
        # Outputs change only at clock edges: start watching a quarter cycle after edge 0.
        await Timer(CLK_PERIOD_PS // 4, unit="ps")
        for signal in OUTPUTS:
            observed.outputs[signal] = [(0, int(getattr(dut, signal).value))]
        tasks.append(cocotb.start_soon(self._watch_state(observed.outputs)))
        pulse_changes = {}
        for signal in PULSES:
            pulse_changes[signal] = [(0, int(getattr(dut, signal).value))]
            tasks.append(cocotb.start_soon(self._watch(signal, pulse_changes[signal])))
        if int(dut.sample_tick.value):
            errors.append("sample_tick high in cycle 0, under reset")
        tasks.append(cocotb.start_soon(tick_watcher))
        # Up to the middle of the last cycle, away from edge `end`.
        await Timer(stimulus.end * CLK_PERIOD_PS - 3 * CLK_PERIOD_PS // 4, unit="ps")
        for task in tasks:
            task.cancel()
        for signal, changes in pulse_changes.items():
            observed.pulses[signal] = [cycle for cycle, value in changes if value and cycle > 0]
            observed.pulse_widths[signal] = [
                later[0] - cycle for (cycle, value), later in zip(changes, changes[1:]) if value and cycle > 0
            ]

    async def _drive_wclk(self, toggles_ps, level: int) -> None:
        now = 0
        for time_ps in toggles_ps.tolist():
            await Timer(time_ps - now, unit="ps")
            level ^= 1
            self.dut.wclk.value = level
            now = time_ps

    async def _drive_controls(self, controls) -> None:
        now = 0
        for cycle, name, value in controls:
            # A quarter cycle into the cycle from which the value holds.
            time_ps = cycle * CLK_PERIOD_PS + CLK_PERIOD_PS // 4
            if time_ps > now:
                await Timer(time_ps - now, unit="ps")
                now = time_ps
            getattr(self.dut, name).value = value

    async def _watch(self, name: str, changes: list) -> None:
        signal = getattr(self.dut, name)
        while True:
            await ValueChange(signal)
            changes.append((self.cycle_now(), int(signal.value)))

    def _read_status(self, outputs: dict, cycle: int, names) -> None:
        for name in names:
            value = int(getattr(self.dut, name).value)
            if name in ("period", "rate") or outputs[name][-1][1] != value:
                outputs[name].append((cycle, value))

    async def _watch_state(self, outputs: dict) -> None:
        """Every change of lock_state, with a reading of locked, holdover, period and rate.

        Each watched signal costs the simulator a value-change callback on every evaluation,
        so those four are not watched: they are read at every change of lock_state (locked
        and holdover change only there) and at every tick, and each reading is compared with
        the model's value in that cycle. The bound checkers hold them to lock_state and to the
        flywheel period in every cycle."""
        signal = self.dut.lock_state
        while True:
            await ValueChange(signal)
            cycle = self.cycle_now()
            outputs["lock_state"].append((cycle, int(signal.value)))
            self._read_status(outputs, cycle, ("locked", "holdover", "period", "rate"))

    async def _watch_ticks(self, trace: Trace, observed: Observed, errors: list) -> None:
        """Every tick against the model as it comes: its cycle and its spacing."""
        expected = trace.ticks
        ticks = observed.ticks
        while True:
            await RisingEdge(self.dut.sample_tick)
            cycle = self.cycle_now()
            self._read_status(observed.outputs, cycle, ("period", "rate"))
            index = len(ticks)
            ticks.append(cycle)
            if index >= len(expected):
                errors.append(f"tick {index} in cycle {cycle}: the model has no more ticks ({len(expected)})")
                continue
            if cycle != expected[index]:
                spacing = cycle - ticks[index - 1] if index else None
                model_spacing = expected[index] - expected[index - 1] if index else None
                errors.append(
                    f"tick {index} in cycle {cycle} (spacing {spacing}), the model's in cycle "
                    f"{expected[index]} (spacing {model_spacing}, state {trace.state_at(expected[index] - 1).name})"
                )


def compare(trace: Trace, observed: Observed, end: int) -> list[str]:
    errors = []
    expected_ticks = [t for t in trace.ticks if t < end]
    if len(observed.ticks) < len(expected_ticks):
        missing = expected_ticks[len(observed.ticks) :]
        errors.append(
            f"{len(missing)} ticks missing, the first in cycle {missing[0]} "
            f"(state {trace.state_at(missing[0] - 1).name})"
        )
    for name in ("lock_state", "locked", "holdover"):
        expected = [c for c in trace.outputs[name] if c[0] < end]
        errors += compare_changes(name, expected, observed.outputs[name], trace)
    for name in ("period", "rate"):
        wrong = [(c, v, trace.value_at(name, c)) for c, v in observed.outputs[name] if v != trace.value_at(name, c)]
        if wrong:
            cycle, value, model = wrong[0]
            errors.append(
                f"{name} {value} in cycle {cycle}, the model's {model} (state {trace.state_at(cycle).name}); "
                f"{len(wrong)} readings differ"
            )
    for name in PULSES:
        expected = [c for c in trace.pulses[name] if c < end]
        if observed.pulses[name] != expected:
            errors.append(
                f"{name} in cycles {first_difference(observed.pulses[name], expected)}, "
                f"the model's {first_difference(expected, observed.pulses[name])}"
            )
        wide = [w for w in observed.pulse_widths[name] if w != 1]
        if wide:
            errors.append(f"{name} pulses {wide[:4]} clocks wide")
    return errors


def compare_changes(name: str, expected: list, actual: list, trace: Trace) -> list[str]:
    if expected == actual:
        return []
    for index, (exp, act) in enumerate(zip(expected, actual)):
        if exp != act:
            return [
                f"{name}: change {index} is {act} (cycle, value), the model's {exp} "
                f"(state {trace.state_at(min(exp[0], act[0])).name})"
            ]
    if len(actual) < len(expected):
        shorter, longer, who = actual, expected, "the model has"
    else:
        shorter, longer, who = expected, actual, "the design makes"
    return [f"{name}: {who} {len(longer) - len(shorter)} more changes, the first {longer[len(shorter)]}"]


def first_difference(values: list, others: list) -> str:
    """The part of values from its first element that is not in others, shortened."""
    extra = sorted(set(values) - set(others))
    return str(extra[:6]) if extra else "(none more)"
