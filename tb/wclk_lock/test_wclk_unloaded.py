"""pytest runners of the wclk_lock tests from unloaded state (cocotb_wclk_unloaded): every
deposit at the defaults, the average below two clocks also at the 50 MHz set, on the builds
of test_wclk_lock. Each cocotb test runs in a simulation of its own: Verilator ends the
simulation at the first failed assertion, which would fail every later test of a shared one.
"""

import pytest

from sim_runner import grouped_cases
from wclk_env import run_wclk_tests
from wclk_model import Params

TEST_MODULE = "cocotb_wclk_unloaded"

ALL = (
    "avg_below_two_clocks",
    "avg_zero",
    "avg_all_ones",
    "flywheel_period_zero",
    "flywheel_period_one",
    "flywheel_period_int_one",
    "flywheel_period_all_ones",
    "flywheel_fraction_zero",
    "flywheel_fraction_one",
    "flywheel_fraction_all_ones",
    "window_zeros",
    "window_all_ones",
)

BUILDS = {
    "defaults": (Params(), ALL),
    "clk_50m_nominal_8k_glitch_1_lock_255_loss_4": (
        Params(clk_freq_hz=50_000_000, nominal_rate_hz=8_000, glitch_len=1, lock_count=255, loss_count=4),
        ("avg_below_two_clocks",),
    ),
}
# One set per build and cocotb test, so that grouped_cases gives each its own simulation.
PARAM_SETS = {
    f"{build}-{test}": (params, (test,)) for build, (params, tests) in BUILDS.items() for test in tests
}
# The seed of the random initial state of every register but the deposited ones: another one
# than the other tests' runs on the same builds start from.
SEED = 6

# Known design failures, (parameter set, cocotb test): reason. Each stays in the suite as a
# strict xfail until the design is fixed.
KNOWN_FAILURES: dict[tuple[str, str], str] = {}


@pytest.mark.parametrize("set_name, tests", grouped_cases(PARAM_SETS, KNOWN_FAILURES))
def test_wclk_unloaded(set_name, tests):
    run_wclk_tests(TEST_MODULE, PARAM_SETS[set_name][0], tests, seed=SEED)
