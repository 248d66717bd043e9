"""pytest runners of the wclk_lock tests for cases the other tests leave open
(cocotb_wclk_mutant_kills), on the builds of the top-level tests' parameter sets.
"""

import json

import pytest

from sim_runner import grouped_cases, run_cocotb
from wclk_env import PARAMS_ENV
from wclk_model import Params

BLOCK = "wclk_lock"
TEST_MODULE = "cocotb_wclk_mutant_kills"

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
def test_wclk_mutant_kills(set_name, tests):
    params = PARAM_SETS[set_name][0]
    run_cocotb(
        BLOCK,
        BLOCK,
        TEST_MODULE,
        parameters=params.hdl(),
        extra_env={PARAMS_ENV: json.dumps(params.hdl())},
        testcases=tests,
    )
