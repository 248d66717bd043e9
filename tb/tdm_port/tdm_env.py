"""Verification environment of tdm-port: a Scenario builds one test's stimulus, the model
(tdm_model) predicts every output clock by clock, and run_scenario plays the stimulus on
tdm_rx, tdm_tx or the loopback wrapper and compares every output with the prediction.
"""

from __future__ import annotations

import bisect
import json
import os
import random
from dataclasses import dataclass, field

import cocotb
from cocotb import start_soon
from cocotb.triggers import Timer
from cocotb.utils import get_sim_time

import tdm_model as tm
from tdm_bus import (
    CLK_PERIOD_PS,
    CLK_T0_PS,
    BclkShape,
    ControlPlan,
    OutputMonitor,
    PinBuilder,
    capture_edge,
    drive,
    edge_time,
    input_time,
    start_clock,
)

PARAMS_ENV = "TDM_HDL_PARAMS"
BLOCK = "tdm_port"
# The test wrapper with one tdm_tx and one tdm_rx, looped or side by side.
WRAPPER = "tb_tdm_loopback"
RESET_CLKS = 4
# Outputs are compared from this edge (in reset) on.
MONITOR_EDGE = 2
TAIL_CLKS = 24
MAX_REPORTED = 6

# BCLK shapes: the fastest ratio with even and 5/7 duty cycles, a few ns of jitter, and
# slower ratios.
FAST = BclkShape(12)
FAST_5_7 = BclkShape(12, 5)
FAST_7_5 = BclkShape(12, 7)
JITTER_13 = BclkShape(13, jitter_ps=1500, skew_ps=-800)
JITTER_16 = BclkShape(16, jitter_ps=2500, skew_ps=1500)
RATIO_20 = BclkShape(20, 9, jitter_ps=1000)
SLOW = BclkShape(100, 37)
SHAPES = (FAST, FAST_5_7, FAST_7_5, JITTER_13, JITTER_16, RATIO_20)


@dataclass(frozen=True)
class Params:
    n_ch: int = 8
    sample_w: int = 24

    @classmethod
    def from_env(cls) -> Params:
        hdl = json.loads(os.environ.get(PARAMS_ENV, "{}"))
        return cls(int(hdl.get("N_CH", 8)), int(hdl.get("SAMPLE_W", 24)))

    def hdl(self) -> dict[str, int]:
        return {"N_CH": self.n_ch, "SAMPLE_W": self.sample_w}

    @property
    def all_slots(self) -> int:
        return (1 << self.n_ch) - 1


@dataclass(frozen=True)
class Build:
    """A parameter set and the top level it is built at: tdm_rx or tdm_tx alone, or the
    test wrapper, whose one build serves the receiver's, the transmitter's and the loop's
    cases."""

    params: Params
    toplevel: str = WRAPPER

    def run(self, test_module: str, tests, seed: int = 1) -> None:
        from sim_runner import run_cocotb, tb_dir

        extra = [tb_dir(BLOCK) / f"{WRAPPER}.sv"] if self.toplevel == WRAPPER else []
        run_cocotb(
            BLOCK,
            toplevel=self.toplevel,
            test_module=test_module,
            parameters=self.params.hdl(),
            extra_sources=extra,
            extra_env={PARAMS_ENV: json.dumps(self.params.hdl())},
            testcases=tests,
            seed=seed,
        )


def run_unit_tests(unit: str, wrapper: str, test_module: str, parameters: dict, tests, seed: int = 1) -> None:
    """pytest side: builds one unit with its bound checker in its flat-port wrapper and runs
    the cocotb tests of test_module."""
    from sim_runner import run_cocotb, tb_dir, unit_sources

    run_cocotb(
        BLOCK,
        wrapper,
        test_module,
        parameters=parameters,
        sources=unit_sources(BLOCK, unit, f"{unit}_checker"),
        extra_sources=[tb_dir(BLOCK) / f"{wrapper}.sv"],
        extra_env={PARAMS_ENV: json.dumps(parameters)},
        testcases=tests,
        seed=seed,
    )


def case_rng(name: str) -> random.Random:
    """A generator for one test on the run's seed."""
    return random.Random(f"{cocotb.RANDOM_SEED}:{name}")


def random_samples(rng: random.Random, n_ch: int, sample_w: int) -> list[int]:
    return [rng.getrandbits(sample_w) for _ in range(n_ch)]


CFG_NAMES = ("cfg_slots", "cfg_slot_width", "cfg_delay", "cfg_fsync_edge", "cfg_sample_edge")


def random_format(rng: random.Random, params: Params, index: int) -> tm.TdmFormat:
    """A random legal format for the index-th segment of a random run: up to 8 slots, and
    up to N_CH in every third segment."""
    return tm.TdmFormat(
        rng.randint(1, min(params.n_ch, 8 if index % 3 else params.n_ch)),
        rng.randrange(3),
        rng.randrange(2),
        rng.randrange(2),
        rng.randrange(2),
    )


@dataclass
class StreamRecord:
    """A LineStream put on the pins, with the pin time of each of its sampling edges."""

    stream: tm.LineStream
    shape: BclkShape
    times: list[int]

    def frame_start_time(self, frame_index: int) -> int | None:
        """Pin time of the sampling edge that is the transmitter's frame start for the
        stream's frame frame_index (its last bit, (S-1, W-1), comes one edge before the
        frame's FSYNC edge with delay 0, at it with delay 1)."""
        record = self.stream.frames[frame_index]
        sampling_edge = record.start - 1 + self.stream.fmt.delay
        return self.times[sampling_edge] if 0 <= sampling_edge < len(self.times) else None


class Scenario:
    """One test's stimulus for kind "rx" (tdm_rx), "tx" (tdm_tx) or "loopback" (a
    transmitter looped into a receiver on one BCLK and FSYNC): the pins along one timeline
    and the synchronous inputs per clock edge."""

    def __init__(self, kind: str, params: Params, rng: random.Random, bclk_level: int | None = None):
        self.kind = kind
        self.params = params
        self.rng = rng
        start = edge_time(RESET_CLKS + 2) + rng.randrange(CLK_PERIOD_PS)
        level = rng.randrange(2) if bclk_level is None else bclk_level
        self.pins = PinBuilder(rng, start, bclk=level)
        self.ctrl = ControlPlan(
            initial={
                "rst_n": 0,
                "enable": 0,
                "cfg_slots": 1,
                "cfg_slot_width": 0,
                "cfg_delay": 0,
                "cfg_fsync_edge": 1,
                "cfg_sample_edge": 1,
                "cfg_slot_en": params.all_slots,
            }
        )
        self.ctrl.set(RESET_CLKS, rst_n=1)
        self.last_edge = RESET_CLKS
        self.streams: list[StreamRecord] = []
        self.n_edges = 0
        self.notes: list[str] = []

    # -- building ------------------------------------------------------------------------

    def edge_now(self, after: int = 1) -> int:
        """An edge after everything on the pins and every input change so far."""
        return max(capture_edge(self.pins.cursor) + after, self.last_edge + 1)

    def enable(self, fmt: tm.TdmFormat, slot_en: int | None = None, edge: int | None = None, **cfg) -> int:
        """enable high with the format's cfg (and slot mask) from edge on."""
        edge = self.edge_now() if edge is None else edge
        values = fmt.cfg()
        values.update(cfg)
        self.set(edge, enable=1, **values)
        if self.kind != "rx":
            self.set(edge, cfg_slot_en=self.params.all_slots if slot_en is None else slot_en)
        return edge

    def set(self, edge: int, **values) -> None:
        self.ctrl.set(edge, **values)
        self.last_edge = max(self.last_edge, edge)

    def disable(self, edge: int | None = None, low_clks: int | None = None) -> int:
        """enable low from edge on, for low_clks clocks if given."""
        edge = self.edge_now() if edge is None else edge
        self.set(edge, enable=0)
        if low_clks is not None:
            self.set(edge + low_clks, enable=1)
        return edge

    def reset(self, edge: int, clocks: int) -> None:
        self.set(edge, rst_n=0)
        self.set(edge + clocks, rst_n=1)

    def lines(self, stream: tm.LineStream, shape: BclkShape, holds: dict[int, int] | None = None) -> StreamRecord:
        """The stream on the pins from the cursor on; holds maps a sampling edge's index to
        clocks that BCLK stops for before it."""
        fsync, sdin = stream.arrays()
        times = self.pins.bits(shape, stream.fmt.sample_edge, fsync, sdin if self.kind == "rx" else None, holds)
        record = StreamRecord(stream, shape, times)
        self.streams.append(record)
        return record

    def edge_with_bclk(self, first: int, level: int) -> int:
        """The first edge from first on at which the BCLK pin has been at level for two
        clocks and stays there for two more."""
        levels = self.pins.levels_at_edges("bclk", capture_edge(self.pins.cursor) + 4)
        for k in range(max(first, 2), len(levels) - 2):
            if all(levels[k + d] == level for d in (-2, -1, 0, 1, 2)):
                return k
        raise ValueError(f"BCLK never at {level} after edge {first}")

    def hold_clks(self, clocks: int) -> None:
        """BCLK, FSYNC and SDIN hold still for clocks."""
        self.pins.hold_clks(clocks)

    def load(self, edge: int, samples, spread: bool = False) -> int:
        """tx_load for one clock, sampled at edge. Loads keep a clock between them (tx_load
        is one clock long): with spread a load too close to another moves later, else it is
        an error in the test."""
        loads = self.ctrl.loads
        while edge in loads or edge - 1 in loads or edge + 1 in loads:
            if not spread:
                raise ValueError(f"load at edge {edge} next to another")
            edge += 1
        self.ctrl.load(edge, tm.pack(samples, self.params.sample_w))
        self.last_edge = max(self.last_edge, edge + 1)
        return edge

    def finish(self, tail_clks: int = TAIL_CLKS) -> int:
        last_control = max(
            [edge for changes in self.ctrl.changes.values() for edge, _ in changes] + list(self.ctrl.loads) + [0]
        )
        self.n_edges = max(capture_edge(self.pins.cursor), last_control + 1) + tail_clks
        return self.n_edges

    # -- model ---------------------------------------------------------------------------

    def inputs(self, sdin=None) -> tm.ClockInputs:
        n_edges = self.n_edges
        ctrl = self.ctrl
        return tm.ClockInputs(
            bclk=self.pins.levels_at_edges("bclk", n_edges),
            fsync=self.pins.levels_at_edges("fsync", n_edges),
            sdin=self.pins.levels_at_edges("sdin", n_edges) if sdin is None else sdin,
            rst_n=ctrl.per_edge("rst_n", n_edges),
            enable=ctrl.per_edge("enable", n_edges),
            cfg_slots=ctrl.per_edge("cfg_slots", n_edges),
            cfg_slot_width=ctrl.per_edge("cfg_slot_width", n_edges),
            cfg_delay=ctrl.per_edge("cfg_delay", n_edges),
            cfg_fsync_edge=ctrl.per_edge("cfg_fsync_edge", n_edges),
            cfg_sample_edge=ctrl.per_edge("cfg_sample_edge", n_edges),
            cfg_slot_en=ctrl.per_edge("cfg_slot_en", n_edges),
            tx_load=ctrl.load_array(n_edges),
            tx_pcm=dict(ctrl.loads),
        )

    def predict(self) -> dict[str, tm.Trace]:
        """The model's trace of each top; in a loopback the receiver's model is fed the
        transmitter's modelled line."""
        if not self.n_edges:
            self.finish()
        params = self.params
        if self.kind == "rx":
            return {"rx": tm.TdmPortModel("rx", params.n_ch, params.sample_w).run(self.inputs())}
        tx = tm.TdmPortModel("tx", params.n_ch, params.sample_w).run(self.inputs())
        if self.kind == "tx":
            return {"tx": tx}
        rx = tm.TdmPortModel("rx", params.n_ch, params.sample_w).run(self.inputs(sdin=tm.loopback_sdin(tx)))
        return {"tx": tx, "rx": rx}

    # -- driving -------------------------------------------------------------------------

    def input_names(self) -> list[str]:
        names = ["rst_n", "enable", *CFG_NAMES]
        if self.kind != "rx":
            names += ["cfg_slot_en", "tx_load", "tx_pcm"]
        return names

    def pin_names(self) -> list[str]:
        return ["bclk", "fsync", "sdin"] if self.kind == "rx" else ["bclk", "fsync"]

    def initial_inputs(self) -> dict[str, int]:
        values = {name: self.pins.initial[name] for name in self.pin_names()}
        for name in self.input_names():
            if name in ("tx_load", "tx_pcm"):
                values[name] = 0
            else:
                values[name] = self.ctrl.initial.get(name, 0)
        return values

    def events(self) -> list[tuple[int, list[tuple[str, int]]]]:
        """Every input change as (time, [(input, value), ...]), in time order."""
        by_time: dict[int, list[tuple[str, int]]] = {}
        for line in self.pin_names():
            for t, value in self.pins.changes[line]:
                by_time.setdefault(t, []).append((line, value))
        names = set(self.input_names())
        for name, changes in self.ctrl.changes.items():
            if name not in names:
                continue
            for edge, value in changes:
                if edge > 0:
                    by_time.setdefault(input_time(edge), []).append((name, value))
        if self.kind != "rx":
            for edge in sorted(self.ctrl.loads):
                by_time.setdefault(input_time(edge), []).extend(
                    [("tx_pcm", self.ctrl.loads[edge]), ("tx_load", 1)]
                )
                if edge + 1 not in self.ctrl.loads:
                    by_time.setdefault(input_time(edge + 1), []).append(("tx_load", 0))
        return sorted(by_time.items())

    def output_names(self) -> list[str]:
        if self.kind == "rx":
            return list(tm.RX_OUTPUTS)
        if self.kind == "tx":
            return list(tm.TX_OUTPUTS)
        return list(tm.TX_OUTPUTS) + list(tm.RX_OUTPUTS)

    def sample_times(self) -> list[int]:
        """Sampling edges at which a receiver on the transmitter's line takes a bit."""
        if self.kind == "rx":
            return []
        return sorted(t for record in self.streams for t in record.times)


@dataclass
class Result:
    traces: dict[str, tm.Trace]
    monitor: OutputMonitor
    line_reads: dict[int, tuple[int, int]] = field(default_factory=dict)

    def sim_changes(self, name: str) -> list[tuple[int, int]]:
        return sim_edges(self.monitor, name)

    def sim_frames(self) -> list[tuple[int, int]]:
        """(edge, rx_pcm) at every rx_frame the design showed."""
        pcm = self.sim_changes("rx_pcm")
        frames = []
        for edge, value in self.sim_changes("rx_frame"):
            if value:
                frames.append((edge, value_at(pcm, edge)))
        return frames


def value_at(changes: list[tuple[int, int]], edge: int) -> int:
    value = 0
    for k, v in changes:
        if k > edge:
            break
        value = v
    return value


def sim_edges(monitor: OutputMonitor, name: str) -> list[tuple[int, int]]:
    """A monitored output as (edge, value) changes from the monitor's first edge."""
    start_edge = (monitor.start_time - CLK_T0_PS) // CLK_PERIOD_PS
    result = [(start_edge, monitor.initial[name])]
    for t, value in monitor.changes[name]:
        offset = t - CLK_T0_PS
        if offset % CLK_PERIOD_PS:
            raise AssertionError(f"{name} changed at {t / 1000:.3f} ns, between clock edges (not from a register)")
        edge = offset // CLK_PERIOD_PS
        if result and result[-1][0] == edge:
            result.pop()
        if not result or result[-1][1] != value:
            result.append((edge, value))
    return result


def _fmt_value(name: str, value: int, params: Params) -> str:
    if name in ("rx_pcm",):
        channels = tm.unpack(value, params.n_ch, params.sample_w)
        digits = (params.sample_w + 3) // 4
        return "[" + " ".join(f"{c:0{digits}x}" for c in channels) + "]"
    return str(value)


def compare_outputs(names, trace_of, monitor: OutputMonitor, params: Params, end_edge: int) -> list[str]:
    """Every output's changes, at their edges, against the model's."""
    problems = []
    start_edge = (monitor.start_time - CLK_T0_PS) // CLK_PERIOD_PS
    for name in names:
        trace = trace_of(name)
        expected = [(start_edge, trace.value_at(name, start_edge))]
        expected += [(k, v) for k, v in trace.changes[name] if start_edge < k <= end_edge]
        actual = [(k, v) for k, v in sim_edges(monitor, name) if k <= end_edge]
        if expected == actual:
            continue
        for i in range(max(len(expected), len(actual))):
            expected_item = expected[i] if i < len(expected) else None
            actual_item = actual[i] if i < len(actual) else None
            if expected_item != actual_item:
                def show(item):
                    if item is None:
                        return "nothing"
                    return f"{_fmt_value(name, item[1], params)} at edge {item[0]} ({edge_time(item[0]) / 1000:.3f} ns)"

                problems.append(f"{name}: change {i}: expected {show(expected_item)}, design gave {show(actual_item)}")
                break
    return problems


async def run_scenario(dut, sc: Scenario) -> Result:
    """Plays the scenario on the design and compares every output change, at its clock edge,
    with the model; a transmitter's line is also read at the pins' sampling edges, as a
    receiver on the line would take it (check_line_reads)."""
    if not sc.n_edges:
        sc.finish()
    traces = sc.predict()
    initial = sc.initial_inputs()
    # The test wrapper has the inputs of both tops and the loopback select: those the
    # scenario does not drive stay at 0.
    for name in ("sdin", "cfg_slot_en", "tx_load", "tx_pcm", "loopback"):
        if name not in initial and hasattr(dut, name):
            initial[name] = 0
    if sc.kind == "loopback":
        initial["loopback"] = 1
    base = await start_clock(dut, initial)
    monitor = OutputMonitor(dut, sc.output_names(), base)
    events = sc.events()
    samples = sc.sample_times()
    names = ("sdout", "sdout_en") if samples else ()
    task = start_soon(drive(dut, events, samples=samples, sample_names=names, base=base))
    start = base + edge_time(MONITOR_EDGE) + CLK_PERIOD_PS // 4
    await Timer(start - get_sim_time("step"), unit="step")
    monitor.start()
    reads = await task
    end_time = base + edge_time(sc.n_edges - 1) + CLK_PERIOD_PS // 4
    now = get_sim_time("step")
    if end_time > now:
        await Timer(end_time - now, unit="step")
    monitor.stop()

    def trace_of(name: str) -> tm.Trace:
        return traces["rx"] if name.startswith("rx_") else traces["tx"]

    problems = compare_outputs(sc.output_names(), trace_of, monitor, sc.params, sc.n_edges - 1)
    result = Result(traces, monitor, {t: values for t, values in reads})
    if sc.kind != "rx":
        problems += check_line_reads(result)
    if problems:
        dut._log.error("scenario: " + "; ".join(sc.notes[:8]))
        raise AssertionError("design differs from the model:\n  " + "\n  ".join(problems[: 3 * MAX_REPORTED]))
    return result


def check_line_reads(result: Result) -> list[str]:
    """SDOUT and sdout_en at every sampling edge at the pins, against the model's; and no
    change that a launching edge makes comes within a clock before a sampling edge or in
    the 2 clocks after it, where the receivers on the line take the bit."""
    trace = result.traces["tx"]
    problems = []
    launches = set(trace.events["launch"])
    read_times = sorted(result.line_reads)
    for name in ("sdout", "sdout_en"):
        for edge, _ in result.sim_changes(name)[1:]:
            if edge not in launches:
                continue
            change_time = edge_time(edge)
            read_index = bisect.bisect_left(read_times, change_time - 2 * CLK_PERIOD_PS)
            if read_index < len(read_times) and read_times[read_index] - CLK_PERIOD_PS < change_time:
                problems.append(
                    f"{name} changed at {change_time / 1000:.3f} ns, inside the receivers' window of the sampling edge "
                    f"at {read_times[read_index] / 1000:.3f} ns"
                )
                break
    for t, (sdout, sdout_en) in sorted(result.line_reads.items()):
        edge = (t - CLK_T0_PS) // CLK_PERIOD_PS
        expected = (trace.value_at("sdout", edge), trace.value_at("sdout_en", edge))
        if expected != (sdout, sdout_en):
            problems.append(
                f"line at the sampling edge {t / 1000:.3f} ns: sdout, sdout_en expected {expected}, read "
                f"{(sdout, sdout_en)}"
            )
            if len(problems) >= MAX_REPORTED:
                break
    return problems


# ----------------------------------------------------------------------------------------
# Checks at the format level, independent of the clock-level model
# ----------------------------------------------------------------------------------------


def whole_frames(record: StreamRecord) -> list[int]:
    """Indices of the stream's frames that are whole and followed by an FSYNC edge at
    n = F: the frames a framed receiver completes."""
    frames = record.stream.frames
    fmt = record.stream.fmt
    result = []
    for j, frame in enumerate(frames[:-1]):
        if frame.length == fmt.frame_bits and frames[j + 1].start == frame.start + frame.length:
            result.append(j)
    return result


def expected_rx_values(record: StreamRecord, params: Params) -> dict[int, int]:
    """Frame index to the rx_pcm its bits give (deserialized from the serial format)."""
    fmt = record.stream.fmt
    values = {}
    for j in whole_frames(record):
        samples = tm.deserialize(record.stream.frames[j].bits, fmt, params.sample_w, params.n_ch)[0]
        values[j] = tm.pack(samples, params.sample_w)
    return values


def check_rx_subsequence(frames: list[int], expected: list[int], what: str) -> None:
    """Every frame shown is the next of the expected ones (frames may be skipped)."""
    expected_index = 0
    for value in frames:
        while expected_index < len(expected) and expected[expected_index] != value:
            expected_index += 1
        if expected_index == len(expected):
            raise AssertionError(f"{what}: rx_pcm {value:x} is not one of the frames sent, in order")
        expected_index += 1


def line_bits(result: Result, record: StreamRecord, frame_index: int) -> tuple[list[int], list[int]]:
    """The bits and enables a receiver takes for a frame of the stream from the
    transmitter's line (None where the stream ends)."""
    fmt = record.stream.fmt
    start = record.stream.frames[frame_index].start
    bits, enables = [], []
    for b in range(fmt.frame_bits):
        sampling_edge = start + fmt.delay + b
        if sampling_edge >= len(record.times):
            break
        sdout, sdout_en = result.line_reads[record.times[sampling_edge]]
        bits.append(sdout)
        enables.append(sdout_en)
    return bits, enables


def check_tx_frame(result: Result, record: StreamRecord, frame_index: int, samples, slot_en: int, params: Params):
    """The line carries the samples in the frame, in the enabled slots only."""
    fmt = record.stream.fmt
    bits, enables = line_bits(result, record, frame_index)
    exp_bits, exp_en = tm.serialize([samples], fmt, params.sample_w, slot_en)
    if bits != [int(b) for b in exp_bits[: len(bits)]] or enables != [int(e) for e in exp_en[: len(enables)]]:
        got = tm.deserialize(bits + [0] * (fmt.frame_bits - len(bits)), fmt, params.sample_w, params.n_ch)[0]
        raise AssertionError(
            f"frame {frame_index} on the line: expected samples {[hex(s) for s in samples]} in slots "
            f"{slot_en:b}, got {[hex(s) for s in got]} with enables {''.join(map(str, enables))}"
        )


def aligned(samples, fmt: tm.TdmFormat, params: Params, slot_en: int | None = None) -> list[int]:
    """Samples as a receiver gets them back after a transmitter sent them in the format."""
    result = []
    for c in range(params.n_ch):
        if c >= fmt.slots or (slot_en is not None and not (slot_en >> c) & 1):
            result.append(0)
        else:
            slot = tm.sample_to_slot(samples[c], fmt.width, params.sample_w)
            result.append(tm.slot_to_sample(slot, fmt.width, params.sample_w))
    return result


# ----------------------------------------------------------------------------------------
# Segments: a format enabled, frames on the line, the port disabled
# ----------------------------------------------------------------------------------------


@dataclass
class Segment:
    """Frames of one format between an enable edge and the edge that disables the port."""

    fmt: tm.TdmFormat
    record: StreamRecord
    enable_edge: int
    disable_edge: int | None
    samples: list[list[int]]
    slot_en: int | None = None

    @property
    def end_edge(self) -> int:
        return self.disable_edge + 2 if self.disable_edge is not None else 1 << 62


def common_formats(params: Params) -> list[tuple[str, tm.TdmFormat, int]]:
    """The specification's common formats that fit N_CH, with their FSYNC widths: I2S
    and left-justified with a 50 % word clock, DSP A, DSP B and TDM8 with a one-BCLK pulse."""
    formats = []
    if params.n_ch >= 2:
        formats.append(("i2s", tm.i2s(1), tm.word_clock_width(tm.i2s(1))))
        formats.append(("left_justified", tm.left_justified(1), tm.word_clock_width(tm.left_justified(1))))
    slots = min(2, params.n_ch)
    formats.append(("dsp_a", tm.dsp_a(slots, 0), 1))
    formats.append(("dsp_b", tm.dsp_b(slots, 0), 1))
    if params.n_ch >= 8:
        formats.append(("tdm8", tm.tdm8(), 1))
    return formats


def frames_segment(
    sc: Scenario,
    fmt: tm.TdmFormat,
    shape: BclkShape,
    n_frames: int = 3,
    fsync_width: int = 1,
    samples: list[list[int]] | None = None,
    slot_en: int | None = None,
    lead: int = 3,
    tail: int = 3,
    disable: bool = True,
    raw_bits: list | None = None,
) -> Segment:
    """Enable with fmt, lead sampling edges of idle FSYNC, whole frames of random (or the
    given) samples, the FSYNC edge that completes the last of them and tail sampling edges,
    then BCLK stops and, with disable, the port is disabled."""
    params = sc.params
    if samples is None:
        samples = [random_samples(sc.rng, params.n_ch, params.sample_w) for _ in range(n_frames)]
    enable_edge = sc.enable(fmt, slot_en=slot_en)
    stream = tm.LineStream(fmt)
    stream.idle(lead)
    if raw_bits is None:
        stream.frames_of(samples, params.sample_w, fsync_width)
    else:
        for bits in raw_bits:
            stream.frame(bits, fsync_width=fsync_width)
    closing_bits = [sc.rng.getrandbits(1) for _ in range(fmt.frame_bits)]
    stream.frame(closing_bits, length=tail + 1, fsync_width=fsync_width)
    record = sc.lines(stream, shape)
    disable_edge = sc.disable() if disable else None
    sc.hold_clks(6)
    return Segment(fmt, record, enable_edge, disable_edge, samples, slot_en)


def frames_in(frames: list[tuple[int, int]], segment: Segment) -> list[tuple[int, int]]:
    return [(edge, value) for edge, value in frames if segment.enable_edge <= edge <= segment.end_edge]


def pulses_in(changes: list[tuple[int, int]], first: int, last: int) -> list[int]:
    return [edge for edge, value in changes if value and first <= edge <= last]


# ----------------------------------------------------------------------------------------
# Transmitter loads
# ----------------------------------------------------------------------------------------


@dataclass
class TxFrame:
    """A frame of the stream that the transmitter sends: the edge (C+2) of the frame start
    before it and the loads counted for it (edge, samples), sampled after the previous frame
    start (or the enable edge) and up to its own."""

    index: int
    start_edge: int
    loads: list[tuple[int, list[int]]] = field(default_factory=list)

    def expected(self, n_ch: int) -> list[int]:
        """The frame register: the last load, or zeros after an underrun."""
        return list(self.loads[-1][1]) if self.loads else [0] * n_ch


def tx_frames(record: StreamRecord) -> list[TxFrame]:
    """The frames a transmitter framed from the stream's first FSYNC edge sends: from the
    first with delay 1 (its frame start is that FSYNC edge), from the second with delay 0
    (the first frame start is the first frame's last bit)."""
    fmt = record.stream.fmt
    result = []
    for j in range(0 if fmt.delay else 1, len(record.stream.frames)):
        start_time = record.frame_start_time(j)
        if start_time is not None:
            result.append(TxFrame(j, capture_edge(start_time) + 2))
    return result


def plan_loads(sc: Scenario, record: StreamRecord, enable_edge: int, pattern) -> list[TxFrame]:
    """Loads for every frame the transmitter sends: pattern(rng, first, last) gives the
    edges of the loads counted for a frame, within first .. last (the clock after the
    previous frame start's edge up to its own edge)."""
    frames = tx_frames(record)
    previous = enable_edge
    params = sc.params
    for frame in frames:
        for edge in sorted(set(pattern(sc.rng, previous + 1, frame.start_edge))):
            samples = random_samples(sc.rng, params.n_ch, params.sample_w)
            sc.load(edge, samples)
            frame.loads.append((edge, samples))
        previous = frame.start_edge
    return frames


def one_load(rng, first: int, last: int) -> list[int]:
    """One load clear of both frame starts."""
    return [rng.randint(first + 2, max(first + 2, last - 3))]


def check_tx_frames(
    result: Result, record: StreamRecord, frames: list[TxFrame], slot_en: int, params: Params, enable_edge: int
):
    """The line carries each frame's samples in the enabled slots, nothing before the first
    frame sent, and the underruns and overruns the loads give."""
    first_sent = min((frame.index for frame in frames), default=len(record.stream.frames))
    for j in range(first_sent):
        _, enables = line_bits(result, record, j)
        assert not any(enables), f"frame {j}: the line driven before the first frame sent"
    for frame in frames:
        check_tx_frame(result, record, frame.index, frame.expected(params.n_ch), slot_en, params)
    if frames:
        last = max(frame.start_edge for frame in frames)
        underruns = pulses_in(result.sim_changes("tx_underrun"), enable_edge, last)
        overruns = pulses_in(result.sim_changes("tx_overrun"), enable_edge, last)
        want_underruns = [frame.start_edge for frame in frames if not frame.loads]
        want_overruns = [edge for frame in frames for edge, _ in frame.loads[1:]]
        assert underruns == want_underruns, f"tx_underrun at {underruns}, the loads give {want_underruns}"
        assert overruns == want_overruns, f"tx_overrun at {overruns}, the loads give {want_overruns}"


@dataclass
class TxSegment:
    fmt: tm.TdmFormat
    record: StreamRecord
    enable_edge: int
    disable_edge: int | None
    frames: list[TxFrame]
    slot_en: int


def tx_segment(
    sc: Scenario,
    fmt: tm.TdmFormat,
    shape,
    n_frames: int = 3,
    fsync_width: int = 1,
    slot_en: int | None = None,
    pattern=one_load,
    lead: int = 3,
    tail: int = 3,
    disable: bool = True,
    enable_edge: int | None = None,
) -> TxSegment:
    """Enable with fmt and slot_en, lead sampling edges of idle FSYNC, n_frames whole
    frames and the FSYNC edge after them, tail sampling edges, BCLK stopping; loads by
    pattern for every frame sent; then the port disabled."""
    slot_en = sc.params.all_slots if slot_en is None else slot_en
    enable_edge = sc.enable(fmt, slot_en=slot_en, edge=enable_edge)
    stream = tm.LineStream(fmt)
    stream.idle(lead)
    for _ in range(n_frames):
        stream.frame(fsync_width=fsync_width)
    stream.frame(length=tail + 1, fsync_width=fsync_width)
    record = sc.lines(stream, shape)
    frames = plan_loads(sc, record, enable_edge, pattern)
    disable_edge = sc.disable() if disable else None
    sc.hold_clks(6)
    return TxSegment(fmt, record, enable_edge, disable_edge, frames, slot_en)


def check_segment(result: Result, segment: TxSegment, params: Params) -> None:
    """A segment without faults: the frames and pulses its loads give, no sync error and no
    BCLK loss."""
    check_tx_frames(result, segment.record, segment.frames, segment.slot_en, params, segment.enable_edge)
    last = segment.disable_edge + 2 if segment.disable_edge is not None else 1 << 62
    for name in ("tx_sync_err", "tx_bclk_loss"):
        assert not pulses_in(result.sim_changes(name), segment.enable_edge, last), f"{name} in a clean segment"
