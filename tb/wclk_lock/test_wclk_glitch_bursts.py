"""pytest runners of the glitch-burst tests of wclk_lock (cocotb_wclk_glitch_bursts): runs of
the other level shorter than GLITCH_LEN, one or two samples apart, on the builds of the
top-level tests' parameter sets.
"""

import pytest

from sim_runner import grouped_cases
from wclk_env import run_wclk_tests
from wclk_model import Params

TEST_MODULE = "cocotb_wclk_glitch_bursts"

# The defaults, and GLITCH_LEN = 16, where runs of up to 15 samples are glitches. At
# GLITCH_LEN = 1 the filter reports no glitch.
PARAM_SETS = {
    "defaults": (Params(), ("glitch_bursts",)),
    "nominal_44k1_lock_1_loss_1_tol_1_glitch_16": (
        Params(nominal_rate_hz=44_100, lock_count=1, loss_count=1, tolerance=1, glitch_len=16),
        ("glitch_bursts",),
    ),
}

# Known design failures, (parameter set, cocotb test): reason. Each stays in the suite as a
# strict xfail until the design is fixed.
KNOWN_FAILURES: dict[tuple[str, str], str] = {}


@pytest.mark.parametrize("set_name, tests", grouped_cases(PARAM_SETS, KNOWN_FAILURES))
def test_wclk_glitch_bursts(set_name, tests):
    run_wclk_tests(TEST_MODULE, PARAM_SETS[set_name][0], tests, seed=1)
