"""Cycle model of wclk-lock, written from the wclk-lock specification: the glitch filter, the
period measurement and average, the lock state machine, the flywheel and the status registers,
one cycle at a time. The testbench takes every expected tick, state, error pulse, average,
``period`` and ``rate`` from here.
"""

from __future__ import annotations

import bisect
from dataclasses import dataclass, field
from enum import IntEnum

import numpy as np

FRAC_W = 8
AVG_SHIFT = 6
MIN_TICK_SPACING = 64
MIN_PERIOD = 2 * MIN_TICK_SPACING
WINDOW_MARGIN = 2
TOL_SHIFT = 10
RATE_TOL_SHIFT = 5
MIN_MEASURED_RATE_HZ = 8000
STANDARD_RATES_HZ = (32_000, 44_100, 48_000, 88_200, 96_000, 176_400, 192_000)


class State(IntEnum):
    OFF = 0
    FREERUN = 1
    ACQUIRE = 2
    LOCKED = 3
    HOLDOVER = 4


class Rate(IntEnum):
    NONE = 0
    R32K = 1
    R44K1 = 2
    R48K = 3
    R88K2 = 4
    R96K = 5
    R176K4 = 6
    R192K = 7


RATE_OF_HZ = dict(zip(STANDARD_RATES_HZ, list(Rate)[1:]))

OUTPUTS = ("lock_state", "locked", "holdover", "period", "rate")
PULSES = ("err_glitch", "err_window", "err_range", "err_missing")
CONTROLS = ("rst_n", "enable", "cfg_falling_edge")


class ModelUndefined(Exception):
    """The stimulus reached a case the specification does not define."""


def clog2(value: int) -> int:
    return (value - 1).bit_length() if value > 1 else 0


def nominal_period_fx(clk_freq_hz: int, rate_hz: int) -> int:
    """The nominal period in clocks, with FRAC_W fraction bits."""
    return (clk_freq_hz * (1 << FRAC_W) + rate_hz // 2) // rate_hz


def rate_window(clk_freq_hz: int, rate_hz: int) -> tuple[int, int]:
    """(lo, hi): the rate classifier's window of one standard rate, in whole clocks."""
    den = (1 << RATE_TOL_SHIFT) * rate_hz
    lo = -((-clk_freq_hz * ((1 << RATE_TOL_SHIFT) - 1)) // den)
    hi = (clk_freq_hz * ((1 << RATE_TOL_SHIFT) + 1)) // den
    return lo, hi


def half_width(a_int: int, tolerance: int) -> int:
    """The tolerance window's half-width W about an average of a_int clocks."""
    return WINDOW_MARGIN + ((a_int * tolerance) >> TOL_SHIFT)


def iir_seed(measured: int) -> int:
    """The average's state S after a seed with a measured period."""
    return measured << (FRAC_W + AVG_SHIFT)


def iir_update(state: int, measured: int) -> int:
    """The average's state S after an update with a measured period."""
    return state - (state >> AVG_SHIFT) + (measured << FRAC_W)


def flywheel_fires(first: int, period_fx: int, count: int) -> np.ndarray:
    """Fire cycles of a flywheel with fraction 0 that fires at first: the steps add P_int
    plus the carry of the fraction, so fire k is first + floor(k * P / 2^F)."""
    fire_indices = np.arange(count, dtype=np.int64)
    return first + (fire_indices * period_fx) // (1 << FRAC_W)


@dataclass(frozen=True)
class Params:
    clk_freq_hz: int = 300_000_000
    nominal_rate_hz: int = 48_000
    lock_count: int = 8
    loss_count: int = 2
    tolerance: int = 8
    glitch_len: int = 4
    period_w: int = 16

    def __post_init__(self):
        ranges = {
            "clk_freq_hz": (50_000_000, 600_000_000),
            "nominal_rate_hz": (8_000, 192_000),
            "lock_count": (1, 255),
            "loss_count": (1, 16),
            "tolerance": (1, 128),
            "glitch_len": (1, 16),
            "period_w": (16, 24),
        }
        for name, (lo, hi) in ranges.items():
            value = getattr(self, name)
            if not lo <= value <= hi:
                raise ValueError(f"{name} = {value} outside {lo} .. {hi}")
        if self.period_w < clog2(self.clk_freq_hz // MIN_MEASURED_RATE_HZ + 1):
            raise ValueError(f"period_w = {self.period_w} cannot hold an 8 kHz period")

    @property
    def max_period(self) -> int:
        return (1 << self.period_w) - 1

    @property
    def count_max(self) -> int:
        return (1 << (self.period_w + 1)) - 1

    @property
    def since_max(self) -> int:
        return (1 << self.period_w) - 1

    @property
    def nom_fx(self) -> int:
        return nominal_period_fx(self.clk_freq_hz, self.nominal_rate_hz)

    @property
    def nom_int(self) -> int:
        return self.nom_fx >> FRAC_W

    @property
    def rate_windows(self) -> list[tuple[int, int]]:
        return [rate_window(self.clk_freq_hz, rate) for rate in STANDARD_RATES_HZ]

    def clocks(self, rate_hz: float) -> float:
        """A word-clock period in clocks."""
        return self.clk_freq_hz / rate_hz

    def clocks_of_ns(self, ns: float) -> float:
        return ns * self.clk_freq_hz / 1e9

    def hdl(self) -> dict:
        return {
            "CLK_FREQ_HZ": self.clk_freq_hz,
            "NOMINAL_RATE_HZ": self.nominal_rate_hz,
            "LOCK_COUNT": self.lock_count,
            "LOSS_COUNT": self.loss_count,
            "TOLERANCE": self.tolerance,
            "GLITCH_LEN": self.glitch_len,
            "PERIOD_W": self.period_w,
        }

    @classmethod
    def from_hdl(cls, values: dict) -> Params:
        names = {hdl: py for py, hdl in zip(cls.__dataclass_fields__, cls().hdl())}
        return cls(**{names[key]: int(value) for key, value in values.items()})


def classify(p_int: int, params: Params) -> Rate:
    """The standard rate whose window holds p_int, or NONE."""
    for rate, (lo, hi) in zip(list(Rate)[1:], params.rate_windows):
        if lo <= p_int <= hi:
            return rate
    return Rate.NONE


@dataclass
class Stimulus:
    """The word-clock pin as toggle times and the control inputs as changes at clock cycles.

    toggles_ps: the pin's toggle times in ps from clock edge 0 (sorted, none on an edge).
    controls: (cycle, name, value) for rst_n, enable and cfg_falling_edge, each value seen
    from that cycle on. Every input is 0 at cycle 0 unless a control says otherwise."""

    toggles_ps: np.ndarray
    clk_period_ps: int
    end: int
    initial_level: int = 0
    controls: tuple | list = ()

    def __post_init__(self):
        self.toggles_ps = np.asarray(self.toggles_ps, dtype=np.int64)
        if len(self.toggles_ps):
            if np.any(np.diff(self.toggles_ps) <= 0):
                raise ValueError("pin toggles must be strictly increasing")
            if np.any(self.toggles_ps % self.clk_period_ps == 0):
                raise ValueError("a pin toggle on a clock edge is sampled ambiguously")
        self.controls = sorted(self.controls, key=lambda control: control[0])
        for _, name, _ in self.controls:
            if name not in CONTROLS:
                raise ValueError(f"unknown control {name}")


@dataclass
class Trace:
    """What the block does over a run, in the specification's cycles: cycle n begins at clock
    edge n; a value "of cycle n" is what a register shows between edges n and n + 1, and
    edge n + 1 acts on the values of cycle n."""

    params: Params
    # Cycles in which sample_tick is high.
    ticks: list[int] = field(default_factory=list)
    # (cycle, value) of every change of lock_state, locked, holdover, period and rate.
    outputs: dict[str, list[tuple[int, int]]] = field(default_factory=lambda: {n: [(0, 0)] for n in OUTPUTS})
    # Cycles in which err_glitch, err_window, err_range and err_missing are high.
    pulses: dict[str, list[int]] = field(default_factory=lambda: {n: [] for n in PULSES})
    # (cycle, kind) of the state machine's decisions, the cycle being the one judged: "edge"
    # (an active edge seen while running), "accept", "lock", "lock_tick" or "lock_skip" (the
    # lock-edge rule), "missing", "reject", "timeout", "start", "disable", "reset".
    events: list[tuple[int, str]] = field(default_factory=list)
    # (cycle, A) from the cycle in which the average shows a new value.
    averages: list[tuple[int, int]] = field(default_factory=list)
    # (cycle, State) of every change of the state register.
    states: list[tuple[int, State]] = field(default_factory=lambda: [(0, State.OFF)])

    def value_at(self, name: str, cycle: int) -> int:
        changes = self.outputs[name]
        index = bisect.bisect_right(changes, (cycle, float("inf"))) - 1
        return changes[index][1]

    def state_at(self, cycle: int) -> State:
        index = bisect.bisect_right(self.states, (cycle, 99)) - 1
        return self.states[index][1]

    def events_of(self, kind: str) -> list[int]:
        return [cycle for cycle, name in self.events if name == kind]

    def average_at(self, cycle: int) -> int | None:
        index = bisect.bisect_right(self.averages, (cycle, float("inf"))) - 1
        return self.averages[index][1] if index >= 0 else None


class WclkModel:
    """One cycle of the block per _step; _quiet_span finds the stretches where only
    count, since_tick and the flywheel countdown move, and _advance crosses each in one step,
    so that a long word-clock stream costs a few dozen steps per period."""

    def __init__(self, params: Params):
        self.params = params
        self._reset_registers()
        self.cycle = 0

    # Registers -----------------------------------------------------------------------

    def _reset_registers(self) -> None:
        # Reset values of the specification; the average, the flywheel and the window
        # registers are not reset: None until loaded, so that a use before the load is an
        # error of the model rather than a silent guess.
        self.ff1 = 0
        self.ff2 = 0
        self.level = 0
        self.run_count = 0
        self.rise = 0
        self.fall = 0
        self.glitch = 0
        self.count = 0
        self.acc = None
        self.avg_prev = None
        self.window_half_width = None
        self.half = None
        self.bounds = None  # (win_lo, win_hi, two_w)
        self.settled_from = 0
        self.state = State.OFF
        self.good = 0
        self.bad = 0
        self.seeded = False
        self.from_holdover = False
        self.falling = None
        self.undisturbed = False
        self.period_fx = None
        self.fw_count = None
        self.fw_frac = None
        self.rephase_ref = None
        self.since = self.params.since_max
        self.tick = 0
        self.out = {name: 0 for name in OUTPUTS}
        self.err = {name: 0 for name in PULSES}

    def _avg(self) -> int | None:
        return None if self.acc is None else self.acc >> AVG_SHIFT

    def _fw_now(self) -> int | None:
        """fw_count of this cycle: explicit, or after a re-phase A_int + W - count from the
        fourth cycle after the reference; None through the third, where it comes from the
        previous period's bounds and is only known to be above 2 W (so neither a fire nor an
        edge in the window)."""
        if self.rephase_ref is None:
            return self.fw_count
        if self.cycle >= self.rephase_ref + 4:
            return self.bounds[1] - self.count
        return None

    def _need_settled(self, what: str) -> None:
        if self.bounds is None or self.cycle < self.settled_from:
            raise ModelUndefined(f"cycle {self.cycle}: {what} read before the window registers follow the average")

    # Inputs --------------------------------------------------------------------------

    def _pin_at_edge(self, edge: int) -> int:
        """The pin level that the synchronizer's first flop takes at the edge."""
        limit = edge * self.clk_period_ps
        toggles = self.toggles
        while self.toggle_index < len(toggles) and toggles[self.toggle_index] < limit:
            self.toggle_index += 1
        return self.initial_level ^ (self.toggle_index & 1)

    def _next_pin_edge(self) -> int:
        """The first clock edge after the next pin toggle still to come."""
        if self.toggle_index >= len(self.toggles):
            return 1 << 62
        return int(self.toggles[self.toggle_index]) // self.clk_period_ps + 1

    def _apply_controls(self) -> None:
        while self.control_index < len(self.controls) and self.controls[self.control_index][0] <= self.cycle:
            _, name, value = self.controls[self.control_index]
            self.ctl[name] = int(value)
            self.control_index += 1

    def _next_control(self) -> int:
        if self.control_index >= len(self.controls):
            return 1 << 62
        return self.controls[self.control_index][0]

    # Running -------------------------------------------------------------------------

    def run(self, stimulus: Stimulus, skip_quiet: bool = True) -> Trace:
        """Every cycle of the stimulus; skip_quiet=False steps the quiet stretches too."""
        self.toggles = [int(t) for t in stimulus.toggles_ps]
        self.clk_period_ps = stimulus.clk_period_ps
        self.initial_level = stimulus.initial_level
        self.controls = list(stimulus.controls)
        self.control_index = 0
        self.toggle_index = 0
        self.ctl = {name: 0 for name in CONTROLS}
        self.trace = Trace(self.params)
        self._reset_registers()
        self.cycle = 0
        self._apply_controls()
        while self.cycle < stimulus.end:
            span = min(self._quiet_span(), stimulus.end - self.cycle) if skip_quiet else 0
            if span > 0:
                self._advance(span)
            else:
                self._step()
            self._apply_controls()
        return self.trace

    def _quiet_span(self) -> int:
        """Cycles from this one on in which only count, since_tick and fw_count change."""
        if not self.ctl["rst_n"]:
            return 0
        enable = self.ctl["enable"]
        if enable != (self.state != State.OFF):
            return 0
        if self.rise or self.fall or self.glitch or self.tick or any(self.err.values()):
            return 0
        if self.run_count or not (self.ff1 == self.ff2 == self.level):
            return 0
        if self.cycle < self.settled_from:
            return 0
        if self.acc is not None and self.avg_prev != self._avg():
            return 0
        report = self.out["locked"] or self.out["holdover"]
        period = self.period_fx if report else 0
        if self.out["period"] != period:
            return 0
        if self.out["rate"] != (classify(period >> FRAC_W, self.params) if report else Rate.NONE):
            return 0
        span = min(self._next_control() - self.cycle, self._next_pin_edge() - self.cycle - 1)
        if self.state == State.OFF:
            return span
        if self.state == State.LOCKED and self.period_fx != self._avg():
            return 0
        fw = self._fw_now()
        if fw is None:
            return 0
        span = min(span, fw)
        if self.state == State.ACQUIRE and self.count <= self.params.max_period + 1:
            span = min(span, self.params.max_period + 1 - self.count)
        return max(span, 0)

    def _advance(self, span: int) -> None:
        self.count = min(self.count + span, self.params.count_max)
        self.since = min(self.since + span, self.params.since_max)
        if self.state != State.OFF and self.rephase_ref is None:
            self.fw_count -= span
        self.cycle += span

    def _event(self, kind: str) -> None:
        self.trace.events.append((self.cycle, kind))

    def _step(self) -> None:
        params = self.params
        cycle = self.cycle
        pin_next = self._pin_at_edge(cycle + 1)
        if not self.ctl["rst_n"]:
            self._event("reset")
            if self.state != State.OFF:
                self.trace.states.append((cycle + 1, State.OFF))
            self._reset_registers()
            self._commit_outputs(cycle + 1)
            self.cycle = cycle + 1
            return
        enable = bool(self.ctl["enable"])
        state = self.state
        running = enable and state != State.OFF
        avg = self._avg()
        edge = running and bool(self.fall if self.falling else self.rise)
        count = self.count
        in_range = MIN_PERIOD <= count <= params.max_period
        timeout = count == params.max_period + 1
        fw = self._fw_now()
        fire = fw == 0

        restart = seed = update = lock = accept = step_fw = rephase = start = False
        tick = False
        err_window = err_range = err_missing = False
        next_state = state
        good, bad, seeded = self.good, self.bad, self.seeded
        from_holdover, undisturbed = self.from_holdover, self.undisturbed
        drop = False

        if edge:
            self._event("edge")
        if not enable:
            if state != State.OFF:
                self._event("disable")
            next_state = State.OFF
            good, bad, seeded, from_holdover, undisturbed = 0, 0, False, False, False
            drop = True
        elif state == State.OFF:
            next_state = State.FREERUN
            start = True
            self.falling = self.ctl["cfg_falling_edge"]
            self._event("start")
        elif state in (State.FREERUN, State.HOLDOVER):
            if edge:
                next_state = State.ACQUIRE
                restart = True
                from_holdover = state == State.HOLDOVER
                seeded, good = False, 0
            if fire:
                tick = step_fw = True
        elif state == State.ACQUIRE:
            if edge:
                restart = True
                if not in_range:
                    err_range = True
                    seeded, good = False, 0
                elif not seeded:
                    seed = seeded = True
                    good = 0
                else:
                    self._need_settled("the window")
                    win_lo, win_hi, _ = self.bounds
                    if not win_lo <= count <= win_hi:
                        err_window = seed = True
                        good = 0
                    elif good < params.lock_count - 1:
                        update = True
                        good += 1
                    else:
                        update = lock = True
                        next_state = State.LOCKED
                        good, bad, undisturbed = 0, 0, True
            elif timeout:
                next_state = State.HOLDOVER if from_holdover else State.FREERUN
                err_range = True
                self._event("timeout")
            if lock:
                self._event("lock")
                if self.half is None or cycle < self.settled_from - 1:
                    raise ModelUndefined(
                        f"cycle {cycle}: the lock-edge rule read before A_int >> 1 follows the average"
                    )
                tick = fire or self.since >= self.half
                rephase = True
                self._event("lock_tick" if tick else "lock_skip")
            elif fire:
                tick = step_fw = True
        elif state == State.LOCKED:
            if edge:
                if fw is None:
                    # Within three cycles of the reference fw_count is above 2 W: out of the
                    # window, a bad event like any other rejected edge.
                    window_open = False
                else:
                    self._need_settled("the window")
                    window_open = fw <= self.bounds[2]
                accept = window_open and (not self.undisturbed or in_range)
                if not accept:
                    err_window = not window_open
                    err_range = window_open
            missing = fire and not accept
            if accept:
                self._event("accept")
                tick = restart = rephase = True
                if self.undisturbed:
                    update = True
                    bad = 0
                undisturbed = True
            elif (edge and not accept) or missing:
                if missing:
                    self._event("missing")
                    tick = step_fw = err_missing = True
                if edge:
                    self._event("reject")
                if bad < params.loss_count - 1:
                    bad += 1
                    undisturbed = False
                else:
                    next_state = State.HOLDOVER
                    bad, undisturbed = 0, False

        # Period measurement and average.
        next_count = 1 if restart else min(count + 1, params.count_max)
        acc = self.acc
        if seed:
            if not in_range:
                raise AssertionError("model error: seed with a period out of range")
            acc = iir_seed(count)
        elif update:
            if acc is None:
                raise ModelUndefined(f"cycle {cycle}: update of an average never seeded")
            acc = iir_update(acc, count)
        if drop:
            acc = None
        next_w = None if avg is None else half_width(avg >> FRAC_W, params.tolerance)
        next_half = None if avg is None else (avg >> FRAC_W) >> 1
        prev = self.avg_prev
        if prev is None:
            next_bounds = None
        else:
            prev_int = prev >> FRAC_W
            prev_w = half_width(prev_int, params.tolerance)
            next_bounds = (prev_int - prev_w, prev_int + prev_w, 2 * prev_w)

        # Flywheel and period.
        period_fx = self.period_fx
        next_period = period_fx
        fw_count, fw_frac, rephase_ref = self.fw_count, self.fw_frac, self.rephase_ref
        if start:
            next_period = params.nom_fx
            fw_count, fw_frac, rephase_ref = params.nom_int - 1, 0, None
        elif running:
            if state == State.LOCKED or lock:
                next_period = avg
            if rephase:
                fw_count, fw_frac, rephase_ref = None, 0, cycle
            elif step_fw:
                total = fw_frac + (period_fx & ((1 << FRAC_W) - 1))
                fw_frac = total & ((1 << FRAC_W) - 1)
                fw_count = (period_fx >> FRAC_W) + (total >> FRAC_W) - 1
                rephase_ref = None
            elif rephase_ref is not None and (cycle < rephase_ref + 3 or (next_state == State.LOCKED and undisturbed)):
                # The countdown tracks the window bound through the third cycle after the
                # re-phase whatever the state, and on in an undisturbed period of LOCKED.
                pass
            else:
                if rephase_ref is not None:
                    # The tracking ends here: fw_count := win_hi - count - 1 once more, with the
                    # settled bounds, then an explicit countdown (an edge of HOLDOVER or
                    # ACQUIRE restarts count, not the flywheel).
                    self._need_settled("the flywheel's tracking of the window bound")
                    fw = self.bounds[1] - count
                fw_count, rephase_ref = fw - 1, None
        else:
            if rephase_ref is not None:
                fw_count, rephase_ref = fw, None

        # Input conditioning.
        synced_level = self.ff2
        rise = fall = glitch = 0
        level, run_count = self.level, self.run_count
        if synced_level == level:
            glitch = int(run_count != 0)
            run_count = 0
        elif run_count == params.glitch_len - 1:
            level, run_count = synced_level, 0
            rise, fall = synced_level, 1 - synced_level
        else:
            run_count += 1

        # Status registers from this cycle's values.
        report = self.out["locked"] or self.out["holdover"]
        next_out = {
            "lock_state": int(next_state),
            "locked": int(next_state == State.LOCKED),
            "holdover": int(next_state == State.HOLDOVER or (next_state == State.ACQUIRE and from_holdover)),
            "period": period_fx if report else 0,
            "rate": int(classify(period_fx >> FRAC_W, params)) if report else int(Rate.NONE),
        }
        next_err = {
            "err_glitch": int(bool(self.glitch) and running),
            "err_window": int(err_window),
            "err_range": int(err_range),
            "err_missing": int(err_missing),
        }

        # Edge cycle + 1.
        old_avg = avg
        self.ff2, self.ff1 = self.ff1, pin_next
        self.level, self.run_count, self.rise, self.fall, self.glitch = level, run_count, rise, fall, glitch
        self.count = next_count
        self.acc = acc
        self.avg_prev = old_avg
        self.window_half_width, self.half, self.bounds = next_w, next_half, next_bounds
        new_avg = self._avg()
        if new_avg != old_avg:
            # W and A_int >> 1 follow one clock later, the bounds two.
            self.settled_from = cycle + 3
            if new_avg is not None:
                self.trace.averages.append((cycle + 1, new_avg))
        if next_state != state:
            self.trace.states.append((cycle + 1, next_state))
        self.state = next_state
        self.good, self.bad, self.seeded = good, bad, seeded
        self.from_holdover, self.undisturbed = from_holdover, undisturbed
        self.period_fx = next_period
        self.fw_count, self.fw_frac, self.rephase_ref = fw_count, fw_frac, rephase_ref
        self.tick = int(tick)
        self.since = 0 if tick else min(self.since + 1, params.since_max)
        if tick:
            self.trace.ticks.append(cycle + 1)
        self._set_outputs(cycle + 1, next_out, next_err)
        self.cycle = cycle + 1

    def _commit_outputs(self, cycle: int) -> None:
        self._set_outputs(cycle, dict(self.out), dict(self.err))

    def _set_outputs(self, cycle: int, out: dict, err: dict) -> None:
        for name, value in out.items():
            if self.trace.outputs[name][-1][1] != value:
                self.trace.outputs[name].append((cycle, value))
        self.out = out
        for name, value in err.items():
            if value:
                self.trace.pulses[name].append(cycle)
        self.err = err
