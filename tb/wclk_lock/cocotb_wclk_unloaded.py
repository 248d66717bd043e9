"""cocotb tests of wclk_lock from unloaded state: the registers that reset leaves alone (the
average's state, the flywheel period and fraction, the window registers; Reset and enable)
start at a value that random initial state can give, deposited before the first clock edge.
The block is reset, stays disabled a while, then is enabled, runs free and locks to a word
clock near the nominal rate. Those registers are loaded before use, so no output and no
assertion may depend on their start: WclkBench compares the whole run with the model, and
each test checks that the block is OFF while disabled and that the deposit held until then.
"""

from __future__ import annotations

import cocotb
from cocotb.handle import Immediate
from cocotb.triggers import FallingEdge, RisingEdge, Timer

from wclk_env import WclkBench, check, params_from_env
from wclk_model import AVG_SHIFT, FRAC_W, OUTPUTS, PULSES, Params, State
from wclk_stimulus import CLK_PERIOD_PS, seen, start_scenario

# The parameter set the runner built (WCLK_LOCK_PARAMS).
PARAMS = params_from_env()
# The clock's first edge samples reset and so do the bench's edges 0 and 1: three clocks.
RESET_CYCLES = 2
# Cycles with rst_n high and enable low before enabling: the window registers have followed
# the unloaded average long before this.
DISABLED_CYCLES = 200
# Free-run periods between enabling and the first word-clock edge.
FREE_RUN_PERIODS = 2.5
# The word clock's offset from the nominal rate.
NEAR_NOMINAL_PPM = 150
# Word-clock edges after the lock edge.
LOCKED_EDGES = 6

# Registers that reset leaves alone, by hierarchical name under the top, with their widths.
AVERAGE_STATE = "u_period_meas.avg_acc"
FLYWHEEL_PERIOD = "u_tick_gen.fw_period"
FLYWHEEL_FRACTION = "u_tick_gen.fw_frac"
WINDOW_REGISTERS = (
    "u_period_meas.half_width",
    "u_period_meas.half_period",
    "u_period_meas.win_lo",
    "u_period_meas.win_hi",
    "u_period_meas.two_w",
)
# Registers that, by the specification, keep their value through reset and OFF: the average
# changes only at a seed or an update, the flywheel only while enabled. The specification does
# not say when the window registers first follow an unloaded average, so only their deposit
# is read back.
HELD_WHILE_OFF = (AVERAGE_STATE, FLYWHEEL_PERIOD, FLYWHEEL_FRACTION)


def register_width(name: str, params: Params) -> int:
    widths = {
        AVERAGE_STATE: params.period_w + FRAC_W + AVG_SHIFT,
        FLYWHEEL_PERIOD: params.period_w + FRAC_W,
        FLYWHEEL_FRACTION: FRAC_W,
        "u_period_meas.half_width": params.period_w,
        "u_period_meas.half_period": params.period_w,
        "u_period_meas.win_lo": params.period_w,
        "u_period_meas.win_hi": params.period_w + 1,
        "u_period_meas.two_w": params.period_w + 1,
    }
    return widths[name]


def all_ones(name: str, params: Params) -> int:
    return (1 << register_width(name, params)) - 1


def average_state_of(a_int: int) -> int:
    """The average's state S for an average of a_int clocks, fraction 0: A = S >> AVG_SHIFT."""
    return a_int << (FRAC_W + AVG_SHIFT)


# Each case: its docstring and the deposits, register name -> value at a parameter set.
CASES = {
    "avg_below_two_clocks": (
        "An average of 1 clock (A_int = 1): random initial state leaves an average below 2 clocks in "
        "about 3 starts in 100,000.",
        {AVERAGE_STATE: lambda params: average_state_of(1)},
    ),
    "avg_zero": ("An average of 0 (S = 0).", {AVERAGE_STATE: lambda params: 0}),
    "avg_all_ones": (
        "The average's state all ones (A_int all ones, the fraction all ones).",
        {AVERAGE_STATE: lambda params: all_ones(AVERAGE_STATE, params)},
    ),
    "flywheel_period_zero": ("The flywheel period 0.", {FLYWHEEL_PERIOD: lambda params: 0}),
    "flywheel_period_one": ("The flywheel period 1 (2^-F clock).", {FLYWHEEL_PERIOD: lambda params: 1}),
    "flywheel_period_int_one": (
        "The flywheel period 1 clock (P_int = 1, fraction 0).",
        {FLYWHEEL_PERIOD: lambda params: 1 << FRAC_W},
    ),
    "flywheel_period_all_ones": (
        "The flywheel period all ones.",
        {FLYWHEEL_PERIOD: lambda params: all_ones(FLYWHEEL_PERIOD, params)},
    ),
    "flywheel_fraction_zero": ("The flywheel fraction 0.", {FLYWHEEL_FRACTION: lambda params: 0}),
    "flywheel_fraction_one": ("The flywheel fraction 1.", {FLYWHEEL_FRACTION: lambda params: 1}),
    "flywheel_fraction_all_ones": (
        "The flywheel fraction all ones.",
        {FLYWHEEL_FRACTION: lambda params: all_ones(FLYWHEEL_FRACTION, params)},
    ),
    "window_zeros": (
        "Every window register 0.",
        {name: (lambda params: 0) for name in WINDOW_REGISTERS},
    ),
    "window_all_ones": (
        "Every window register all ones.",
        {name: (lambda params, name=name: all_ones(name, params)) for name in WINDOW_REGISTERS},
    ),
}


def handle_of(dut, name: str):
    handle = dut
    for part in name.split("."):
        handle = getattr(handle, part)
    return handle


async def deposit(dut, values: dict[str, int]) -> None:
    """Write values into the registers before the first clock edge, as random initial state
    would have left them, and read them back before that edge."""
    for name, value in values.items():
        handle_of(dut, name).value = Immediate(value)
    # A quarter cycle on: the clock started low, its first edge is half a cycle in.
    await Timer(CLK_PERIOD_PS // 4, unit="ps")
    check(int(dut.clk.value) == 0, "the clock rose before the deposit was read back")
    for name, value in values.items():
        read = int(handle_of(dut, name).value)
        check(read == value, f"{name} reads {read} after a deposit of {value}")
    dut._log.info("deposited %s", ", ".join(f"{name} = {value}" for name, value in values.items()))


async def watch_disabled(dut, values: dict[str, int], findings: list[str]) -> None:
    """From the first clock edge (which samples reset) until enable rises, in the middle of
    every cycle: OFF, no tick, every status output 0, no error pulse, and the deposits into
    the registers of HELD_WHILE_OFF unchanged."""
    await RisingEdge(dut.clk)
    cycles = 0
    while True:
        await FallingEdge(dut.clk)
        if int(dut.enable.value):
            break
        cycles += 1
        for name in ("sample_tick", *OUTPUTS, *PULSES):
            value = int(getattr(dut, name).value)
            if value != 0:
                findings.append(f"{name} {value} while disabled ({cycles} cycles after the first clock edge)")
        for name, value in values.items():
            read = int(handle_of(dut, name).value)
            if name in HELD_WHILE_OFF and read != value:
                findings.append(f"{name} {read} while disabled, {value} was deposited")
        if len(findings) > 8:
            break
    shown = {name: int(handle_of(dut, name).value) for name in (AVERAGE_STATE, FLYWHEEL_PERIOD, *WINDOW_REGISTERS)}
    dut._log.info(
        "%d cycles disabled; at enable %s", cycles, ", ".join(f"{name} = {value}" for name, value in shown.items())
    )


async def unloaded_run(dut, name: str, values: dict[str, int]) -> None:
    """Deposit values, reset for three clocks, stay disabled for DISABLED_CYCLES, enable, run
    free and lock to a word clock NEAR_NOMINAL_PPM off the nominal rate."""
    params = PARAMS
    bench = WclkBench(dut, params)
    await bench.start()
    await deposit(dut, values)
    enable_at = RESET_CYCLES + DISABLED_CYCLES
    scenario = start_scenario(params, reset_cycles=RESET_CYCLES, enable_at=enable_at)
    period = params.clocks(params.nominal_rate_hz) * (1 + NEAR_NOMINAL_PPM * 1e-6)
    first_edge = enable_at + FREE_RUN_PERIODS * params.nom_int + 0.5
    edges = scenario.wave.clock(first_edge, period, params.lock_count + 2 + LOCKED_EDGES)
    scenario.end = seen(edges[-1:], PARAMS)[0] + int(period) // 2
    findings: list[str] = []
    watcher = cocotb.start_soon(watch_disabled(dut, values, findings))
    _, observed = await bench.run(scenario, name)
    watcher.cancel()
    check(not findings, f"{name}: " + "; ".join(findings))

    # The specification's values from the stimulus: FREERUN from the enabling edge, the first
    # tick NOM_INT after it, LOCKED LOCK_COUNT + 1 periods after the edge that entered ACQUIRE.
    enabling_edge = enable_at + 1
    states = observed.outputs["lock_state"]
    check(
        [change for change in states if change[0] <= enabling_edge] == [(0, State.OFF), (enabling_edge, State.FREERUN)],
        f"{name}: lock_state changes {states[:3]}, FREERUN due from cycle {enabling_edge}",
    )
    check(
        bool(observed.ticks) and observed.ticks[0] == enabling_edge + params.nom_int,
        f"{name}: first tick {observed.ticks[:1]}, NOM_INT = {params.nom_int} after the enabling edge "
        f"{enabling_edge}",
    )
    lock_edge = seen(edges[params.lock_count + 1 : params.lock_count + 2], PARAMS)[0]
    locked_at = [cycle for cycle, state in states if state == State.LOCKED]
    check(
        locked_at[:1] == [lock_edge + 1],
        f"{name}: LOCKED from {locked_at[:1]}, due from cycle {lock_edge + 1} (the lock edge in {lock_edge})",
    )
    check(states[-1][1] == State.LOCKED, f"{name}: lock_state {states[-1]} at the end, LOCKED due")


def unloaded_case(name: str, doc: str, deposits: dict):
    async def run(dut):
        await unloaded_run(dut, name, {register: value(PARAMS) for register, value in deposits.items()})

    run.__doc__ = f"{doc} Reset, disabled, enabled: the model's run, OFF while disabled, then locked."
    return cocotb.test(name=name)(run)


for _name, (_doc, _deposits) in CASES.items():
    globals()[_name] = unloaded_case(_name, _doc, _deposits)
