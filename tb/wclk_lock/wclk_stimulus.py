"""Word-clock waveforms and control schedules for wclk-lock, in clock cycles.

Simulated time is only a scale: every time of the tests is in clk cycles, and the design
and the model take the period of clk to be 1 / CLK_FREQ_HZ.
"""

from __future__ import annotations

from dataclasses import dataclass, field

import numpy as np

from wclk_model import Params, Stimulus

# Simulated clock period; even, so that the clock has two equal halves.
CLK_PERIOD_PS = 2000


def to_ps(cycles) -> np.ndarray:
    """Toggle times in ps, never on a clock edge (an edge samples ambiguously there)."""
    ps = np.rint(np.asarray(cycles, dtype=np.float64) * CLK_PERIOD_PS).astype(np.int64)
    ps[ps % CLK_PERIOD_PS == 0] += 1
    return ps


def sample_edge(ps) -> np.ndarray:
    """The clock edge at which the synchronizer's first flop first sees a pin toggle."""
    return np.asarray(ps, dtype=np.int64) // CLK_PERIOD_PS + 1


def seen(edges_ps, params: Params) -> list[int]:
    """The cycle in which the glitch filter shows each edge: p + GLITCH_LEN + 1 (Latency in
    LOCKED)."""
    return [int(cycle) + params.glitch_len + 1 for cycle in sample_edge(edges_ps)]


class Waveform:
    """The wclk pin as pulses that invert it; the active edges are the pulse starts.

    Each pulse inverts the pin over an interval, so that pulses which overlap, or a glitch
    inside a high phase, just combine."""

    def __init__(self, initial_level: int = 0):
        self.initial_level = initial_level
        self._toggles: list[np.ndarray] = []
        self.active_edges: list[np.ndarray] = []

    def pulses(self, starts, widths, active: bool = True) -> np.ndarray:
        """Invert the pin over [start, start + width) for each pulse; returns the starts in
        ps. active: the starts are word-clock edges (else glitches or spurious pulses)."""
        starts = np.atleast_1d(np.asarray(starts, dtype=np.float64))
        widths = np.broadcast_to(np.asarray(widths, dtype=np.float64), starts.shape)
        if np.any(widths <= 0) or np.any(starts <= 0):
            raise ValueError("pulses need a positive start and width")
        begin = to_ps(starts)
        end = to_ps(starts + widths)
        self._toggles += [begin, end]
        if active:
            self.active_edges.append(begin)
        return begin

    def clock(
        self,
        start: float,
        period: float,
        count: int,
        *,
        rng: np.random.Generator | None = None,
        jitter: float = 0.0,
        duty: float = 0.5,
        skip=(),
    ) -> np.ndarray:
        """count periods of a clock whose first active edge is at start, each edge moved by
        a uniform jitter of +-jitter clocks; the edges whose index is in skip are missing
        (the pin stays at its idle level over that pulse). Returns the active edges in ps."""
        index = np.arange(count, dtype=np.float64)
        edges = start + index * period
        if jitter:
            edges = edges + rng.uniform(-jitter, jitter, count)
        keep = np.ones(count, dtype=bool)
        keep[list(skip)] = False
        widths = np.full(count, duty * period)
        return self.pulses(edges[keep], widths[keep])

    def glitch(self, at: float, width: float) -> None:
        """A short inversion of the pin that is not a word-clock edge."""
        self.pulses([at], [width], active=False)

    def compile(self) -> np.ndarray:
        """Sorted toggle times in ps, each off the clock edges by one ps at most; two toggles at
        the same ps cancel. The cocotb driver plays them and the model samples them."""
        if not self._toggles:
            return np.zeros(0, dtype=np.int64)
        times, counts = np.unique(np.concatenate(self._toggles), return_counts=True)
        return times[counts % 2 == 1]

    def edges_ps(self) -> np.ndarray:
        if not self.active_edges:
            return np.zeros(0, dtype=np.int64)
        return np.sort(np.concatenate(self.active_edges))


@dataclass
class Scenario:
    """A run: the pin, the control inputs (each from a cycle on) and the length in cycles.
    Every run starts in reset with enable low; reset(cycle, length) and enable(cycle, v)
    add changes."""

    params: Params
    wave: Waveform = field(default_factory=Waveform)
    controls: list = field(default_factory=list)
    end: int = 0

    def set(self, cycle: int, name: str, value: int) -> None:
        if cycle < 1:
            raise ValueError("controls change from cycle 1 on; cycle 0 has every input low")
        self.controls.append((int(cycle), name, int(value)))

    def stimulus(self) -> Stimulus:
        return Stimulus(self.wave.compile(), CLK_PERIOD_PS, self.end, self.wave.initial_level, self.controls)


def start_scenario(params: Params, reset_cycles: int = 4, enable_at: int | None = 8, falling: bool = False) -> Scenario:
    """Reset over the first reset_cycles cycles, then enable (cfg_falling_edge set before)."""
    scenario = Scenario(params, Waveform(initial_level=1 if falling else 0))
    scenario.set(reset_cycles, "rst_n", 1)
    if falling:
        scenario.set(reset_cycles, "cfg_falling_edge", 1)
    if enable_at is not None:
        scenario.set(enable_at, "enable", 1)
    return scenario
