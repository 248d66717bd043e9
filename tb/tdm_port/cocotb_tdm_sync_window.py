"""Cocotb tests of tdm-port with the synchronizer's capture window swept: the build takes the
testbench model of sync_2ff that captures each input change one clock late at random, per
bit, from a seeded LFSR (the specification's Pin timing: the capture edge is the first or
the second clock edge after a pin change). The model (tdm_model) is fed the levels the
first rank took, computed here from the same LFSR, so run_scenario still compares every
output clock by clock; each test also checks that the frames sent are the frames received.
"""

from __future__ import annotations

import cocotb
import numpy as np

import tdm_model as tm
from tdm_env import (
    FAST,
    FAST_5_7,
    FAST_7_5,
    JITTER_13,
    SLOW,
    Params,
    Scenario,
    aligned,
    case_rng,
    check_segment,
    common_formats,
    expected_rx_values,
    frames_in,
    frames_segment,
    pulses_in,
    run_scenario,
    tx_segment,
    whole_frames,
)

# The window model's LFSR, seed mixing and taps (tb/tdm_port/models/sync_2ff_window.sv).
LFSR_TAPS = 0x8020_0003
TAP_STEP = 11
TAP_OFFSET = 5
SEED_MULT = 0x9E37_79B1
WIDTH_MULT = 0x85EB_CA6B
DEFAULT_SEED = 1
MASK32 = 0xFFFF_FFFF
# The front end's synchronizer takes BCLK in bit 0 and the lines (FSYNC, SDIN) above it.
RX_SYNC_WIDTH = 3
TX_SYNC_WIDTH = 2


def window_seed() -> int:
    """The seed the window model reads: the plusarg sync_window_seed, else the simulator's
    seed plusarg, else its parameter's default."""
    plusargs = cocotb.plusargs
    if "sync_window_seed" in plusargs:
        return int(plusargs["sync_window_seed"])
    for name in plusargs:
        if name.startswith("verilator+seed+"):
            return int(name[len("verilator+seed+") :])
    return DEFAULT_SEED


def lfsr_init(seed: int, width: int) -> int:
    value = ((seed * SEED_MULT) ^ (width * WIDTH_MULT) ^ 1) & MASK32
    return value or 1


def window_levels(pins: list[np.ndarray], rst_n: np.ndarray, seed: int) -> tuple[list[np.ndarray], int]:
    """The levels the window model's first rank takes at each clock edge, one array per
    bit of its input (pins: the pin level before each edge), and how many changes it took
    one clock late. In reset the rank holds 0 and the LFSR its seed; out of reset a bit
    whose pin differs from the rank keeps the old level for one edge when its LFSR tap is
    1, and takes the pin at the edge after."""
    width = len(pins)
    n = len(rst_n)
    taps = [(TAP_STEP * i + TAP_OFFSET) % 32 for i in range(width)]
    init = lfsr_init(seed, width)
    lfsr = init
    meta = [0] * width
    late = [False] * width
    out = [np.zeros(n, dtype=np.uint8) for _ in range(width)]
    pin_lists = [p.astype(np.uint8).tolist() for p in pins]
    rst = rst_n.astype(bool).tolist()
    late_count = 0
    for k in range(n):
        if not rst[k]:
            meta = [0] * width
            late = [False] * width
            lfsr = init
            continue
        for i in range(width):
            pin = pin_lists[i][k]
            hold = pin != meta[i] and not late[i] and (lfsr >> taps[i]) & 1
            if hold:
                late_count += 1
            else:
                meta[i] = pin
            late[i] = bool(hold)
            if meta[i]:
                out[i][k] = 1
        lfsr = (lfsr >> 1) ^ LFSR_TAPS if lfsr & 1 else lfsr >> 1
    return out, late_count


class WindowScenario(Scenario):
    """A Scenario whose model sees what each top's windowed synchronizer took: the
    transmitter's BCLK and FSYNC, the receiver's BCLK, FSYNC and SDIN (in a loop, the
    transmitter's modelled line)."""

    late_captures = 0

    def _windowed(self, inputs: tm.ClockInputs, width: int) -> tm.ClockInputs:
        pins = [inputs.bclk, inputs.fsync] + ([inputs.sdin] if width == RX_SYNC_WIDTH else [])
        levels, late = window_levels(pins, inputs.rst_n, window_seed())
        self.late_captures += late
        inputs.bclk = levels[0]
        inputs.fsync = levels[1]
        if width == RX_SYNC_WIDTH:
            inputs.sdin = levels[2]
        return inputs

    def predict(self) -> dict[str, tm.Trace]:
        if not self.n_edges:
            self.finish()
        params = self.params
        self.late_captures = 0
        if self.kind == "rx":
            inputs = self._windowed(self.inputs(), RX_SYNC_WIDTH)
            return {"rx": tm.TdmPortModel("rx", params.n_ch, params.sample_w).run(inputs)}
        tx = tm.TdmPortModel("tx", params.n_ch, params.sample_w).run(self._windowed(self.inputs(), TX_SYNC_WIDTH))
        if self.kind == "tx":
            return {"tx": tx}
        rx_inputs = self._windowed(self.inputs(sdin=tm.loopback_sdin(tx)), RX_SYNC_WIDTH)
        rx = tm.TdmPortModel("rx", params.n_ch, params.sample_w).run(rx_inputs)
        return {"tx": tx, "rx": rx}


def formats_both_edges(params: Params):
    """The common formats, each sampled on BCLK rising and on falling edges."""
    for name, fmt, fsync_width in common_formats(params):
        for sample_edge in (1, 0):
            yield f"{name}, sampling on {'rising' if sample_edge else 'falling'}", fmt.replace(
                sample_edge=sample_edge
            ), fsync_width


def check_loop(result, segment, params: Params, name: str) -> None:
    """The transmitter sends each frame's load in its frame (and the underruns and overruns
    the loads give), and the receiver shows what was sent, aligned, with no sync error and
    no BCLK loss on either side."""
    check_segment(result, segment, params)
    sent = {frame.index: frame for frame in segment.frames}
    want = []
    for j in whole_frames(segment.record):
        frame = sent.get(j)
        samples = frame.expected(params.n_ch) if frame else [0] * params.n_ch
        want.append(tm.pack(aligned(samples, segment.fmt, params, segment.slot_en), params.sample_w))
    last = segment.disable_edge + 2
    shown = [value for edge, value in result.sim_frames() if segment.enable_edge <= edge <= last]
    assert shown == want, f"{name}: received {[hex(v) for v in shown]}, sent {[hex(v) for v in want]}"
    for pulse in ("rx_sync_err", "rx_bclk_loss"):
        assert not pulses_in(result.sim_changes(pulse), segment.enable_edge, last), f"{name}: {pulse}"


async def loop_formats(dut, name: str, shapes, n_frames: int) -> None:
    params = Params.from_env()
    sc = WindowScenario("loopback", params, case_rng(name))
    segments = []
    for i, (label, fmt, fsync_width) in enumerate(formats_both_edges(params)):
        shape = shapes[i % len(shapes)]
        sc.notes.append(f"{label}: {fmt.describe()}, {shape.describe()}")
        mask = params.all_slots if i % 3 else sc.rng.getrandbits(params.n_ch)
        segments.append((label, tx_segment(sc, fmt, shape, n_frames, fsync_width, slot_en=mask)))
    result = await run_scenario(dut, sc)
    assert sc.late_captures > 0, "the window model took no change late"
    dut._log.info(f"{sc.late_captures} input changes taken one clock late")
    for label, segment in segments:
        check_loop(result, segment, params, label)


@cocotb.test()
async def window_loop_fast(dut):
    """Every common format on both BCLK edges through the loop at clk/12, the fastest BCLK
    (even duty and 5/7 and 7/5, where a 5-clock phase leaves SDOUT one clock of margin),
    with the capture window swept in both tops."""
    await loop_formats(dut, "window_loop_fast", (FAST, FAST_5_7, FAST_7_5), 4)


@cocotb.test()
async def window_loop_slow(dut):
    """Every common format on both BCLK edges through the loop at clk/100 (37/63 duty),
    with the capture window swept in both tops."""
    await loop_formats(dut, "window_loop_slow", (SLOW,), 3)


@cocotb.test()
async def window_rx_pins(dut):
    """The receiver alone on the clock master's SDIN, every common format on both BCLK
    edges at clk/12 and at a jittered clk/13 whose data changes 0.8 ns before the
    launching edge: the frames shown are the frames sent."""
    params = Params.from_env()
    sc = WindowScenario("rx", params, case_rng("window_rx_pins"))
    segments = []
    for i, (label, fmt, fsync_width) in enumerate(formats_both_edges(params)):
        shape = (FAST_5_7, JITTER_13)[i % 2]
        sc.notes.append(f"{label}: {fmt.describe()}, {shape.describe()}")
        segments.append((label, frames_segment(sc, fmt, shape, 3, fsync_width)))
    result = await run_scenario(dut, sc)
    assert sc.late_captures > 0, "the window model took no change late"
    for label, segment in segments:
        expected = expected_rx_values(segment.record, params)
        shown = [value for _, value in frames_in(result.sim_frames(), segment)]
        want = [expected[j] for j in sorted(expected)]
        assert shown == want, f"{label}: received {[hex(v) for v in shown]}, sent {[hex(v) for v in want]}"
