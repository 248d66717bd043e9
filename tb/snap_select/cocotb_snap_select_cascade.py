"""Cascade tests of snap_select: two instances side by side (tb_snap_select_cascade), driven
the way the integration guide's "More than 32 outputs" tells an integrator to, with every
output and status of both instances checked in every cycle against their models.
"""

from __future__ import annotations

import copy
import inspect
import json
import os
import random
from collections import deque
from dataclasses import dataclass, field

import cocotb
import numpy as np
from cocotb import start_soon
from cocotb.clock import Clock
from cocotb.handle import Immediate
from cocotb.triggers import Event, ReadOnly, RisingEdge, Timer

from axi_fault_slave import RESP_OKAY, RESP_SLVERR, AxiFaultSlave, BurstFault
from ss_model import SILENCE, ErrCause, OrderingModel, Params, XfadeModel, entry_to_code, fetch_outcome, plan_bursts
from ss_top_env import STATUS_OUTPUTS, make_entry, pack, random_samples, salvo_bytes, unpack

CLOCK_PERIOD_NS = 4
MIN_TICK_SPACING = 64
# Edge T samples the tick; out_pcm shows y(n) and out_tick is high from the cycle T+2.
OUTPUT_LATENCY = 2
RESET_CYCLES = 4
RAM_SIZE = 1 << 16
FETCH_TIMEOUT_CLOCKS = 2000
TEST_TIMEOUT_MS = 10
N_INSTANCES = 2
PARAMS_ENV = "SS_TOP_PARAMS"

# Salvo addresses, one 64-byte block each, in the low 64 KB that each memory holds.
SALVO_BASE = 0x1000
SALVO_STRIDE = 0x40

# Input levels of the held samples, in units of an eighth of full scale.
SPREAD_MULTIPLIERS = (1.0, -1.37, 1.83, -0.71, 2.29, -1.11, 0.53, -2.63)

# The status outputs of each instance, port name without the instance suffix.
STATUS = tuple(name for name in STATUS_OUTPUTS if name != "out_pcm")


def params_from_env() -> Params:
    hdl = json.loads(os.environ.get(PARAMS_ENV, "{}"))
    return Params(
        n_inputs=int(hdl.get("N_INPUTS", 8)),
        n_outputs=int(hdl.get("N_OUTPUTS", 16)),
        sample_w=int(hdl.get("SAMPLE_W", 24)),
        xfade_len=int(hdl.get("XFADE_LEN", 64)),
        axi_data_w=int(hdl.get("AXI_DATA_W", 32)),
        axi_addr_w=int(hdl.get("AXI_ADDR_W", 32)),
    )


def model_takes_bypass() -> bool:
    return "bypass" in inspect.signature(XfadeModel.tick).parameters


class CascadeCheckError(AssertionError):
    """A mismatch between an instance and its models."""


@dataclass
class Fetch:
    """One fetch command of one instance, from queueing to its fetch_done."""

    addr: int
    responses: list | None = None  # the faulty R beats the memory returns, per burst
    accept_cycle: int | None = None
    start_cycle: int | None = None
    done_cycle: int | None = None
    outcome: object = None  # ss_model.FetchOutcome, from the memory at acceptance
    salvo_err: bool | None = None
    cause: int | None = None
    err_output: int | None = None
    done: Event = field(default_factory=Event)


class Instance:
    """One snap_select of the cascade: its ports, its memory, its models and expectations."""

    def __init__(self, bench: Cascade, index: int, memory: str):
        self.bench = bench
        self.index = index
        self.params = bench.params
        dut = bench.dut
        self.prefix = f"m{index}_axi"
        self.handles = {name: getattr(dut, f"{name}_{index}") for name in STATUS}
        self.out_pcm = getattr(dut, f"out_pcm_{index}")
        self.fetch_port = getattr(dut, f"fetch_{index}")
        self.salvo_addr = getattr(dut, f"salvo_addr_{index}")
        self.bypass_port = getattr(dut, f"xfade_bypass_{index}")
        self.memory_kind = memory
        self.ram = None
        self.slave = None
        self.xfade = XfadeModel(self.params)
        self.ordering = OrderingModel()
        self.shadow: list[int] | None = None
        self.active = [SILENCE] * self.params.n_outputs  # codes of the active table
        self.active_fetch: Fetch | None = None
        self.cmd_fetch: Fetch | None = None
        self.prev_fetch = False
        self.exp_out = 0
        self.out_events: deque = deque()
        self.exp = {"fetch_busy": 0, "take_done": 0, "take_late": 0, "xfade_active": 0}
        self.obs: dict = {}
        self.observed_out: list[int] = []  # out_pcm in each out_tick cycle
        self.commits: list[dict] = []  # tick index, cycle and entries of every take applied
        self.take_done_cycles: list[int] = []
        self.take_late_cycles: list[int] = []
        self.fetches: list[Fetch] = []
        self._no_take: XfadeModel | None = None

    # -- memory ---------------------------------------------------------------

    def start_memory(self) -> None:
        dut = self.bench.dut
        if self.memory_kind == "ram":
            from cocotbext.axi import AxiBus, AxiRam

            bus = AxiBus.from_prefix(dut, self.prefix)
            self.ram = AxiRam(bus, dut.clk, dut.rst_n, reset_active_level=False, size=RAM_SIZE)
        elif self.memory_kind == "fault":
            self.slave = AxiFaultSlave(
                dut,
                dut.clk,
                reset=dut.rst_n,
                prefix=self.prefix,
                mem_size=RAM_SIZE,
                seed=self.bench.seed + self.index,
                zero_wait=True,
            )
        else:
            raise ValueError(f"unknown memory {self.memory_kind}")

    def write(self, addr: int, data: bytes) -> None:
        if self.ram is not None:
            self.ram.write(addr % RAM_SIZE, bytes(data))
        else:
            self.slave.write(addr, bytes(data))

    def read(self, addr: int, length: int) -> bytes:
        if self.ram is not None:
            return bytes(self.ram.read(addr % RAM_SIZE, length))
        return self.slave.read(addr, length)

    # -- per cycle ------------------------------------------------------------

    def drive(self, cycle: int, rst_n: int) -> Fetch | None:
        bench = self.bench
        rec = None
        if self.cmd_fetch is not None and rst_n and not self.prev_fetch:
            rec, self.cmd_fetch = self.cmd_fetch, None
            bench.write_port(self.salvo_addr, rec.addr)
        elif bench.pyrng.random() < 0.25:
            # salvo_addr is sampled only with fetch: other cycles carry garbage.
            bench.write_port(self.salvo_addr, bench.pyrng.getrandbits(self.params.axi_addr_w))
        bench.write_port(self.fetch_port, int(rec is not None))
        self.prev_fetch = rec is not None
        return rec

    def sample(self) -> None:
        self.obs = {name: int(handle.value) for name, handle in self.handles.items()}
        self.obs["out_pcm"] = int(self.out_pcm.value)

    def check(self, cycle: int) -> None:
        obs = self.obs
        exp_out_tick = 0
        while self.out_events and self.out_events[0][0] == cycle:
            _, self.exp_out = self.out_events.popleft()
            exp_out_tick = 1
        if obs["out_pcm"] != self.exp_out:
            params = self.params
            actual = unpack(obs["out_pcm"], params.n_outputs, params.sample_w)
            expected = unpack(self.exp_out, params.n_outputs, params.sample_w)
            diff = [(o, actual[o], expected[o]) for o in range(params.n_outputs) if actual[o] != expected[o]]
            self.fail(f"out_pcm differs from the model on {len(diff)} output(s) (output, dut, model): {diff[:6]}")
        self.expect("out_tick", obs["out_tick"], exp_out_tick)
        if exp_out_tick:
            self.observed_out.append(obs["out_pcm"])
        for name, value in self.exp.items():
            self.expect(name, obs[name], int(value))
        if obs["take_done"]:
            self.take_done_cycles.append(cycle)
        if obs["take_late"]:
            self.take_late_cycles.append(cycle)
        if obs["salvo_err"] and not obs["fetch_done"]:
            self.fail("salvo_err without fetch_done")
        if not obs["salvo_err"]:
            self.expect("salvo_err_cause outside salvo_err", obs["salvo_err_cause"], 0)
            self.expect("salvo_err_output outside salvo_err", obs["salvo_err_output"], 0)
        if obs["fetch_done"]:
            self.fetch_end(cycle)
        exp_shadow = self.ordering.shadow_valid_in_cycle(bool(obs["fetch_done"]), bool(obs["salvo_err"]))
        self.expect("shadow_valid", obs["shadow_valid"], int(exp_shadow))
        rec = self.active_fetch
        if rec is not None and rec.start_cycle is not None and cycle - rec.start_cycle > FETCH_TIMEOUT_CLOCKS:
            self.fail(f"the fetch of {rec.addr:#x} started in cycle {rec.start_cycle} has not ended")

    def fetch_end(self, cycle: int) -> None:
        rec = self.active_fetch
        if rec is None or rec.start_cycle is None or not self.ordering.fetch_started:
            self.fail("fetch_done with no fetch started")
        obs = self.obs
        rec.done_cycle = cycle
        rec.salvo_err = bool(obs["salvo_err"])
        rec.cause = obs["salvo_err_cause"]
        rec.err_output = obs["salvo_err_output"]
        outcome = rec.outcome
        self.expect(f"salvo_err of the fetch of {rec.addr:#x} (causes {outcome.causes})", rec.salvo_err, outcome.err)
        self.expect(f"salvo_err_cause of the fetch of {rec.addr:#x}", rec.cause, int(outcome.cause))
        self.expect(f"salvo_err_output of the fetch of {rec.addr:#x}", rec.err_output, outcome.err_output)
        if not rec.salvo_err:
            self.shadow = list(outcome.entries)
        self.active_fetch = None
        rec.done.set()
        self.bench.woken = True

    def clock_edge(self, cycle: int, drive: dict, rec: Fetch | None) -> None:
        """The edge that ends this cycle: ordering, fetch bookkeeping and the crossfade."""
        params = self.params
        obs = self.obs
        result = self.ordering.clock(
            fetch=rec is not None,
            take=drive["take"],
            tick=drive["tick"],
            fetch_done=bool(obs["fetch_done"]),
            salvo_err=bool(obs["salvo_err"]),
        )
        if rec is not None:
            if not result.accepted:
                self.fail(f"the fetch of {rec.addr:#x} was not accepted: the test drove it while fetch_busy")
            assert self.active_fetch is None
            rec.accept_cycle = cycle
            data = self.read(rec.addr, params.salvo_bytes) if plan_bursts(rec.addr, params) is not None else b""
            rec.outcome = fetch_outcome(rec.addr, data, params, rec.responses)
            self.active_fetch = rec
            self.fetches.append(rec)
        if result.start:
            self.active_fetch.start_cycle = cycle
            self.shadow = None
        if result.commit and self.shadow is None:
            self.fail("the model commits a take with no shadow")
        if drive["tick"]:
            samples = drive["samples"]
            bypass = drive["bypass"][self.index]
            new_entries = list(self.shadow) if result.commit else None
            no_take = self._no_take
            self._no_take = copy.deepcopy(self.xfade) if result.commit else None
            outputs = self.bench.tick_model(self.xfade, samples, new_entries, bypass)
            if self._no_take is not None:
                self.bench.tick_model(self._no_take, samples, None, bypass)
            if no_take is not None:
                # The sample after a take, predicted as if the take had not been applied.
                without = self.bench.tick_model(no_take, samples, None, bypass)
                self.commits[-1]["without_next"] = [int(v) for v in without]
            self.out_events.append((cycle + OUTPUT_LATENCY, pack(outputs, params.sample_w)))
            if result.commit:
                changed = {o for o in range(params.n_outputs) if entry_to_code(new_entries[o]) != self.active[o]}
                self.active = [entry_to_code(e) for e in new_entries]
                self.commits.append(
                    {
                        "tick": self.bench.tick_count,
                        "cycle": cycle,
                        "entries": new_entries,
                        "changed": changed,
                        "late": result.late,
                    }
                )
            self.exp["xfade_active"] = self.xfade.xfade_active
        self.exp["fetch_busy"] = result.fetch_busy
        self.exp["take_done"] = result.take_done
        self.exp["take_late"] = result.take_late

    # -- checks ---------------------------------------------------------------

    def fail(self, message: str) -> None:
        self.bench.fail(f"instance {self.index}: {message}")

    def expect(self, name: str, actual, expected) -> None:
        if actual != expected:
            self.fail(f"{name} = {actual}, expected {expected}")

    def out(self, tick: int) -> list[int]:
        """out_pcm of every output for the sample of tick `tick` (ticks count from reset)."""
        return unpack(self.observed_out[tick], self.params.n_outputs, self.params.sample_w)


class Cascade:
    """Clock, reset and the shared inputs of both instances, one scoreboard per instance.

    The instances share clk, rst_n, in_pcm, sample_tick and take and have their own fetch,
    salvo_addr, xfade_bypass, AXI4 memory and outputs; each has its own crossfade model and
    ordering model."""

    def __init__(self, dut, memories=("ram", "ram")):
        self.dut = dut
        self.params = params_from_env()
        params = self.params
        actual = len(dut.out_pcm_0)
        assert actual == params.n_outputs * params.sample_w, f"out_pcm_0 is {actual} bits, the parameter set disagrees"
        self.seed = int(cocotb.RANDOM_SEED)
        self.rng = np.random.default_rng(self.seed)
        self.pyrng = random.Random(self.seed)
        self.insts = [Instance(self, index, memory) for index, memory in enumerate(memories)]
        self.cycle = 0
        self.tick_count = 0
        self.next_tick_cycle = RESET_CYCLES + 8
        self.extra_spacing = 8  # ticks are 64 to 64 + extra_spacing clocks apart
        self.reset_left = RESET_CYCLES
        self.checking = False
        self.cmd_take = False
        self.prev_take = False
        self.prev_tick = False
        self.bypass = [0] * N_INSTANCES  # xfade_bypass of each instance
        self.cmd_bypass: list[int] | None = None
        self.sample_source = self.random_samples
        self.sample_log: list[dict] = []
        self.waiters: list[tuple] = []
        self.woken = False
        self.errors: list[str] = []
        self.driven: dict = {}
        self._bypass_model = model_takes_bypass()

    # -- set-up ---------------------------------------------------------------

    async def start(self) -> None:
        dut = self.dut
        shared = ("clk", "rst_n", "in_pcm", "sample_tick", "take")
        own = [
            f"{name}_{index}" for index in range(N_INSTANCES) for name in ("fetch", "salvo_addr", "xfade_bypass")
        ]
        for name in shared + tuple(own):
            getattr(dut, name).value = Immediate(0)
            self.driven[id(getattr(dut, name))] = 0
        for inst in self.insts:
            inst.start_memory()
        # The memory models reset on an edge of rst_n: a pulse while the clock is still
        # stopped puts them in reset with the block, before any clock edge.
        await Timer(1, unit="ns")
        dut.rst_n.value = 1
        await Timer(1, unit="ns")
        dut.rst_n.value = 0
        await Timer(1, unit="ns")
        start_soon(Clock(dut.clk, CLOCK_PERIOD_NS, unit="ns").start(start_high=False))
        start_soon(self._run())
        await self.wait_until(lambda: self.reset_left == 0 and self.checking)
        await self.wait_cycles(2)

    # -- stimulus -------------------------------------------------------------

    def random_samples(self) -> list[int]:
        return random_samples(self.rng, self.params)

    def spread_samples(self) -> list[int]:
        """Constant inputs of both signs whose magnitudes are far from any ratio of small
        integers: a ramp restarted mid-way then never lands on the value that the running
        ramp would have given, so every changed output visibly moves on sample n+1."""
        scale = 1 << (self.params.sample_w - 3)
        return [int(m * scale) + 37 * i + 3 for i, m in enumerate(SPREAD_MULTIPLIERS[: self.params.n_inputs])]

    def hold_samples(self, samples) -> None:
        fixed = [int(s) for s in samples]
        self.sample_source = lambda: fixed

    def fetch(self, index: int, addr: int, responses=None) -> Fetch:
        inst = self.insts[index]
        assert inst.cmd_fetch is None, f"a fetch of instance {index} is already queued"
        rec = Fetch(addr=addr, responses=responses)
        inst.cmd_fetch = rec
        return rec

    def take(self) -> None:
        self.cmd_take = True

    def set_bypass(self, *bits: int) -> None:
        """xfade_bypass of each instance (one value per instance, in instance order) from the
        next clock on."""
        assert len(bits) == N_INSTANCES, f"{len(bits)} bypass values for {N_INSTANCES} instances"
        for value in bits:
            assert 0 <= value < (1 << self.params.n_outputs)
            assert value == 0 or self._bypass_model, "the crossfade model has no bypass input"
        self.cmd_bypass = [int(value) for value in bits]

    def tick_model(self, model: XfadeModel, samples, new_entries, bypass: int):
        if self._bypass_model:
            bits = [bypass >> o & 1 for o in range(self.params.n_outputs)]
            return model.tick(samples, new_entries, bypass=bits)
        assert bypass == 0, "the crossfade model has no bypass input"
        return model.tick(samples, new_entries)

    # -- waiting --------------------------------------------------------------

    async def wait_until(self, predicate) -> None:
        """Return after the first checked cycle at which predicate() holds (now, if it does);
        a command queued then is driven on the next clock."""
        if predicate():
            return
        event = Event()
        self.waiters.append((predicate, event))
        await event.wait()

    async def wait_cycles(self, count: int) -> None:
        target = self.cycle + count
        await self.wait_until(lambda: self.cycle >= target)

    async def wait_ticks(self, count: int) -> None:
        target = self.tick_count + count
        await self.wait_until(lambda: self.tick_count >= target)

    async def wait_sample(self, tick: int) -> None:
        """Return once both instances have shown the sample of tick `tick` on out_pcm."""
        await self.wait_until(lambda: all(len(inst.observed_out) > tick for inst in self.insts))

    async def wait_fetch(self, rec: Fetch) -> Fetch:
        await rec.done.wait()
        return rec

    # -- the cycle loop -------------------------------------------------------

    def fail(self, message: str) -> None:
        text = f"cycle {self.cycle}: {message}"
        self.errors.append(text)
        self.dut._log.error(text)
        raise CascadeCheckError(text)

    def write_port(self, handle, value: int) -> None:
        key = id(handle)
        if self.driven.get(key) != value:
            self.driven[key] = value
            handle.value = value

    def _drive(self) -> dict:
        params = self.params
        cycle = self.cycle
        dut = self.dut
        rst_n = 0 if self.reset_left > 0 else 1
        if self.reset_left > 0:
            self.reset_left -= 1
        tick = bool(rst_n and cycle >= self.next_tick_cycle)
        samples = None
        if tick:
            self.next_tick_cycle = cycle + MIN_TICK_SPACING + self.pyrng.randint(0, self.extra_spacing)
            samples = [int(s) for s in self.sample_source()]
            self.write_port(dut.in_pcm, pack(samples, params.sample_w))
        elif self.prev_tick or self.pyrng.random() < 0.125:
            # in_pcm is valid only in the tick cycle: other cycles carry garbage.
            self.write_port(dut.in_pcm, self.pyrng.getrandbits(params.n_inputs * params.sample_w))
        take = bool(self.cmd_take and rst_n and not self.prev_take)
        if take:
            self.cmd_take = False
        if self.cmd_bypass is not None:
            self.bypass, self.cmd_bypass = self.cmd_bypass, None
        # xfade_bypass is sampled at tick edges only: in the cycle after a tick and in random
        # others each instance's bits carry garbage of their own.
        garbage = not tick and (self.prev_tick or self.pyrng.random() < 0.125)
        for inst, bits in zip(self.insts, self.bypass):
            self.write_port(inst.bypass_port, self.pyrng.getrandbits(params.n_outputs) if garbage else bits)
        self.write_port(dut.rst_n, rst_n)
        self.write_port(dut.sample_tick, int(tick))
        self.write_port(dut.take, int(take))
        fetches = [inst.drive(cycle, rst_n) for inst in self.insts]
        self.prev_take = take
        self.prev_tick = tick
        drive = {"rst_n": rst_n, "tick": tick, "samples": samples, "take": take, "bypass": tuple(self.bypass)}
        return drive, fetches

    async def _run(self) -> None:
        clk_edge = RisingEdge(self.dut.clk)
        read_only = ReadOnly()
        while True:
            await clk_edge
            self.cycle += 1
            drive, fetches = self._drive()
            await read_only
            for inst in self.insts:
                inst.sample()
            if self.checking:
                for inst in self.insts:
                    inst.check(self.cycle)
                # One sample tick drives both: their out_tick pulses coincide.
                if self.insts[0].obs["out_tick"] != self.insts[1].obs["out_tick"]:
                    self.fail("the two out_tick outputs differ")
            if not drive["rst_n"]:
                self.checking = True
            elif self.checking:
                for inst, rec in zip(self.insts, fetches):
                    inst.clock_edge(self.cycle, drive, rec)
                if drive["tick"]:
                    self.sample_log.append({"cycle": self.cycle, "samples": drive["samples"]})
                    self.tick_count += 1
            ready = [entry for entry in self.waiters if entry[0]()]
            for entry in ready:
                self.waiters.remove(entry)
                entry[1].set()

    def finish(self) -> None:
        if self.errors:
            raise CascadeCheckError(f"{len(self.errors)} check(s) failed; first: {self.errors[0]}")
        for inst in self.insts:
            if inst.slave is not None:
                inst.slave.check()
        self.dut._log.info(
            "checked %d cycles, %d ticks; takes applied per instance %s",
            self.cycle,
            self.tick_count,
            [len(inst.commits) for inst in self.insts],
        )


# -- the integrator ------------------------------------------------------------------------


class Integrator:
    """Fetches, takes and their checks the way the integration guide tells firmware to
    (More than 32 outputs): fetch both salvos, take only when every shadow_valid is high and
    no fetch_busy is, and never take after a rejected fetch."""

    def __init__(self, bench: Cascade):
        self.bench = bench
        self.params = bench.params
        self._block = 0

    def next_addr(self) -> int:
        addr = SALVO_BASE + SALVO_STRIDE * self._block
        self._block += 1
        return addr

    def codes(self) -> list[int]:
        """Every select, plain then inverted: distinct, audible source codes."""
        return [make_entry(select=s, invert=bool(i)) for i in (0, 1) for s in range(self.params.n_inputs)]

    def rotation(self, offset: int) -> list[int]:
        codes = self.codes()
        return [codes[(o + offset) % len(codes)] for o in range(self.params.n_outputs)]

    def random_salvo(self, mute_prob: float = 0.15) -> list[int]:
        rng = self.bench.rng
        params = self.params
        return [
            make_entry(
                select=int(rng.integers(0, params.n_inputs)),
                mute=bool(rng.random() < mute_prob),
                invert=bool(rng.random() < 0.3),
            )
            for _ in range(params.n_outputs)
        ]

    def place(self, index: int, entries=None, data: bytes | None = None) -> int:
        """Write a salvo (entries, or raw bytes) to a fresh address of one instance's memory."""
        addr = self.next_addr()
        image = salvo_bytes(entries, self.params) if data is None else bytes(data)
        self.bench.insts[index].write(addr, image)
        return addr

    async def fetch(self, index: int, addr: int, responses=None) -> Fetch:
        """Fetch on one instance, once its fetch_busy is low; returns at once."""
        bench = self.bench
        inst = bench.insts[index]
        await bench.wait_until(lambda: not inst.exp["fetch_busy"] and inst.cmd_fetch is None)
        return bench.fetch(index, addr, responses)

    async def fetch_all(self, salvos, together: bool = True) -> list[Fetch]:
        """Fetch a salvo into each instance, on the same clock or one after another, and wait
        for both fetch_done pulses."""
        recs = []
        for index, entries in enumerate(salvos):
            rec = await self.fetch(index, self.place(index, entries))
            recs.append(rec)
            if not together:
                await self.bench.wait_fetch(rec)
        for rec in recs:
            await self.bench.wait_fetch(rec)
        return recs

    def may_take(self) -> bool:
        """The guide's rule: every shadow_valid high and no fetch_busy, on the last clock."""
        insts = self.bench.insts
        return all(inst.obs["shadow_valid"] and not inst.obs["fetch_busy"] for inst in insts) and all(
            inst.cmd_fetch is None for inst in insts
        )

    async def take_when_allowed(self) -> int:
        """Take as soon as the rule allows and wait for the take on both; both must apply it
        on the same tick edge, with take_done on the same clock. Returns the tick index."""
        bench = self.bench
        await bench.wait_until(self.may_take)
        counts = [len(inst.commits) for inst in bench.insts]
        bench.take()
        await bench.wait_until(lambda: all(len(i.commits) > c for i, c in zip(bench.insts, counts)))
        first, second = (inst.commits[-1] for inst in bench.insts)
        assert first["cycle"] == second["cycle"], (
            f"the take applied on tick {first['tick']} of instance 0 and tick {second['tick']} of instance 1"
        )
        assert not first["late"] and not second["late"], "a take given under the rule was applied late"
        await bench.wait_cycles(1)
        done = [inst.take_done_cycles[-1] for inst in bench.insts]
        assert done[0] == done[1] == first["cycle"] + 1, f"take_done on clocks {done}, the tick edge {first['cycle']}"
        return first["tick"]

    async def check_same_sample(self, tick: int) -> None:
        """Every changed output of both instances leaves the old mix on sample n+1 of the take
        applied at tick n, and no output that the take left alone moves with it."""
        bench = self.bench
        await bench.wait_sample(tick + 1)
        for inst in bench.insts:
            commit = next(c for c in inst.commits if c["tick"] == tick)
            without = commit["without_next"]
            actual = inst.out(tick + 1)
            moved = {o for o in range(self.params.n_outputs) if actual[o] != without[o]}
            assert moved == commit["changed"], (
                f"instance {inst.index}: outputs leaving the old mix on sample {tick + 1}: {sorted(moved)}; "
                f"outputs the take changed: {sorted(commit['changed'])}"
            )
        bench.dut._log.info(
            "take at tick %d: outputs changed per instance %s, all on sample %d",
            tick,
            [len(next(c for c in i.commits if c["tick"] == tick)["changed"]) for i in bench.insts],
            tick + 1,
        )

    async def apply_all(self, salvos, together: bool = True) -> int:
        await self.fetch_all(salvos, together)
        tick = await self.take_when_allowed()
        await self.check_same_sample(tick)
        return tick


async def start_cascade(dut, memories=("ram", "ram")) -> tuple[Cascade, Integrator]:
    bench = Cascade(dut, memories)
    await bench.start()
    return bench, Integrator(bench)


async def finish(bench: Cascade) -> None:
    """Let every ramp end and the last samples reach out_pcm, then fail on any error."""
    await bench.wait_until(lambda: all(not i.exp["xfade_active"] and i.active_fetch is None for i in bench.insts))
    await bench.wait_ticks(2)
    await bench.wait_cycles(OUTPUT_LATENCY + 1)
    bench.finish()


def steady_values(bench: Cascade, inst: Instance, samples) -> list[int]:
    """The specification's value of each output's active entry: what a finished ramp shows."""
    params = bench.params
    values = []
    for code in inst.active:
        if code & 0x08:
            values.append(0)
            continue
        sample = int(samples[code & 0x07])
        if code & 0x10:
            sample = params.sample_max if sample == params.sample_min else -sample
        values.append(sample)
    return values


# -- tests ----------------------------------------------------------------------------------


@cocotb.test(timeout_time=TEST_TIMEOUT_MS, timeout_unit="ms")
async def cascade_take_together(dut):
    """Both salvos fetched on one clock, then one after another, then overlapping; each taken
    once both shadows are valid and no fetch is busy: both instances apply it on one tick edge,
    take_done pulses on one clock and every changed output of both starts on sample n+1. The
    overlapping fetches are taken with random bypass bits of each instance's own."""
    bench, firm = await start_cascade(dut)
    params = bench.params
    length = params.xfade_len
    bench.hold_samples(bench.spread_samples())
    await bench.wait_ticks(2)

    # Fade in from silence: the instances carry different salvos.
    first_take_tick = await firm.apply_all([firm.rotation(0), firm.rotation(3)])
    await bench.wait_ticks(length // 2)

    # Mid-ramp: instance 0 changes its even outputs only, instance 1 every output; fetched
    # one after another.
    half = [firm.rotation(1)[o] if o % 2 == 0 else firm.rotation(0)[o] for o in range(params.n_outputs)]
    second_take_tick = await firm.apply_all([half, firm.rotation(5)], together=False)
    assert second_take_tick < first_take_tick + length, "the second take was meant to land inside the first ramp"
    await bench.wait_ticks(length + 1)
    # Once the ramps have ended every output shows its active entry alone.
    tick = bench.tick_count - 1
    await bench.wait_sample(tick)
    for inst in bench.insts:
        assert inst.out(tick) == steady_values(bench, inst, bench.sample_log[tick]["samples"])

    # Random salvos on random full-scale inputs, the second fetch a few clocks after the
    # first, taken 1 to L/4 + 1 ticks apart, each instance with random bypass bits of its own.
    bench.sample_source = bench.random_samples
    for _ in range(5):
        bench.set_bypass(*(int(bench.rng.integers(0, 1 << params.n_outputs)) for _ in bench.insts))
        salvos = [firm.random_salvo(), firm.random_salvo()]
        first = await firm.fetch(0, firm.place(0, salvos[0]))
        await bench.wait_cycles(int(bench.rng.integers(0, 6)))
        second = await firm.fetch(1, firm.place(1, salvos[1]))
        await bench.wait_fetch(first)
        await bench.wait_fetch(second)
        await firm.take_when_allowed()
        await bench.wait_ticks(int(bench.rng.integers(1, length // 4 + 2)))
    bench.set_bypass(0, 0)

    # A take that changes nothing on instance 1 and some outputs on instance 0.
    bench.hold_samples(bench.spread_samples())
    await bench.wait_ticks(length + 1)
    same = [inst.commits[-1]["entries"] for inst in bench.insts]
    changed = list(same[0])
    changed[0] = next(code for code in firm.codes() if code != entry_to_code(changed[0]))
    await firm.apply_all([changed, same[1]])
    assert not bench.insts[1].commits[-1]["changed"]
    await finish(bench)


@cocotb.test(timeout_time=TEST_TIMEOUT_MS, timeout_unit="ms")
async def cascade_bypass(dut):
    """Each instance's own xfade_bypass, a different pattern on each (every third output on
    instance 0, every fourth from output 1 on instance 1, so that some outputs cut on both,
    some on one and some on neither): the outputs with their bit set cut on sample n+1 in
    their instance, the same sample on which the ramped outputs of both take their first step."""
    assert model_takes_bypass(), "the crossfade model has no bypass input yet"
    bench, firm = await start_cascade(dut)
    params = bench.params
    length = params.xfade_len
    bench.hold_samples(bench.spread_samples())
    await bench.wait_ticks(2)
    await firm.apply_all([firm.rotation(0), firm.rotation(2)])
    await bench.wait_ticks(length + 1)
    bypass = (
        sum(1 << o for o in range(params.n_outputs) if o % 3 == 0),
        sum(1 << o for o in range(params.n_outputs) if o % 4 == 1),
    )
    bench.set_bypass(*bypass)
    take_tick = await firm.apply_all([firm.rotation(1), firm.rotation(4)])
    await bench.wait_sample(take_tick + 2)
    check_cuts(bench, take_tick, bypass)
    # Mute and unmute under bypass, on random inputs.
    bench.sample_source = bench.random_samples
    await bench.wait_ticks(length + 1)
    mute = [make_entry(select=o % params.n_inputs, mute=True) for o in range(params.n_outputs)]
    await firm.apply_all([mute, firm.rotation(6)])
    await bench.wait_ticks(length // 4)
    await firm.apply_all([firm.rotation(3), mute])
    bench.set_bypass(0, 0)
    await finish(bench)


def check_cuts(bench: Cascade, tick: int, bypass) -> None:
    """On sample n+1 of the take applied at tick n (which changed every output), each
    instance's outputs with their bit set in that instance's xfade_bypass show the new source
    alone (the specification's value of the entry) and every other output has not reached it
    yet (its first ramp step). out_pcm is also checked against each instance's model in every
    cycle."""
    for inst, bits in zip(bench.insts, bypass):
        commit = next(c for c in inst.commits if c["tick"] == tick)
        assert commit["changed"] == set(range(bench.params.n_outputs)), (
            f"instance {inst.index}: the take at tick {tick} was meant to change every output"
        )
        after = inst.out(tick + 1)
        final = steady_values(bench, inst, bench.sample_log[tick + 1]["samples"])
        for o in range(bench.params.n_outputs):
            if bits >> o & 1:
                assert after[o] == final[o], f"instance {inst.index}, bypassed output {o}: no cut on sample n+1"
            else:
                assert after[o] != final[o], f"instance {inst.index}, output {o}: a cut where a ramp was due"


async def take_with_bypass(bench: Cascade, firm: Integrator, salvos, bypass) -> list[int]:
    """Set each instance's bypass bits, fetch and take `salvos` (which change every output)
    under the guide's rule. On the clock after the tick edge each instance's model must cut
    exactly the outputs whose bit is set in that instance, so that the bits reached the right
    model; then sample n+1 is checked. Returns xfade_active of each instance on that clock."""
    params = bench.params
    bench.set_bypass(*bypass)
    await firm.fetch_all(salvos)
    tick = await firm.take_when_allowed()
    assert bench.tick_count == tick + 1, "take_when_allowed returned after the next tick"
    active = [inst.obs["xfade_active"] for inst in bench.insts]
    for inst, bits in zip(bench.insts, bypass):
        model_cuts = {o for o in range(params.n_outputs) if inst.xfade.ramp_step(o) == params.xfade_len}
        expected = {o for o in range(params.n_outputs) if bits >> o & 1}
        assert model_cuts == expected, f"instance {inst.index}: the model cut {sorted(model_cuts)}, bits {bits:#x}"
    await firm.check_same_sample(tick)
    check_cuts(bench, tick, bypass)
    return active


@cocotb.test(timeout_time=TEST_TIMEOUT_MS, timeout_unit="ms")
async def cascade_bypass_per_instance(dut):
    """The two instances bypass different outputs of one take. A take that changes every
    output of both: instance 0 bypasses the lower half of its outputs and instance 1 the upper
    half, so every output position cuts on one instance and ramps on the other, all on sample
    n+1. A take with every output of instance 0 bypassed and none of instance 1: instance 0
    cuts without raising xfade_active while instance 1 ramps. Instance 1's bits set in the
    middle of those ramps do not stop them; its next change, taken together with a ramp of
    every output of instance 0, cuts and lowers its xfade_active while instance 0's rises."""
    assert model_takes_bypass(), "the crossfade model has no bypass input yet"
    bench, firm = await start_cascade(dut)
    params = bench.params
    length = params.xfade_len
    assert length > 1 and params.n_outputs >= 2, "needs ramps (XFADE_LEN > 1) and two outputs per instance"
    every = (1 << params.n_outputs) - 1
    lower = (1 << (params.n_outputs // 2)) - 1
    upper = every ^ lower
    bench.hold_samples(bench.spread_samples())
    await bench.wait_ticks(2)
    await firm.apply_all([firm.rotation(0), firm.rotation(2)])
    await bench.wait_ticks(length + 1)

    # Complementary halves.
    await take_with_bypass(bench, firm, [firm.rotation(1), firm.rotation(3)], (lower, upper))
    await bench.wait_ticks(length + 1)
    assert not any(inst.obs["xfade_active"] for inst in bench.insts), "a ramp still runs before the next take"

    # Every output of instance 0 bypassed, none of instance 1.
    active = await take_with_bypass(bench, firm, [firm.rotation(2), firm.rotation(4)], (every, 0))
    assert active == [0, 1], f"xfade_active per instance {active} after instance 0 cut and instance 1 ramped"

    # Instance 1's bits set mid-ramp: its ramps go on.
    await bench.wait_ticks(length // 4)
    bench.set_bypass(0, every)
    await bench.wait_ticks(2)
    assert bench.insts[1].obs["xfade_active"], "setting the bypass bits stopped instance 1's ramps"
    assert all(bench.insts[1].xfade.ramp_step(o) < length for o in range(params.n_outputs))
    # Its next change cuts, taken together with a ramp of every output of instance 0.
    active = await take_with_bypass(bench, firm, [firm.rotation(5), firm.rotation(7)], (0, every))
    assert active == [1, 0], f"xfade_active per instance {active} after instance 0 ramped and instance 1 cut"
    bench.set_bypass(0, 0)
    await finish(bench)


@cocotb.test(timeout_time=TEST_TIMEOUT_MS, timeout_unit="ms")
async def cascade_rejected_fetch(dut):
    """Instance 1 rejects its salvo, once for a bad byte and once for SLVERR: the integrator
    does not take, and both active tables stay untouched (both instances keep following the
    old salvos, instance 0 with the new salvo valid in its shadow). The rejected salvo is then
    fetched again and taken: both switch on one sample."""
    bench, firm = await start_cascade(dut, ("ram", "fault"))
    params = bench.params
    length = params.xfade_len
    bench.hold_samples(bench.spread_samples())
    await bench.wait_ticks(2)
    old = [firm.rotation(0), firm.rotation(4)]
    await firm.apply_all(old)
    await bench.wait_ticks(length // 2)
    new = [firm.rotation(1), firm.rotation(6)]
    bad_output = min(5, params.n_outputs - 1)
    bad = bytearray(salvo_bytes(new[1], params))
    bad[bad_output] |= 0x40

    # A bad byte: ERR_RESERVED_BIT at its output.
    recs = [await firm.fetch(0, firm.place(0, new[0])), await firm.fetch(1, firm.place(1, data=bytes(bad)))]
    for rec in recs:
        await bench.wait_fetch(rec)
    assert not recs[0].salvo_err
    assert recs[1].salvo_err and recs[1].cause == ErrCause.ERR_RESERVED_BIT and recs[1].err_output == bad_output
    await check_untouched(bench, old, ticks=length + 2)

    # SLVERR on the second beat of a good salvo: ERR_SLVERR at the beat's first output.
    slave = bench.insts[1].slave
    beats = params.beats
    fault_beat = min(1, beats - 1)
    slave.set_fault(slave.next_burst, BurstFault(resp={fault_beat: RESP_SLVERR}))
    responses = [[(RESP_SLVERR if b == fault_beat else RESP_OKAY, b == beats - 1) for b in range(beats)]]
    rec = await firm.fetch(1, firm.place(1, new[1]), responses)
    await bench.wait_fetch(rec)
    assert rec.salvo_err and rec.cause == ErrCause.ERR_SLVERR
    assert rec.err_output == fault_beat * params.bytes_per_beat
    await check_untouched(bench, old, ticks=4)

    # Fetched again without a fault: instance 0 still holds its new salvo, so the take
    # switches both.
    rec = await firm.fetch(1, firm.place(1, new[1]))
    await bench.wait_fetch(rec)
    assert not rec.salvo_err
    take_tick = await firm.take_when_allowed()
    await firm.check_same_sample(take_tick)
    assert [inst.commits[-1]["entries"] for inst in bench.insts] == new
    await finish(bench)


async def check_untouched(bench: Cascade, old, ticks: int) -> None:
    """No take while a shadow is invalid: for `ticks` ticks every active table still holds the
    old salvo, no take_done pulses, and the outputs follow the old salvos (bit-exact against
    the models, which received no take; at the end of the ramp the old entries alone)."""
    start = bench.tick_count
    commits = [len(inst.commits) for inst in bench.insts]
    done = [len(inst.take_done_cycles) for inst in bench.insts]
    await bench.wait_ticks(ticks)
    await bench.wait_sample(bench.tick_count - 1)
    for inst, entries, count, pulses in zip(bench.insts, old, commits, done):
        assert len(inst.commits) == count and len(inst.take_done_cycles) == pulses, (
            f"instance {inst.index} applied a take after a rejected fetch"
        )
        assert inst.active == [entry_to_code(e) for e in entries]
        assert inst.xfade.active_entries == [int(e) for e in entries]
    last = bench.tick_count - 1
    if last - start >= bench.params.xfade_len:
        samples = bench.sample_log[last]["samples"]
        for inst in bench.insts:
            assert inst.out(last) == steady_values(bench, inst, samples), f"instance {inst.index} left its salvo"


@cocotb.test(timeout_time=TEST_TIMEOUT_MS, timeout_unit="ms")
async def cascade_wrong_take_splits(dut):
    """A demonstration of why the guide's rule exists, as a wrong integrator would see it.
    A take after instance 1 rejected its salvo: instance 0 applies its new salvo, instance 1
    ignores the take (no shadow), so the router switches half a salvo. A take given while
    instance 1 is still fetching: instance 0 applies it on the next tick, instance 1 holds it
    and applies it on a later tick with take_late, so the salvo does not switch on one sample."""
    bench, firm = await start_cascade(dut, ("ram", "fault"))
    params = bench.params
    length = params.xfade_len
    bench.hold_samples(bench.spread_samples())
    await bench.wait_ticks(2)
    old = [firm.rotation(0), firm.rotation(4)]
    await firm.apply_all(old)
    await bench.wait_ticks(length + 1)

    # Half a salvo: instance 1 rejects its salvo for a reserved bit in byte 0.
    new = [firm.rotation(1), firm.rotation(6)]
    bad = bytearray(salvo_bytes(new[1], params))
    bad[0] |= 0x20
    recs = [await firm.fetch(0, firm.place(0, new[0])), await firm.fetch(1, firm.place(1, data=bytes(bad)))]
    for rec in recs:
        await bench.wait_fetch(rec)
    assert not recs[0].salvo_err and recs[1].salvo_err
    assert not firm.may_take()
    counts = [len(inst.commits) for inst in bench.insts]
    bench.take()
    await bench.wait_until(lambda: len(bench.insts[0].commits) > counts[0])
    take_tick = bench.insts[0].commits[-1]["tick"]
    await bench.wait_ticks(length + 1)
    await bench.wait_sample(bench.tick_count - 1)
    assert len(bench.insts[1].commits) == counts[1], "instance 1 applied a take without a valid shadow"
    assert len(bench.insts[0].take_done_cycles) > len(bench.insts[1].take_done_cycles)
    last = bench.tick_count - 1
    samples = bench.sample_log[last]["samples"]
    for inst, entries in zip(bench.insts, (new[0], old[1])):
        assert inst.active == [entry_to_code(e) for e in entries]
        assert inst.out(last) == steady_values(bench, inst, samples)
    dut._log.info("take after a rejected fetch: instance 0 switched at tick %d, instance 1 stayed", take_tick)

    # A take while instance 1 is fetching: its memory answers late, so the fetch spans a tick.
    bench.insts[1].slave.set_timing(r_latency=3 * MIN_TICK_SPACING)
    rec0 = await firm.fetch(0, firm.place(0, firm.rotation(2)))
    await bench.wait_fetch(rec0)
    rec1 = await firm.fetch(1, firm.place(1, firm.rotation(7)))
    await bench.wait_until(lambda: bench.insts[1].obs["fetch_busy"])
    assert not firm.may_take()
    counts = [len(inst.commits) for inst in bench.insts]
    bench.take()
    await bench.wait_until(lambda: all(len(i.commits) > c for i, c in zip(bench.insts, counts)))
    first, second = (inst.commits[-1] for inst in bench.insts)
    assert rec1.done_cycle is not None and not rec1.salvo_err
    assert not first["late"] and second["late"], "instance 1 should have held the take for its fetch"
    assert second["tick"] > first["tick"], "the take given during a fetch switched both on one tick"
    await bench.wait_cycles(1)
    assert bench.insts[1].take_late_cycles[-1] == second["cycle"] + 1
    assert bench.insts[0].take_done_cycles[-1] == first["cycle"] + 1
    dut._log.info(
        "take during instance 1's fetch: instance 0 applied it at tick %d, instance 1 at tick %d with take_late",
        first["tick"],
        second["tick"],
    )
    bench.insts[1].slave.set_timing(r_latency=0)
    await finish(bench)
