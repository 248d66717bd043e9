"""Cocotb unit tests of tdm_framer through tb_tdm_framer: the testbench plays the front end
(BCLK edge strobes, the synchronized FSYNC, the loss timeout) and the port's enable, reset
and cfg per clock; every output is compared in every clock with a reference framer written
here from the specification's Framing section (states, FSYNC edges at sampling edges, the
count n, the bit positions, frame ends, sync errors, BCLK loss, the status registers), and
each test also checks its case at the frame level.
"""

from __future__ import annotations

import json
import os
import random
from dataclasses import dataclass, field

import cocotb
import numpy as np
from cocotb.triggers import Timer
from cocotb.utils import get_sim_time

import tdm_model as tm
from tdm_bus import CLK_PERIOD_PS, CLK_T0_PS, OutputMonitor, drive, edge_time, start_clock

PARAMS_ENV = "TDM_HDL_PARAMS"
RESET_CLKS = 4
INPUT_OFFSET_PS = CLK_PERIOD_PS // 4
READ_OFFSET_PS = 3 * CLK_PERIOD_PS // 4
MAX_REPORTED = 8
# The edge strobes of the front end are at least this many clocks apart (the
# specification's limits: "the edge strobes need only 2").
MIN_STROBE_GAP = 2

INPUTS = (
    "rst_n",
    "enable",
    "cfg_slots",
    "cfg_slot_width",
    "cfg_delay",
    "cfg_fsync_edge",
    "cfg_sample_edge",
    "bclk_rise",
    "bclk_fall",
    "fsync",
    "timeout",
)
STROBES = ("bclk_rise", "bclk_fall", "timeout")
OUTPUTS = (
    "monitor",
    "running",
    "slots_m1",
    "width",
    "sample",
    "sample_framed",
    "sample_slot",
    "sample_idx",
    "frame_good",
    "sync_err",
    "bclk_loss",
    "launch",
    "launch_framed",
    "launch_slot",
    "launch_idx",
    "sync_err_status",
    "bclk_loss_status",
    "cfg_err_status",
)
OFF, CFG_ERR, WAIT, HUNT, RUN = tm.OFF, tm.CFG_ERR, tm.WAIT, tm.HUNT, tm.RUN
RUNNING = (WAIT, HUNT, RUN)


def n_ch_param() -> int:
    return int(json.loads(os.environ.get(PARAMS_ENV, "{}")).get("N_CH", 8))


def case_rng(name: str) -> random.Random:
    return random.Random(f"{cocotb.RANDOM_SEED}:{name}")


# ----------------------------------------------------------------------------------------
# Stimulus: the inputs per cycle
# ----------------------------------------------------------------------------------------


class FramerPlan:
    """The framer's inputs in every cycle (driven after edge j, sampled at edge j+1) and
    the timeouts asked for; the reference keeps a timeout only where the front end could
    give one (while the port runs, in a cycle without an edge strobe, once between two)."""

    def __init__(self, rng: random.Random, n_ch: int):
        self.rng = rng
        self.n_ch = n_ch
        self.values: dict[str, list[int]] = {name: [] for name in INPUTS}
        self.current = {name: 0 for name in INPUTS}
        self.current.update(cfg_slots=1, cfg_fsync_edge=1, cfg_sample_edge=1)
        self.bclk = rng.getrandbits(1)
        self.timeout_asked: set[int] = set()
        self.notes: list[str] = []
        self.cycles(RESET_CLKS)
        self.current["rst_n"] = 1

    @property
    def now(self) -> int:
        """The next cycle to be planned."""
        return len(self.values["rst_n"])

    def cycles(self, count: int, **strobes) -> None:
        """count cycles of the current inputs; strobes (bclk_rise, bclk_fall, timeout) for
        the first of them only."""
        for i in range(count):
            for name in INPUTS:
                if name in STROBES:
                    value = strobes.get(name, 0) if i == 0 else 0
                else:
                    value = self.current[name]
                self.values[name].append(int(value))

    def set(self, **values) -> None:
        """Inputs from the next cycle on."""
        self.current.update({name: int(value) for name, value in values.items()})

    def enable(self, fmt: tm.TdmFormat, **cfg) -> int:
        values = fmt.cfg()
        values.update(cfg)
        self.set(enable=1, **values)
        return self.now

    def disable(self, clocks: int = 1) -> int:
        cycle = self.now
        self.set(enable=0)
        self.cycles(clocks)
        return cycle

    def reset(self, clocks: int) -> int:
        cycle = self.now
        self.set(rst_n=0)
        self.cycles(clocks)
        self.set(rst_n=1)
        return cycle

    def edge(self, gap: int) -> int:
        """A BCLK edge strobe, then gap-1 cycles without one; returns its cycle."""
        cycle = self.now
        self.bclk ^= 1
        self.cycles(1, bclk_rise=self.bclk, bclk_fall=1 - self.bclk)
        self.cycles(gap - 1)
        return cycle

    def gap(self) -> int:
        return self.rng.choice([MIN_STROBE_GAP, MIN_STROBE_GAP, MIN_STROBE_GAP + 1, MIN_STROBE_GAP + 3])

    def line(self, fmt_sample_edge: int, fsync_levels, glitches: bool = True) -> list[int]:
        """One BCLK period per sampling edge: the FSYNC level of each sampling edge on the
        line from a random cycle after the previous sampling edge's cycle (with random
        glitches in between, which the framer must not see), then the sampling edge.
        Returns the cycles of the sampling edges."""
        cycles = []
        for level in fsync_levels:
            # BCLK at the level a sampling edge leaves: a launching edge first.
            if self.bclk == fmt_sample_edge:
                self.edge(self.gap())
            if glitches and self.rng.random() < 0.15:
                self.current["fsync"] ^= 1
            self.cycles(1)
            if self.rng.random() < 0.5:
                self.current["fsync"] = int(level)
            self.cycles(self.rng.randint(0, 2))
            self.current["fsync"] = int(level)
            cycles.append(self.edge(self.gap()))
        return cycles

    def stream(self, fmt: tm.TdmFormat, stream: tm.LineStream, glitches: bool = True) -> list[int]:
        return self.line(fmt.sample_edge, stream.fsync, glitches)

    def disable_from(self, cycle: int) -> None:
        """enable low from an earlier cycle on (its strobes and lines stay as planned)."""
        for c in range(cycle, self.now):
            self.values["enable"][c] = 0
        self.set(enable=0)

    def ask_timeout(self, cycle: int | None = None) -> int:
        cycle = self.now if cycle is None else cycle
        self.timeout_asked.add(cycle)
        return cycle

    def arrays(self, tail: int = 12) -> dict[str, np.ndarray]:
        self.cycles(tail)
        return {name: np.array(values, dtype=np.int64) for name, values in self.values.items()}


# ----------------------------------------------------------------------------------------
# Reference framer
# ----------------------------------------------------------------------------------------


@dataclass
class Events:
    frame_good: list[int] = field(default_factory=list)
    sync_err: list[int] = field(default_factory=list)
    bclk_loss: list[int] = field(default_factory=list)
    enable: list[tuple[int, str]] = field(default_factory=list)


def reference(plan: FramerPlan, inputs: dict[str, np.ndarray], n_ch: int):
    """Every output in every cycle, and where an output is defined (a mask per output):
    slots_m1 and width while the port runs, the sample group with sample, the launch group
    with launch, the positions with their framed flags. The timeouts the plan asked for are
    kept where the front end could give them; the kept ones are written into inputs."""
    n = len(inputs["rst_n"])
    out = {name: np.zeros(n, dtype=np.int64) for name in OUTPUTS}
    mask = {name: np.ones(n, dtype=bool) for name in OUTPUTS}
    events = Events()
    state = OFF
    slots = width = 1
    delay = fsync_rise = sample_rise = 0
    fsync_prev = 0
    count = 0
    sync_err_q = bclk_loss_q = cfg_err_q = 0
    timed_out = False
    slots_m1_q = 0
    width_code_q = 0
    inputs["timeout"][:] = 0
    for j in range(n):
        running = state in RUNNING
        rise, fall = inputs["bclk_rise"][j], inputs["bclk_fall"][j]
        strobe = bool(rise or fall)
        if strobe or not running:
            timed_out = False
        timeout = j in plan.timeout_asked and running and not strobe and not timed_out
        if timeout:
            timed_out = True
            inputs["timeout"][j] = 1
        sample = running and bool(rise if sample_rise else fall)
        launch = running and bool(fall if sample_rise else rise)
        frame_len = slots * width
        next_state = state
        frame_good = sync_err = False
        framed = False
        if sample:
            fsync = int(inputs["fsync"][j])
            fsync_edge = fsync != fsync_prev and fsync == fsync_rise
            if state == WAIT:
                next_state = HUNT
            elif state == HUNT:
                if fsync_edge:
                    next_state = RUN
                    count = 0
            else:
                n_now = count + 1
                if fsync_edge:
                    frame_good = n_now == frame_len
                    sync_err = not frame_good
                    count = 0
                elif n_now == frame_len:
                    sync_err = True
                    next_state = HUNT
                else:
                    count = n_now
            fsync_prev = fsync
            framed = next_state == RUN
            out["sample_framed"][j] = int(framed)
            if framed:
                bit = (count - delay) % frame_len
                out["sample_slot"][j], out["sample_idx"][j] = bit // width, bit % width
        elif timeout:
            next_state = WAIT
        # At an edge that samples enable low the frame end and the positions are not
        # pinned down: a frame completed there is dropped.
        pinned = bool(inputs["enable"][j])
        if launch:
            out["launch_framed"][j] = int(state == RUN)
            if state == RUN:
                bit = (count - delay + 1) % frame_len
                out["launch_slot"][j], out["launch_idx"][j] = bit // width, bit % width
        out["monitor"][j] = out["running"][j] = int(running)
        out["slots_m1"][j], out["width"][j] = slots_m1_q, width_code_q
        mask["slots_m1"][j] = mask["width"][j] = running
        out["sample"][j], out["launch"][j] = int(sample), int(launch)
        mask["sample_framed"][j] = sample and pinned
        mask["sample_slot"][j] = mask["sample_idx"][j] = sample and framed and pinned
        mask["frame_good"][j] = pinned
        mask["launch_framed"][j] = launch
        mask["launch_slot"][j] = mask["launch_idx"][j] = launch and state == RUN
        out["frame_good"][j], out["sync_err"][j] = int(frame_good), int(sync_err)
        out["bclk_loss"][j] = int(timeout)
        out["sync_err_status"][j], out["bclk_loss_status"][j] = sync_err_q, bclk_loss_q
        out["cfg_err_status"][j] = cfg_err_q
        if frame_good:
            events.frame_good.append(j)
        if sync_err:
            events.sync_err.append(j)
        if timeout:
            events.bclk_loss.append(j)
        # Edge j+1, with the inputs of cycle j.
        if not inputs["rst_n"][j]:
            state = OFF
            sync_err_q = bclk_loss_q = cfg_err_q = 0
            continue
        sync_err_q, bclk_loss_q = int(sync_err), int(timeout)
        if not inputs["enable"][j]:
            next_state = OFF
        elif state == OFF:
            cfg_slots = int(inputs["cfg_slots"][j])
            cfg_width = int(inputs["cfg_slot_width"][j])
            legal = 1 <= cfg_slots <= n_ch and cfg_width in tm.SLOT_WIDTHS
            next_state = WAIT if legal else CFG_ERR
            if legal:
                slots, width = cfg_slots, tm.SLOT_WIDTHS[cfg_width]
                slots_m1_q, width_code_q = cfg_slots - 1, cfg_width
            delay = int(inputs["cfg_delay"][j])
            fsync_rise = int(inputs["cfg_fsync_edge"][j])
            sample_rise = int(inputs["cfg_sample_edge"][j])
            count = 0
            events.enable.append((j + 1, next_state))
        state = next_state
        cfg_err_q = int(state == CFG_ERR)
    return out, mask, events


# ----------------------------------------------------------------------------------------
# Running a plan
# ----------------------------------------------------------------------------------------


def cycle_values(monitor: OutputMonitor, name: str, n: int) -> np.ndarray:
    changes = monitor.changes[name]
    times = np.array([t for t, _ in changes], dtype=np.int64)
    values = np.array([monitor.initial[name]] + [v for _, v in changes], dtype=np.int64)
    reads = CLK_T0_PS + np.arange(n, dtype=np.int64) * CLK_PERIOD_PS + READ_OFFSET_PS
    return values[np.searchsorted(times, reads, side="right")]


@dataclass
class FramerRun:
    actual: dict[str, np.ndarray]
    expected: dict[str, np.ndarray]
    events: Events
    inputs: dict[str, np.ndarray]

    def pulses(self, name: str, first: int = 0, last: int | None = None) -> list[int]:
        values = self.actual[name]
        last = len(values) if last is None else last
        return [c for c in np.flatnonzero(values).tolist() if first <= c < last]


async def run_plan(dut, plan: FramerPlan) -> FramerRun:
    """Plays the plan and compares every output in every cycle after the first reset edge
    with the reference, where the output is defined."""
    n_ch = plan.n_ch
    inputs = plan.arrays()
    expected, mask, events = reference(plan, inputs, n_ch)
    n = len(inputs["rst_n"])
    initial = {name: int(inputs[name][0]) for name in INPUTS}
    base = await start_clock(dut, initial)
    monitor = OutputMonitor(dut, OUTPUTS, base)
    monitor.start()
    by_time: dict[int, list[tuple[str, int]]] = {}
    for name in INPUTS:
        values = inputs[name]
        for j in (np.flatnonzero(values[1:] != values[:-1]) + 1).tolist():
            by_time.setdefault(edge_time(j) + INPUT_OFFSET_PS, []).append((name, int(values[j])))
    await drive(dut, sorted(by_time.items()), base=base)
    end = base + edge_time(n) + READ_OFFSET_PS
    now = get_sim_time("step")
    if end > now:
        await Timer(end - now, unit="step")
    monitor.stop()
    actual = {name: cycle_values(monitor, name, n) for name in OUTPUTS}
    problems = []
    # From the cycle after the first reset edge on.
    first_check = 1
    for name in OUTPUTS:
        bad = np.flatnonzero(mask[name][first_check:] & (actual[name][first_check:] != expected[name][first_check:]))
        for cycle in (bad[:3] + first_check).tolist():
            problems.append(
                f"{name} in cycle {cycle}: expected {expected[name][cycle]}, design gave {actual[name][cycle]}"
            )
    if problems:
        dut._log.error("plan: " + "; ".join(plan.notes[:10]))
        raise AssertionError("framer differs from the reference:\n  " + "\n  ".join(problems[: 3 * MAX_REPORTED]))
    return FramerRun(actual, expected, events, inputs)


def whole_frame_count(stream: tm.LineStream) -> int:
    """Frames of the stream that are whole and followed by an FSYNC edge at n = F."""
    frames = stream.frames
    return sum(
        1
        for j, frame in enumerate(frames[:-1])
        if frame.length == stream.fmt.frame_bits and frames[j + 1].start == frame.start + frame.length
    )


@dataclass
class Segment:
    fmt: tm.TdmFormat
    stream: tm.LineStream
    enable_cycle: int
    sample_cycles: list[int]
    end_cycle: int


def segment(
    plan: FramerPlan,
    fmt: tm.TdmFormat,
    n_frames: int = 2,
    fsync_width: int = 1,
    lead: int = 3,
    build=None,
    glitches: bool = True,
    line_fmt: tm.TdmFormat | None = None,
    closing: tuple[int, int] = (2, 1),
) -> Segment:
    """Enable with fmt, lead sampling edges of idle FSYNC, n_frames whole frames (or what
    build(stream) puts on the line), the FSYNC edge after them and one more sampling edge
    (closing: the length and FSYNC width of that last piece), then disable. The line is
    built in line_fmt (fmt unless given) and sampled on fmt's BCLK edge."""
    enable_cycle = plan.enable(fmt)
    plan.cycles(plan.rng.randint(1, 3))
    stream = tm.LineStream(line_fmt or fmt)
    stream.idle(lead)
    if build is None:
        for _ in range(n_frames):
            stream.frame(fsync_width=fsync_width)
    else:
        build(stream)
    stream.frame(length=closing[0], fsync_width=closing[1])
    cycles = plan.stream(fmt, stream, glitches)
    plan.cycles(plan.rng.randint(1, 4))
    end = plan.disable(plan.rng.randint(1, 3))
    return Segment(fmt, stream, enable_cycle, cycles, end)


def in_segment(cycles: list[int], seg: Segment) -> list[int]:
    return [c for c in cycles if seg.enable_cycle <= c <= seg.end_cycle]


def check_clean(run: FramerRun, seg: Segment, what: str) -> None:
    """A segment of whole frames: one frame_good per whole frame, at the sampling edges of
    their closing FSYNC edges, and no sync error."""
    goods = in_segment(run.pulses("frame_good"), seg)
    want = [seg.sample_cycles[frame.start] for frame in seg.stream.frames[1:]]
    assert goods == want[: whole_frame_count(seg.stream)], f"{what}: frame_good in cycles {goods}, FSYNC edges at {want}"
    assert not in_segment(run.pulses("sync_err"), seg), f"{what}: a sync error"


# ----------------------------------------------------------------------------------------
# Tests
# ----------------------------------------------------------------------------------------


def corner_slots(n_ch: int) -> list[int]:
    return sorted({1, min(2, n_ch), n_ch})


@cocotb.test()
async def fr_formats_positions(dut):
    """Every slot width with 1, 2 and N_CH slots, both delays, both FSYNC edges and both
    BCLK edges for the short frames (the widest frame with random edges): the sampling and
    launching strobes follow cfg_sample_edge, every sampled bit and every bit to send has
    its position, each whole frame ends in frame_good at its closing FSYNC edge."""
    n_ch = n_ch_param()
    rng = case_rng("fr_formats_positions")
    plan = FramerPlan(rng, n_ch)
    segments = []
    for width_code in (0, 1, 2):
        for slots in corner_slots(n_ch):
            crosses = [(d, f, s) for d in (0, 1) for f in (0, 1) for s in (0, 1)]
            if slots > 2:
                crosses = [(d, rng.randrange(2), rng.randrange(2)) for d in (0, 1)]
            for delay, fsync_edge, sample_edge in crosses:
                fmt = tm.TdmFormat(slots, width_code, delay, fsync_edge, sample_edge)
                plan.notes.append(fmt.describe())
                segments.append(segment(plan, fmt, 2 if slots <= 2 else 1, fsync_width=rng.choice([1, 2, 5])))
    run = await run_plan(dut, plan)
    for seg in segments:
        check_clean(run, seg, seg.fmt.describe())


@cocotb.test()
async def fr_fsync_edges(dut):
    """FSYNC of one BCLK, two, half a frame (a word clock) and a frame less one, active on
    either edge: only the active edge frames (the other edge of a wide FSYNC is ignored),
    the FSYNC level between sampling edges is never looked at, and a line whose frames are
    marked on the other edge is framed on the edge the cfg names."""
    n_ch = n_ch_param()
    rng = case_rng("fr_fsync_edges")
    plan = FramerPlan(rng, n_ch)
    clean = []
    for fsync_edge in (0, 1):
        for slots, width_code in ((2, 0), (min(4, n_ch), 1)):
            fmt = tm.TdmFormat(slots, width_code, rng.randrange(2), fsync_edge, rng.randrange(2))
            for fsync_width in (1, 2, fmt.frame_bits // 2, fmt.frame_bits - 1):
                plan.notes.append(f"{fmt.describe()}, FSYNC {fsync_width}")
                clean.append(segment(plan, fmt, 2, fsync_width=fsync_width))
    # Frames marked by FSYNC rising, two BCLK wide, but the port set to the falling edge:
    # it frames on the falling edges, two sampling edges after each rising one, and the
    # frames it finds are whole.
    line_fmt = tm.TdmFormat(min(2, n_ch), 0, 1, 1, 1)
    wrong = segment(plan, line_fmt.replace(fsync_edge=0), 3, fsync_width=2, line_fmt=line_fmt, closing=(3, 2))
    run = await run_plan(dut, plan)
    for seg in clean:
        check_clean(run, seg, seg.fmt.describe())
    goods = in_segment(run.pulses("frame_good"), wrong)
    want = [wrong.sample_cycles[frame.start + 2] for frame in wrong.stream.frames[1:]]
    assert goods == want, f"framed on the falling FSYNC edges: frame_good at {goods}, falling edges at {want}"
    assert not in_segment(run.pulses("sync_err"), wrong), "a sync error framing on the falling edges"


@cocotb.test()
async def fr_sync_errors(dut):
    """Short frames (1 bit, half, F-1), long frames (F+1, F+5), a stray FSYNC pulse in a
    frame, FSYNC stopping: an early FSYNC edge is a sync error at the edge itself and
    counting restarts there; a missing one is a sync error at n = F and the framer hunts,
    the late edge starting a whole frame without a second error; the status pulses one
    clock later."""
    n_ch = n_ch_param()
    rng = case_rng("fr_sync_errors")
    plan = FramerPlan(rng, n_ch)
    cases = []
    for delay in (0, 1):
        fmt = tm.TdmFormat(min(2, n_ch), 0, delay, rng.randrange(2), rng.randrange(2))
        frame_bits = fmt.frame_bits

        def build(stream, fmt=fmt, frame_bits=frame_bits):
            stream.frame()
            for length in (1 + 1, frame_bits // 2, frame_bits - 1):
                stream.frame(length=length)
            stream.frame()
            for length in (frame_bits + 1, frame_bits + 5):
                stream.frame(length=length)
            stream.frame()
            stream.frame()
            stream.stray_pulse(stream.frames[-1].start + frame_bits // 2, 1)
            stream.frame()
            # FSYNC stops for two frames.
            stream.idle(2 * frame_bits + 3)
            stream.frame()

        plan.notes.append(f"sync errors, {fmt.describe()}")
        cases.append(segment(plan, fmt, build=build))
    run = await run_plan(dut, plan)
    for seg in cases:
        errors = in_segment(run.pulses("sync_err"), seg)
        status = in_segment(run.pulses("sync_err_status"), seg)
        assert status == [c + 1 for c in errors], f"sync_err_status {status} for sync errors {errors}"
        frames = seg.stream.frames
        frame_bits = seg.fmt.frame_bits
        want = []
        # Early edges: the starts of the frames that follow short ones, and the stray
        # pulse, and the regular edge after it (now early in the restarted count).
        for j, frame in enumerate(frames[:-1]):
            if frame.length < frame_bits:
                want.append(seg.sample_cycles[frames[j + 1].start])
            elif frame.length > frame_bits:
                want.append(seg.sample_cycles[frame.start + frame_bits])
        stray = frames[-4].start + frame_bits // 2
        want += [seg.sample_cycles[stray], seg.sample_cycles[frames[-3].start]]
        # FSYNC stopping: missing at n = F of the frame before the gap.
        want.append(seg.sample_cycles[frames[-3].start + frame_bits])
        assert errors == sorted(want), f"{seg.fmt.describe()}: sync errors at {errors}, the line gives {sorted(want)}"


@cocotb.test()
async def fr_bclk_loss(dut):
    """A timeout in RUN mid-frame, in HUNT and in WAIT: bclk_loss in the same clock, the
    status one clock later, the framer back in WAIT (the next sampling edge only records
    FSYNC, then HUNT), no frame end for the broken frame and a whole frame after the next
    FSYNC edge; monitor stays high."""
    n_ch = n_ch_param()
    rng = case_rng("fr_bclk_loss")
    plan = FramerPlan(rng, n_ch)
    segments = []
    for delay in (0, 1):
        fmt = tm.TdmFormat(min(2, n_ch), 0, delay, 1, rng.randrange(2))
        plan.enable(fmt)
        plan.cycles(2)
        # In WAIT.
        plan.ask_timeout(plan.now + 1)
        plan.cycles(3)
        stream = tm.LineStream(fmt)
        stream.idle(3)
        plan.stream(fmt, stream)
        # In HUNT.
        plan.ask_timeout(plan.now + 1)
        plan.cycles(3)
        stream = tm.LineStream(fmt)
        stream.idle(2)
        stream.frame()
        stream.frame(length=fmt.frame_bits // 2)
        cycles = plan.stream(fmt, stream)
        # In RUN, mid-frame: BCLK stops.
        loss = plan.ask_timeout(plan.now + 3)
        plan.cycles(6)
        stream = tm.LineStream(fmt)
        stream.idle(2)
        stream.frame()
        stream.frame(length=2)
        after = plan.stream(fmt, stream)
        end = plan.disable(2)
        segments.append((cycles, loss, after, stream, end))
    run = await run_plan(dut, plan)
    losses = run.pulses("bclk_loss")
    assert run.pulses("bclk_loss_status") == [c + 1 for c in losses], "bclk_loss_status not one clock after bclk_loss"
    assert len(losses) == 6, f"bclk_loss at {losses}, six timeouts given"
    for cycles, loss, after, stream, end in segments:
        assert loss in losses, f"no bclk_loss with the timeout in cycle {loss}"
        goods = [c for c in run.pulses("frame_good") if loss <= c <= end]
        assert goods == [after[stream.frames[1].start]], f"frame_good at {goods} after the loss"
        assert all(run.actual["monitor"][loss : loss + 4]), "monitor fell at a BCLK loss"


@cocotb.test()
async def fr_enable_reset(dut):
    """enable low for one clock mid-frame and mid-hunt, a cfg change while enabled (taken
    only at the next enable edge), reset mid-frame of one and of three clocks, enable held
    high through the end of a reset (the first edge out of reset is the enable edge), the
    illegal formats (0 slots, N_CH + 1, the power of two above N_CH, 63, width code 3):
    CFG_ERR from the enable edge to the edge that samples enable low, no strobes and no run
    level in it."""
    n_ch = n_ch_param()
    rng = case_rng("fr_enable_reset")
    plan = FramerPlan(rng, n_ch)
    fmt = tm.TdmFormat(min(2, n_ch), 1, 1, 0, 1)
    other = tm.TdmFormat(1, 0, 0, 1, 0)
    for action in ("toggle", "cfg_change", "reset1", "reset3", "toggle_hunt"):
        plan.enable(fmt)
        plan.cycles(2)
        stream = tm.LineStream(fmt)
        stream.idle(3)
        if action != "toggle_hunt":
            stream.frame()
            stream.frame(length=fmt.frame_bits // 3)
        plan.stream(fmt, stream)
        if action.startswith("toggle"):
            plan.disable(1)
        elif action == "cfg_change":
            # Ignored while enabled, captured at the next enable edge.
            plan.set(**other.cfg())
            stream = tm.LineStream(fmt)
            stream.idle(1)
            stream.frame()
            stream.frame(length=3)
            plan.stream(fmt, stream)
            plan.disable(2)
            plan.set(enable=1)
            cfg_changed = segment(plan, other, 2)
        else:
            plan.reset(1 if action == "reset1" else 3)
            stream = tm.LineStream(fmt)
            stream.idle(3)
            stream.frame()
            stream.frame(length=3)
            plan.stream(fmt, stream)
            plan.disable(2)
    illegal = []
    # N_CH + 1 and the next power of two wrap into the slot index's range when N_CH is not
    # one; 63 is the widest cfg_slots.
    illegal_cfgs = [{"cfg_slots": 0}, {"cfg_slots": n_ch + 1}, {"cfg_slots": 63}, {"cfg_slot_width": 3}]
    wrapping = 1 << max(1, (n_ch - 1).bit_length())
    if n_ch + 1 < wrapping <= 63:
        illegal_cfgs.append({"cfg_slots": wrapping})
    for cfg in illegal_cfgs:
        start = plan.enable(fmt, **cfg)
        stream = tm.LineStream(fmt)
        stream.idle(2)
        stream.frame()
        stream.frame(length=3)
        plan.stream(fmt, stream)
        plan.ask_timeout()
        plan.cycles(3)
        end = plan.disable(2)
        illegal.append((start, end, cfg))
    # The enable edge right after a strobe (the strobe comes while the port is off), and
    # the disabling edge in the cycle of a sampling edge with an early FSYNC: its sync
    # error's status pulse still shows.
    plan.enable(fmt)
    plan.edge(MIN_STROBE_GAP)
    stream = tm.LineStream(fmt)
    stream.idle(2)
    stream.frame()
    stream.frame(length=fmt.frame_bits // 2)
    stream.frame(length=2)
    last_edges = plan.stream(fmt, stream)
    plan.disable_from(last_edges[-2])
    plan.cycles(3)
    late_error = last_edges[-2]
    # A legal format after the illegal ones.
    seg = segment(plan, fmt, 2)
    run = await run_plan(dut, plan)
    assert run.actual["sync_err"][late_error] == 1, "no sync error at the early FSYNC edge of the disabling clock"
    assert run.actual["sync_err_status"][late_error + 1] == 1, "the disabling clock's sync error not shown"
    for start, end, cfg in illegal:
        level = run.actual["cfg_err_status"][start + 1 : end + 1].tolist()
        assert all(level), f"{cfg}: cfg_err_status {level} from the enable edge to the disable"
        assert run.actual["cfg_err_status"][end + 1] == 0, f"{cfg}: cfg_err_status after enable fell"
        for name in ("sample", "launch", "monitor", "frame_good", "sync_err", "bclk_loss"):
            assert not run.actual[name][start + 1 : end + 2].any(), f"{cfg}: {name} in CFG_ERR"
    check_clean(run, seg, "legal format after illegal ones")
    check_clean(run, cfg_changed, "the cfg changed while enabled, at the next enable")


@cocotb.test()
async def fr_random(dut):
    """Random formats (up to N_CH slots in every third segment), FSYNC widths, strobe
    spacings, glitches, short and long frames, stray pulses, timeouts, enable toggles,
    cfg changes and resets, on the run's seed."""
    n_ch = n_ch_param()
    rng = case_rng("fr_random")
    plan = FramerPlan(rng, n_ch)
    for index in range(12):
        slots = rng.randint(1, min(n_ch, 8 if index % 3 else n_ch))
        fmt = tm.TdmFormat(slots, rng.randrange(3), rng.randrange(2), rng.randrange(2), rng.randrange(2))
        frame_bits = fmt.frame_bits
        fsync_width = rng.choice([1, 2, frame_bits // 2, frame_bits - 1])
        if rng.random() < 0.1:
            plan.enable(fmt, **rng.choice([{"cfg_slots": 0}, {"cfg_slots": n_ch + 1}, {"cfg_slot_width": 3}]))
        else:
            plan.enable(fmt)
        plan.cycles(rng.randint(1, 3))
        stream = tm.LineStream(fmt)
        stream.idle(rng.randint(1, 5))
        for _ in range(rng.randint(2, 4)):
            fault = rng.choice(["none", "none", "none", "short", "long", "stray"])
            if fault == "short":
                stream.frame(length=rng.randint(2, frame_bits - 1), fsync_width=fsync_width)
            elif fault == "long":
                stream.frame(length=frame_bits + rng.randint(1, 6), fsync_width=fsync_width)
            else:
                record = stream.frame(fsync_width=fsync_width)
                if fault == "stray" and frame_bits - fsync_width > 4:
                    try:
                        stream.stray_pulse(record.start + rng.randint(fsync_width + 2, frame_bits - 3))
                    except ValueError:
                        pass
        stream.frame(length=2)
        cycles = plan.stream(fmt, stream)
        for _ in range(rng.randint(0, 2)):
            plan.ask_timeout(rng.choice(cycles) + rng.randint(1, 2))
        event = rng.choice(["disable", "disable", "toggle", "reset", "cfg"])
        if event == "toggle":
            plan.disable(1)
        elif event == "reset":
            plan.reset(rng.randint(1, 3))
            plan.disable(1)
        elif event == "cfg":
            plan.set(cfg_slots=rng.randint(0, 63), cfg_delay=rng.randrange(2))
            plan.edge(plan.gap())
            plan.disable(1)
        else:
            plan.disable(rng.randint(1, 3))
        plan.notes.append(f"{fmt.describe()}, FSYNC {fsync_width}, {event}")
    await run_plan(dut, plan)
