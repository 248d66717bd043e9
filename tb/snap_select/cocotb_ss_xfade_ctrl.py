"""cocotb tests of ss_xfade_ctrl through its flat-port wrapper tb_ss_xfade_ctrl.

The test stands in for take control and the tables on ss_commit_if and compares
ss_mix_if and xfade_active with XfadeModel after every tick edge, bit-exact, on
every output. A commit is driven only together with sample_tick, as take control
drives it.
"""

import json
import os
import random
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.handle import Immediate
from cocotb.simtime import get_sim_time
from cocotb.triggers import FallingEdge, First, ReadOnly, RisingEdge, Timer
from ss_model import ENTRY_MUTED, SILENCE, Params, XfadeModel, code_value, entry_to_code

CLOCK_PERIOD_NS = 10
ENTRY_W = 5
N_SLOTS = 3
N_OTHER_SLOTS = 2
MUTE_BIT = 0x08
# The integration contract spaces ticks by at least this many clocks.
MIN_TICK_SPACING = 64
MAX_TICK_SPACING = 72
# Every source code that is not silence: select 0..7, with and without invert.
AUDIBLE_CODES = [invert | select for invert in (0, 0x10) for select in range(8)]
TEST_TIMEOUT_MS = 200
EXAMPLES_FILE = Path(__file__).resolve().parents[2] / "tests" / "cases" / "xfade_examples.json"


def hdl_parameters():
    """Parameters the runner built the wrapper with."""
    return json.loads(os.environ["SS_HDL_PARAMS"])


class XfadeBench:
    """Clock, reset, the commit-bus driver, the tables stand-in and the checks."""

    def __init__(self, dut, seed=1):
        self.dut = dut
        hdl = hdl_parameters()
        self.params = Params(n_outputs=hdl["N_OUTPUTS"], xfade_len=hdl["XFADE_LEN"])
        self.n_outputs = self.params.n_outputs
        self.length = self.params.xfade_len
        self.weight_w = self.params.weight_w
        self.rng = random.Random(seed)
        self.model = XfadeModel(self.params)
        self.active = [ENTRY_MUTED] * self.n_outputs
        self.samples = [0] * self.params.n_inputs
        self.tick_count = 0
        # Simulation times of the edges at which the mix bus may change: tick and reset edges.
        self.change_edges = set()
        self.errors = []
        self.last_view = None
        self.monitor = None
        self.monitor_events = 0
        self.check_widths()

    def check_widths(self):
        dut = self.dut
        assert len(dut.code_target) == self.n_outputs * ENTRY_W, "code_target width"
        assert len(dut.code_other) == self.n_outputs * N_OTHER_SLOTS * ENTRY_W, "code_other width"
        assert len(dut.weight_other) == self.n_outputs * N_OTHER_SLOTS * self.weight_w, "weight_other width"
        assert len(dut.shadow_entry) == self.n_outputs * ENTRY_W, "shadow_entry width"

    # -- packing -------------------------------------------------------------

    def pack_entries(self, entries):
        word = 0
        for output, entry in enumerate(entries):
            word |= (entry & 0x1F) << (output * ENTRY_W)
        return word

    def read_view(self):
        """Per output (code_target, (code_lo, code_hi), (weight_lo, weight_hi)) as the DUT shows it."""
        targets = self.dut.code_target.value.to_unsigned()
        others = self.dut.code_other.value.to_unsigned()
        weights = self.dut.weight_other.value.to_unsigned()
        weight_mask = (1 << self.weight_w) - 1
        view = []
        for output in range(self.n_outputs):
            base = output * N_OTHER_SLOTS
            view.append(
                (
                    (targets >> (output * ENTRY_W)) & 0x1F,
                    tuple((others >> ((base + m) * ENTRY_W)) & 0x1F for m in range(N_OTHER_SLOTS)),
                    tuple((weights >> ((base + m) * self.weight_w)) & weight_mask for m in range(N_OTHER_SLOTS)),
                )
            )
        return view

    # -- clock, reset, monitor -----------------------------------------------

    async def start(self):
        """Clock and the first reset; nothing is checked before that reset."""
        dut = self.dut
        # clk, rst_n and every input are 0 from time 0, written at once: a scheduled write
        # would reach the model only after its first evaluation, where a rising edge of the
        # random clk could sample a random rst_n.
        for name in ("clk", "rst_n", "sample_tick", "commit", "shadow_valid", "shadow_entry", "active_entry"):
            getattr(dut, name).value = Immediate(0)
        dut.shadow_entry.value = self.pack_entries(self.random_entries())
        dut.active_entry.value = self.pack_entries(self.active)
        Clock(dut.clk, CLOCK_PERIOD_NS, unit="ns").start()
        await self.reset()
        self.monitor = cocotb.start_soon(self.watch_mix_bus())

    async def before_edge(self, count):
        """Wait until just before the count-th rising edge from now (count >= 1).

        One timer instead of one wake-up per clock; the caller drives inputs here and
        they are sampled at that edge.
        """
        await FallingEdge(self.dut.clk)
        if count > 1:
            await Timer((count - 1) * CLOCK_PERIOD_NS, unit="ns")

    async def reset(self, cycles=3, commit_at_reset=False):
        """Synchronous reset for `cycles` edges; the tables stand-in resets with the unit.

        With commit_at_reset the first reset edge also samples a tick with a commit of
        a fresh salvo (a take being applied as reset arrives), which must leave no trace.
        """
        dut = self.dut
        # Keep the tick spacing of the integration contract for that tick too.
        await self.before_edge(MIN_TICK_SPACING if commit_at_reset else 1)
        dut.rst_n.value = 0
        if commit_at_reset:
            dut.shadow_entry.value = self.pack_entries([self.rng.choice(AUDIBLE_CODES) for _ in self.active])
            dut.shadow_valid.value = 1
        dut.sample_tick.value = int(commit_at_reset)
        dut.commit.value = int(commit_at_reset)
        for cycle in range(cycles):
            await RisingEdge(dut.clk)
            self.change_edges.add(get_sim_time("step"))
            dut.sample_tick.value = 0
            dut.commit.value = 0
            self.active = [ENTRY_MUTED] * self.n_outputs
            dut.active_entry.value = self.pack_entries(self.active)
            dut.shadow_valid.value = 0
            if cycle == cycles - 1:
                dut.rst_n.value = 1
            await ReadOnly()
            self.check_reset_state("during reset")
        self.model = XfadeModel(self.params)
        self.last_view = self.read_view()

    def check_reset_state(self, when):
        """Spec, reset state: slot 0 silence with weight L and target, slots 1 and 2 silence at 0."""
        expected = (SILENCE, (SILENCE, SILENCE), (0, 0))
        for output, got in enumerate(self.read_view()):
            assert got == expected, f"{when}: output {output} shows {got}, reset state is {expected}"
        assert int(self.dut.xfade_active.value) == 0, f"{when}: xfade_active is high"

    async def watch_mix_bus(self):
        """Codes, weights and xfade_active may change only at tick edges (and at reset)."""
        dut = self.dut
        signals = (dut.code_target, dut.code_other, dut.weight_other, dut.xfade_active)
        while True:
            await First(*(signal.value_change for signal in signals))
            when = get_sim_time("step")
            await ReadOnly()
            self.monitor_events += 1
            if when not in self.change_edges:
                self.errors.append(f"mix bus or xfade_active changed at {get_sim_time('ns')} ns, not at a tick edge")

    def finish(self, expect_changes=True):
        assert not self.errors, "; ".join(self.errors[:5])
        # The change monitor must have seen the ramps, or it was not watching.
        assert self.monitor_events > 0 or not expect_changes, "the mix-bus monitor saw no change"

    # -- stimulus --------------------------------------------------------------

    def random_entries(self):
        return [self.rng.randrange(32) for _ in range(self.n_outputs)]

    def muted_variant(self):
        """A muted entry with random select and invert bits: always the silence source."""
        return MUTE_BIT | self.rng.randrange(8) | self.rng.choice((0, 0x10))

    def distinct_codes(self, count):
        """Per output, `count` different audible codes."""
        return [self.rng.sample(AUDIBLE_CODES, count) for _ in range(self.n_outputs)]

    def distinct_columns(self, count):
        """`count` lists of codes, one code per output, different from each other on every output."""
        codes = self.distinct_codes(count)
        return [[codes[output][k] for output in range(self.n_outputs)] for k in range(count)]

    async def tick(self, entries=None, shadow_noise=True):
        """One sample tick, with a take applying `entries` when given; checks the result."""
        dut = self.dut
        gap = self.rng.randint(MIN_TICK_SPACING, MAX_TICK_SPACING)
        split = self.rng.randint(1, gap - 2)
        await self.before_edge(split)
        if entries is not None:
            # The shadow holds the salvo to apply from before the take.
            dut.shadow_entry.value = self.pack_entries(entries)
            dut.shadow_valid.value = 1
        elif shadow_noise:
            # A fetch may rewrite the shadow at any time; without a commit it must not matter.
            dut.shadow_entry.value = self.pack_entries(self.random_entries())
            dut.shadow_valid.value = self.rng.randrange(2)
        await Timer((gap - split) * CLOCK_PERIOD_NS, unit="ns")
        dut.sample_tick.value = 1
        dut.commit.value = int(entries is not None)
        await RisingEdge(dut.clk)
        self.change_edges.add(get_sim_time("step"))
        dut.sample_tick.value = 0
        dut.commit.value = 0
        if entries is not None:
            # The tables copy the shadow into the active table at the commit edge.
            self.active = list(entries)
            dut.active_entry.value = self.pack_entries(self.active)
        self.model.tick(self.samples, entries)
        self.tick_count += 1
        await ReadOnly()
        self.check_view()

    def take_entries(self, changes):
        """The active table with `changes` (output -> entry) applied."""
        entries = list(self.active)
        for output, entry in changes.items():
            entries[output] = entry
        return entries

    async def take(self, changes):
        await self.tick(self.take_entries(changes))

    async def ticks(self, count):
        for _ in range(count):
            await self.tick()

    # -- checks ----------------------------------------------------------------

    def check_view(self):
        """ss_mix_if and xfade_active against the model, and the spec's invariants on their own."""
        view = self.read_view()
        for output, got in enumerate(view):
            code_target, _, weights_other = got
            expected = self.model.mix_view(output)
            assert got == expected, (
                f"tick {self.tick_count}, output {output}: DUT {got}, model {expected} "
                f"(model slots {self.model.slots(output)}, target slot {self.model.target(output)}, "
                f"step {self.model.ramp_step(output)})"
            )
            # Independent of the model: the target follows the active table, weights are legal.
            active_code = entry_to_code(self.active[output])
            assert code_target == active_code, (
                f"tick {self.tick_count}, output {output}: target code {code_target:#07b}, "
                f"active entry {self.active[output]:#07b}"
            )
            if self.length == 1:
                # Hard cut: slot 0 alone, slots 1 and 2 keep silence at weight 0.
                assert got == (active_code, (SILENCE, SILENCE), (0, 0)), f"output {output}: hard cut shows {got}"
            else:
                assert all(w < self.length for w in weights_other), f"output {output}: {weights_other} reaches L"
                assert sum(weights_other) <= self.length, f"output {output}: weights {weights_other} exceed L"
        got_active = int(self.dut.xfade_active.value)
        assert got_active == int(self.model.xfade_active), (
            f"tick {self.tick_count}: xfade_active {got_active}, model {int(self.model.xfade_active)}"
        )
        if self.length == 1:
            assert got_active == 0, "xfade_active rose with XFADE_LEN = 1"
        self.last_view = view

    def code_weights(self, output, view=None):
        """Total weight per source code of an output, the target's weight as the remainder."""
        code_target, codes_other, weights_other = (view or self.last_view)[output]
        totals = {code_target: self.length - sum(weights_other)}
        for code, weight in zip(codes_other, weights_other):
            totals[code] = totals.get(code, 0) + weight
        return totals

    def expected_view(self, codes, weights, target):
        """The spec's ss_mix_if view of three slots.

        With L = 1 (hard cut) the view is the target's code alone, the two other slots
        silence at weight 0, whichever slot the caller names as the target.
        """
        if self.length == 1:
            return (codes[target], (SILENCE, SILENCE), (0, 0))
        return slot_view(codes, weights, target)

    def expect_all(self, when, codes_per_slot, weights, target):
        """Every output shows the slots codes_per_slot[k][output] with the given weights and target."""
        for output in range(self.n_outputs):
            codes = [column[output] for column in codes_per_slot]
            expected = self.expected_view(codes, weights, target)
            got = self.last_view[output]
            assert got == expected, f"{when}, output {output}: DUT {got}, spec {expected}"

    def expect_code_over_silence(self, when, codes, code_weight, target):
        """Silence in slots 0 and 2, `codes` in slot 1 with code_weight, the given target slot."""
        silence = [SILENCE] * self.n_outputs
        weights = (self.length - code_weight, code_weight, 0)
        self.expect_all(when, (silence, codes, silence), weights, target)

    async def settle(self):
        """Ticks until every ramp has ended."""
        await self.ticks(self.length)
        assert not self.model.xfade_active and int(self.dut.xfade_active.value) == 0

    async def steady_on(self, codes_x, codes_a):
        """From reset: code A steady in slot 0, X at weight 0 in slot 1, silence in slot 2.

        A fade to X takes slot 1 (the lowest zero-weight slot), the fade to A then
        takes slot 0 (silence there has dropped to weight 0). With L = 1 slot 0 holds A
        and the others silence.
        """
        await self.take(dict(enumerate(codes_x)))
        await self.settle()
        await self.take(dict(enumerate(codes_a)))
        await self.settle()
        for output in range(self.n_outputs):
            if self.length == 1:
                expected = [(codes_a[output], 1), (SILENCE, 0), (SILENCE, 0)]
            else:
                expected = [(codes_a[output], self.length), (codes_x[output], 0), (SILENCE, 0)]
            assert self.model.slots(output) == expected, f"output {output}: model slots {self.model.slots(output)}"


def slot_view(codes, weights, target):
    """ss_mix_if view of three slots: target code, then the other slots in slot order."""
    others = [k for k in range(N_SLOTS) if k != target]
    return (codes[target], tuple(codes[k] for k in others), tuple(weights[k] for k in others))


def view_slots(view, target, length):
    """Codes and weights per slot from an ss_mix_if view, given the target slot."""
    code_target, codes_other, weights_other = view
    others = [k for k in range(N_SLOTS) if k != target]
    codes = [0] * N_SLOTS
    weights = [0] * N_SLOTS
    codes[target] = code_target
    for k, code, weight in zip(others, codes_other, weights_other):
        codes[k] = code
        weights[k] = weight
    weights[target] = length - sum(weights_other)
    return codes, weights


def mix(weights_by_code, values, length):
    """The spec's mix: (sum of value * weight + L/2) >> log2(L)."""
    shift = length.bit_length() - 1
    return (sum(values[code] * weight for code, weight in weights_by_code.items()) + length // 2) >> shift


def letter_columns(codes_by_letter, slot_letters):
    """Per slot, the codes of every output for the example's source letters."""
    return [codes_by_letter[letter] for letter in slot_letters]


def mix_slots(codes, weights, values, length):
    """The spec's mix over three slots: (sum of value_k * c_k + L/2) >> log2(L)."""
    shift = length.bit_length() - 1
    return (sum(values[code] * weight for code, weight in zip(codes, weights)) + length // 2) >> shift


def ramp_weight(start, step, length):
    """The spec's non-target weight at ramp step j: (a_k * (L - j) + L/2) >> S."""
    shift = length.bit_length() - 1
    return (start * (length - step) + length // 2) >> shift


def require_length(bench, minimum):
    assert bench.length >= minimum, f"test needs XFADE_LEN >= {minimum}, built with {bench.length}"


# ---------------------------------------------------------------------------
# Tests
# ---------------------------------------------------------------------------


@cocotb.test(timeout_time=TEST_TIMEOUT_MS, timeout_unit="ms")
async def xfade_reset_state(dut):
    """Reset state before any tick, kept through ticks without a commit and through a muted take."""
    bench = XfadeBench(dut, seed=11)
    await bench.start()
    for _ in range(4):
        await bench.tick()
        bench.check_reset_state("tick without commit")
    # A take of all-muted entries, whatever their other bits, changes nothing.
    await bench.tick([bench.muted_variant() for _ in range(bench.n_outputs)])
    bench.check_reset_state("muted take")
    bench.finish(expect_changes=False)


@cocotb.test(timeout_time=TEST_TIMEOUT_MS, timeout_unit="ms")
async def xfade_single_crossfade(dut):
    """A fade in from reset on every output: slot 1 becomes the target, silence in slot 0 falls as L - j."""
    bench = XfadeBench(dut, seed=12)
    await bench.start()
    length = bench.length
    (codes,) = bench.distinct_columns(1)
    await bench.take(dict(enumerate(codes)))
    for step in range(1, length + 4):
        # Independent of the model: c_0(j) = (L*(L-j) + L/2) >> S = L - j.
        bench.expect_code_over_silence(f"step {step}", codes, min(step, length), 1)
        assert int(dut.xfade_active.value) == int(step < length), f"step {step}: xfade_active"
        await bench.tick()
    bench.finish()


@cocotb.test(timeout_time=TEST_TIMEOUT_MS, timeout_unit="ms")
async def xfade_worked_examples(dut):
    """The specification's worked examples at this XFADE_LEN, from tests/cases/xfade_examples.json.

    Output 0 uses the file's sources; the other outputs run the same sequence with their
    own distinct codes. Before every tick of a sequence the mix bus shows the record's
    weights and target; where the file gives y, the spec's mix of the shown weights over
    the file's inputs gives that y.
    """
    bench = XfadeBench(dut, seed=13)
    await bench.start()
    examples = json.loads(EXAMPLES_FILE.read_text())["crossfade"]
    matching = [example for example in examples if example["xfade_len"] == bench.length]
    assert matching, f"no worked example with xfade_len = {bench.length} in {EXAMPLES_FILE.name}"
    for example in matching:
        name = example["name"]
        letters = [letter for letter in example["sources"] if letter != "S"]
        codes_by_letter = {}
        for output in range(bench.n_outputs):
            if output == 0:
                mapping = dict(example["sources"])
            else:
                mapping = dict(zip(letters, bench.rng.sample(AUDIBLE_CODES, len(letters))))
                mapping["S"] = SILENCE
            for letter, code in mapping.items():
                codes_by_letter.setdefault(letter, []).append(code)
        sources = example["sources"]
        values = {code: code_value(code, example["inputs"], example["sample_w"]) for code in sources.values()}

        await bench.reset()
        for letter in example["setup"]:
            await bench.take(dict(enumerate(codes_by_letter[letter])))
            await bench.ticks(bench.length)
        slot_letters = list(example["start"]["codes"])
        start = example["start"]
        start_codes = letter_columns(codes_by_letter, slot_letters)
        bench.expect_all(f"{name} start", start_codes, start["weights"], start["target"])

        sequence = example["sequence"]
        outputs_y = []
        for index, record in enumerate(sequence):
            when = f"{name} record {index}"
            bench.expect_all(when, letter_columns(codes_by_letter, slot_letters), record["weights"], record["target"])
            codes, weights = view_slots(bench.last_view[0], record["target"], bench.length)
            y = mix_slots(codes, weights, values, bench.length)
            outputs_y.append(y)
            if "sum_plus_half" in record:
                total = sum(values[code] * weight for code, weight in zip(codes, weights)) + bench.length // 2
                assert total == record["sum_plus_half"], f"{when}: sum + L/2 is {total}, the spec's differs"
            if "y" in record:
                assert y == record["y"], f"{when}: the shown weights mix to {y}, the spec gives {record['y']}"
            if "take" in record:
                # The slot the new source goes to is the target of the ramp it starts.
                ramp_start = record.get("ramp_start") or sequence[index + 1]
                new_target = ramp_start["target"]
                slot_letters[new_target] = record["take"]
                await bench.take(dict(enumerate(codes_by_letter[record["take"]])))
            else:
                await bench.tick()
        end = example["end"]
        assert slot_letters == end["codes"], f"{name}: the file's end codes {end['codes']}, followed {slot_letters}"
        bench.expect_all(f"{name} end", letter_columns(codes_by_letter, slot_letters), end["weights"], end["target"])
        if "first_step_delta" in example:
            delta = example["first_step_delta"]
            at = delta["at"]
            step = (values[sources[delta["plus"]]] - values[sources[delta["minus"]]]) / delta["divisor"]
            got = outputs_y[at] - outputs_y[at - 1]
            assert abs(got - step) <= 1, f"{name}: sample {at} moved by {got}, the spec gives {step}"
    bench.finish()


@cocotb.test(timeout_time=TEST_TIMEOUT_MS, timeout_unit="ms")
async def xfade_restart_mid_ramp(dut):
    """A take halfway through a ramp restarts from the current mix, moving by one ordinary step."""
    bench = XfadeBench(dut, seed=15)
    await bench.start()
    length = bench.length
    x, a, b, c = bench.distinct_columns(4)
    await bench.steady_on(x, a)
    await bench.take(dict(enumerate(b)))
    # Output 0 restarts exactly halfway; the others at spread-out points of the ramp.
    spread = [bench.rng.randint(1, max(length - 1, 1)) for _ in range(bench.n_outputs - 1)]
    restart_at = [max(length // 2, 1)] + spread
    for step in range(1, max(restart_at) + 1):
        restarting = [o for o in range(bench.n_outputs) if restart_at[o] == step]
        before = {o: bench.code_weights(o) for o in restarting}
        if restarting:
            await bench.take({o: c[o] for o in restarting})
        else:
            await bench.tick()
        for output in restarting:
            after = bench.code_weights(output)
            # Both sources of the interrupted ramp stay live; each loses at most one LSB of weight.
            for code in (a[output], b[output]):
                drop = before[output].get(code, 0) - after.get(code, 0)
                assert 0 <= drop <= 1, f"output {output}: weight of {code:#07b} moved by {-drop} at the restart"
                if length > 1:
                    expected = ramp_weight(before[output].get(code, 0), 1, length)
                    assert after.get(code, 0) == expected, f"output {output}: restart step 1 shows {after}"
            gained = after.get(c[output], 0)
            assert gained == length - after.get(a[output], 0) - after.get(b[output], 0)
    await bench.settle()
    bench.finish()


@cocotb.test(timeout_time=TEST_TIMEOUT_MS, timeout_unit="ms")
async def xfade_reversal(dut):
    """A to B to A: A keeps its slot and weight, B falls as (a_B*(L-j) + L/2) >> S."""
    bench = XfadeBench(dut, seed=16)
    await bench.start()
    length = bench.length
    x, a, b = bench.distinct_columns(3)
    await bench.steady_on(x, a)
    await bench.take(dict(enumerate(b)))
    back_at = [max(length // 4, 1)] + [bench.rng.randint(1, max(length - 1, 1)) for _ in range(bench.n_outputs - 1)]
    start_b = {}
    reversed_at = {}
    for step in range(1, max(back_at) + length + 1):
        turning = [o for o in range(bench.n_outputs) if back_at[o] == step]
        for output in turning:
            start_b[output] = bench.code_weights(output).get(b[output], 0)
            reversed_at[output] = step
        if turning:
            await bench.take({o: a[o] for o in turning})
        else:
            await bench.tick()
        for output, start in start_b.items():
            j = step - reversed_at[output] + 1
            if j > length:
                continue
            weights = bench.code_weights(output)
            assert bench.last_view[output][0] == a[output], f"output {output}: target is not A after the reversal"
            assert weights.get(b[output], 0) == ramp_weight(start, j, length), f"output {output}, j = {j}: {weights}"
            if length > 1:
                # A is back in slot 0 and B stays in slot 1: the view lists slot 1 then slot 2.
                got = bench.last_view[output]
                assert got[1] == (b[output], SILENCE), f"output {output}: slots {got}"
    await bench.settle()
    for output in range(bench.n_outputs):
        assert bench.code_weights(output)[a[output]] == length
    bench.finish()


@cocotb.test(timeout_time=TEST_TIMEOUT_MS, timeout_unit="ms")
async def xfade_eviction(dut):
    """Three takes inside one ramp: the lightest slot hands its weight to the heaviest; step bounded."""
    bench = XfadeBench(dut, seed=17)
    require_length(bench, 4)  # three live weights
    await bench.start()
    length = bench.length
    x, a, b, c, d = bench.distinct_columns(5)
    await bench.steady_on(x, a)
    await bench.take(dict(enumerate(b)))
    # Slots: A in 0, B in 1 (lowest zero-weight), C in 2 (only zero-weight). Output 0 takes C
    # and D a quarter ramp apart, which leaves three live weights; the others spread out.
    quarter = length // 4
    c_at = [quarter] + [bench.rng.randint(quarter, 3 * quarter) for _ in range(bench.n_outputs - 1)]
    d_at = [c_at[0] + quarter] + [c_at[o] + bench.rng.randint(quarter, 2 * quarter) for o in range(1, len(c_at))]
    evictions = 0
    for step in range(1, max(d_at) + 1):
        to_c = {o: c[o] for o in range(bench.n_outputs) if c_at[o] == step}
        to_d = {o: d[o] for o in range(bench.n_outputs) if d_at[o] == step}
        before = {o: bench.code_weights(o) for o in to_d}
        if to_c or to_d:
            await bench.take({**to_c, **to_d})
        else:
            await bench.tick()
        for output in to_d:
            slot_codes = [a[output], b[output], c[output]]
            start = [before[output].get(code, 0) for code in slot_codes]
            if min(start) == 0:
                continue  # D simply takes a zero-weight slot: no eviction on this output
            evictions += 1
            # Independent of the model: the spec's eviction rule on the weights of sample n.
            lightest = min(range(N_SLOTS), key=lambda k: (start[k], k))
            others = [k for k in range(N_SLOTS) if k != lightest]
            heaviest = max(others, key=lambda k: (start[k], -k))
            assert start[lightest] <= length // 3, f"output {output}: evicted weight {start[lightest]} above L/3"
            adjusted = list(start)
            adjusted[heaviest] += adjusted[lightest]
            adjusted[lightest] = 0
            weights = [ramp_weight(adjusted[k], 1, length) for k in range(N_SLOTS)]
            weights[lightest] = length - sum(weights[k] for k in others)
            new_codes = list(slot_codes)
            new_codes[lightest] = d[output]
            expected = slot_view(new_codes, weights, lightest)
            assert bench.last_view[output] == expected, f"output {output}: eviction shows {bench.last_view[output]}"
            # The step at sample n+1: eviction a_l*(v_h - v_l)/L plus one ordinary ramp step, plus rounding.
            for _ in range(8):
                values = {code: bench.rng.randint(-(1 << 23), (1 << 23) - 1) for code in slot_codes + [d[output]]}
                y_before = mix(before[output], values, length)
                y_after = mix(bench.code_weights(output), values, length)
                v_new = values[d[output]]
                spread = abs(values[slot_codes[heaviest]] - values[slot_codes[lightest]])
                evict_part = start[lightest] * spread / length
                moved = [(adjusted[k] - weights[k]) * abs(values[slot_codes[k]] - v_new) for k in others]
                ramp_part = sum(moved) / length
                step_size = abs(y_after - y_before)
                assert step_size <= evict_part + ramp_part + 1, f"output {output}: eviction step {step_size} too large"
    assert evictions > 0, "no output reached the eviction case"
    await bench.settle()
    bench.finish()


@cocotb.test(timeout_time=TEST_TIMEOUT_MS, timeout_unit="ms")
async def xfade_take_without_change(dut):
    """A take whose entries equal the targets, mid-ramp and steady, leaves every ramp running."""
    bench = XfadeBench(dut, seed=18)
    await bench.start()
    length = bench.length
    (codes,) = bench.distinct_columns(1)
    await bench.take(dict(enumerate(codes)))
    repeat_at = {max(length // 2, 1), max(length - 1, 1)}
    for step in range(1, length + 3):
        bench.expect_code_over_silence(f"step {step}", codes, min(step, length), 1)
        if step in repeat_at:
            await bench.tick(list(bench.active))
        else:
            await bench.tick()
    # Steady: the same take again changes nothing and raises no xfade_active.
    await bench.tick(list(bench.active))
    assert int(dut.xfade_active.value) == 0
    bench.finish()


@cocotb.test(timeout_time=TEST_TIMEOUT_MS, timeout_unit="ms")
async def xfade_mute_unmute(dut):
    """Mute and unmute fade; entries that differ only while muted are one source and start no ramp."""
    bench = XfadeBench(dut, seed=19)
    await bench.start()
    length = bench.length

    await bench.tick([bench.muted_variant() for _ in range(bench.n_outputs)])
    bench.check_reset_state("muted variant from reset")
    (codes,) = bench.distinct_columns(1)
    await bench.take(dict(enumerate(codes)))
    await bench.settle()
    # Mute: slot 0, the lowest slot that holds silence, becomes the target and fades up.
    await bench.tick([bench.muted_variant() for _ in range(bench.n_outputs)])
    for step in range(1, length + 2):
        bench.expect_code_over_silence(f"mute step {step}", codes, max(length - step, 0), 0)
        if step == max(length // 2, 1):
            # Another muted variant mid-ramp is the same source: the fade runs on.
            await bench.tick([bench.muted_variant() for _ in range(bench.n_outputs)])
        else:
            await bench.tick()
    assert int(dut.xfade_active.value) == 0

    # Unmute to the same entry: the code is still in slot 1, which becomes the target again.
    await bench.take(dict(enumerate(codes)))
    for step in range(1, length + 2):
        silence_weight = ramp_weight(length, min(step, length), length)
        bench.expect_code_over_silence(f"unmute step {step}", codes, length - silence_weight, 1)
        await bench.tick()

    # Mute, then unmute halfway through the fade-out: a reversal back to the code in slot 1.
    await bench.tick([bench.muted_variant() for _ in range(bench.n_outputs)])
    await bench.ticks(max(length // 2, 1) - 1)
    code_weight = bench.code_weights(0).get(codes[0], 0)
    await bench.take(dict(enumerate(codes)))
    for step in range(1, length + 2):
        silence_weight = ramp_weight(length - code_weight, min(step, length), length)
        bench.expect_code_over_silence(f"re-unmute step {step}", codes, length - silence_weight, 1)
        await bench.tick()
    assert int(dut.xfade_active.value) == 0
    bench.finish()


@cocotb.test(timeout_time=TEST_TIMEOUT_MS, timeout_unit="ms")
async def xfade_active_flag(dut):
    """xfade_active rises at the take edge that starts a ramp and falls when the last ramp reaches j = L."""
    bench = XfadeBench(dut, seed=24)
    await bench.start()
    length = bench.length
    n_outputs = bench.n_outputs
    # Ramp starts: output o at tick 2*o; output 0 again halfway through its first ramp (a restart).
    codes = bench.distinct_columns(2)
    starts = {}
    for output in range(n_outputs):
        starts.setdefault(2 * output, {})[output] = codes[0][output]
    starts.setdefault(max(length // 2, 1), {})[0] = codes[1][0]
    last_start = {}
    n_ticks = max(starts) + length + 3
    for index in range(n_ticks):
        changes = starts.get(index)
        before = int(dut.xfade_active.value)
        if changes:
            await bench.take(changes)
            for output in changes:
                last_start[output] = index
        else:
            await bench.tick()
        # Independent of the model: after the edge of tick index, output o is at j = index - start + 1.
        expected = int(any(index - start + 1 < length for start in last_start.values()))
        got = int(dut.xfade_active.value)
        assert got == expected, f"tick {index}: xfade_active {got}, the spec gives {expected} (was {before})"
    # A take of muted variants on every output is a change only where the target is audible.
    await bench.tick([bench.muted_variant() for _ in range(n_outputs)])
    assert int(dut.xfade_active.value) == int(length > 1)
    await bench.settle()
    await bench.tick([bench.muted_variant() for _ in range(n_outputs)])
    assert int(dut.xfade_active.value) == 0, "a take that changes no output raised xfade_active"
    bench.finish()


@cocotb.test(timeout_time=TEST_TIMEOUT_MS, timeout_unit="ms")
async def xfade_stable_between_ticks(dut):
    """Codes and weights hold between ticks while the commit bus moves on every clock."""
    bench = XfadeBench(dut, seed=20)
    await bench.start()
    (codes,) = bench.distinct_columns(1)
    await bench.take(dict(enumerate(codes)))
    for _ in range(min(bench.length, 6) + 2):
        # Shadow and shadow_valid change on every clock of the gap; sample_tick and commit stay low.
        for _ in range(MIN_TICK_SPACING):
            await RisingEdge(dut.clk)
            dut.shadow_entry.value = bench.pack_entries(bench.random_entries())
            dut.shadow_valid.value = bench.rng.randrange(2)
            await ReadOnly()
            assert bench.read_view() == bench.last_view, f"mix bus moved between ticks at {get_sim_time('ns')} ns"
        await bench.tick(shadow_noise=False)
    bench.finish()


@cocotb.test(timeout_time=TEST_TIMEOUT_MS, timeout_unit="ms")
async def xfade_reset_in_operation(dut):
    """Reset mid-ramp, one clock or three, with a commit at the reset edge, returns every output to reset state."""
    bench = XfadeBench(dut, seed=21)
    await bench.start()
    length = bench.length
    for cycles, commit_at_reset in ((1, False), (3, True), (1, True)):
        (codes,) = bench.distinct_columns(1)
        await bench.take(dict(enumerate(codes)))
        await bench.ticks(max(length // 2, 1) - 1)
        if length > 1:
            assert int(dut.xfade_active.value) == 1, "no ramp running when reset arrives"
        await bench.reset(cycles=cycles, commit_at_reset=commit_at_reset)
        await bench.tick()
        bench.check_reset_state("first tick after reset")
    # The block works normally after reset: a full fade in.
    (codes,) = bench.distinct_columns(1)
    await bench.take(dict(enumerate(codes)))
    await bench.settle()
    bench.finish()


async def random_takes(bench, seeds):
    """Random entries and take times: idle phases, sparse takes, takes inside most ramps, every tick."""
    length = bench.length
    n_ticks = max(3 * length, 160)
    for seed in seeds:
        rng = random.Random(seed)
        await bench.reset(cycles=rng.randint(1, 3))
        history = [[SILENCE] for _ in range(bench.n_outputs)]
        take_rate = 0.0
        for index in range(n_ticks):
            if index % max(length // 2, 8) == 0:
                take_rate = rng.choice((0.0, 1.0 / (2 * length), 2.0 / length, 0.5, 1.0))
            if rng.random() >= take_rate:
                await bench.tick()
                continue
            changes = {}
            for output in range(bench.n_outputs):
                roll = rng.random()
                if roll < 0.3:
                    continue  # unchanged
                if roll < 0.5:
                    entry = rng.choice(history[output][-3:])  # back to a recent source
                elif roll < 0.6:
                    entry = MUTE_BIT | rng.randrange(8) | rng.choice((0, 0x10))
                else:
                    entry = rng.randrange(32)
                changes[output] = entry
                history[output].append(entry)
            await bench.take(changes)
    bench.finish()


@cocotb.test(timeout_time=TEST_TIMEOUT_MS * 5, timeout_unit="ms")
async def xfade_random_takes(dut):
    """Random entries and take times on fixed seeds: bursts of takes, reversals, muted variants."""
    bench = XfadeBench(dut, seed=22)
    await bench.start()
    await random_takes(bench, (101, 202, 303))
