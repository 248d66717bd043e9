"""pytest runners of the wclk_lock top-level tests (cocotb_wclk_lock) at the specification's
parameter sets: one build per set, each running the cocotb tests chosen for it in one
simulation.
"""

import pytest

from sim_runner import grouped_cases
from wclk_env import run_wclk_tests
from wclk_model import Params

TEST_MODULE = "cocotb_wclk_lock"

# Enable and reset in every state run at the defaults and in the 44.1 kHz set, whose nominal
# period is fractional; the other two sets run the cases their parameters change.
PARAM_SETS = {
    # The defaults in two runs of one build, so that two workers share it; each run has its
    # own seed (SEEDS), which names its results.
    "defaults_a": (
        Params(),
        ("lock_every_rate", "missing_edges", "glitches", "enable_reset_states", "slowest_rate"),
    ),
    "defaults_b": (
        Params(),
        (
            "free_run",
            "dropout",
            "frequency_step",
            "too_fast",
            "too_slow",
            "min_period",
            "lock_edge_phases",
            "falling_edge_mode",
        ),
    ),
    # The run of more than 1,000 periods is here, where a period of 192 kHz is 260 clocks
    # (1,562 at the defaults): the simulation's cost is per clock.
    "clk_50m_nominal_8k_glitch_1_lock_255_loss_4": (
        Params(clk_freq_hz=50_000_000, nominal_rate_hz=8_000, glitch_len=1, lock_count=255, loss_count=4),
        (
            "long_run",
            "free_run",
            "lock_every_rate",
            "glitches",
            "missing_edges",
            "too_fast",
            "too_slow",
            "min_period",
        ),
    ),
    "clk_600m_period_w_17_nominal_192k_tol_128_loss_16": (
        Params(clk_freq_hz=600_000_000, period_w=17, nominal_rate_hz=192_000, tolerance=128, loss_count=16),
        (
            "lock_every_rate",
            "lock_8k",
            "free_run",
            "missing_edges",
            "too_slow",
            "min_period",
            "lock_edge_phases",
            "lock_edge_on_fire",
        ),
    ),
    "nominal_44k1_lock_1_loss_1_tol_1_glitch_16": (
        Params(nominal_rate_hz=44_100, lock_count=1, loss_count=1, tolerance=1, glitch_len=16),
        (
            "free_run",
            "lock_every_rate",
            "lock_edge_phases",
            "glitches",
            "missing_edges",
            "dropout",
            "frequency_step",
            "too_fast",
            "too_slow",
            "min_period",
            "enable_reset_states",
            "falling_edge_mode",
        ),
    ),
}
# The seed of the random initial state; runs of one build need different ones.
SEEDS = {"defaults_b": 2}

# Known design failures, (parameter set, cocotb test): reason. Each stays in the suite as a
# strict xfail until the design is fixed.
KNOWN_FAILURES: dict[tuple[str, str], str] = {}


@pytest.mark.parametrize("set_name, tests", grouped_cases(PARAM_SETS, KNOWN_FAILURES))
def test_wclk_lock(set_name, tests):
    run_wclk_tests(TEST_MODULE, PARAM_SETS[set_name][0], tests, seed=SEEDS.get(set_name, 1))
