"""pytest runners of the wclk_lock tests of the cases the other top-level tests leave out
(cocotb_wclk_timeouts): an acquisition from HOLDOVER that times out and silences longer than the
period counter's range, at the defaults and at the 44.1 kHz set of the narrowest counts and
window, on the builds of test_wclk_lock.
"""

import pytest

from sim_runner import grouped_cases
from wclk_env import run_wclk_tests
from wclk_model import Params

TEST_MODULE = "cocotb_wclk_timeouts"

ALL = ("holdover_acquire_timeout", "freerun_counter_saturation")

PARAM_SETS = {
    "defaults": (Params(), ALL),
    "nominal_44k1_lock_1_loss_1_tol_1_glitch_16": (
        Params(nominal_rate_hz=44_100, lock_count=1, loss_count=1, tolerance=1, glitch_len=16),
        ALL,
    ),
}
# The seed of the random initial state: another one than test_wclk_lock's runs on the same
# build start from.
SEEDS = {"defaults": 3, "nominal_44k1_lock_1_loss_1_tol_1_glitch_16": 2}

# Known design failures, (parameter set, cocotb test): reason. Each stays in the suite as a
# strict xfail until the design is fixed.
KNOWN_FAILURES: dict[tuple[str, str], str] = {}


@pytest.mark.parametrize("set_name, tests", grouped_cases(PARAM_SETS, KNOWN_FAILURES))
def test_wclk_timeouts(set_name, tests):
    run_wclk_tests(TEST_MODULE, PARAM_SETS[set_name][0], tests, seed=SEEDS[set_name])
