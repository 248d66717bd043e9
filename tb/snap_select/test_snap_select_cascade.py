"""pytest runner of the cascade tests (cocotb_snap_select_cascade): two snap_select instances
in the test wrapper tb_snap_select_cascade, with every checker bound to each, one build at
the defaults.
"""

import json

import pytest

from sim_runner import grouped_cases, run_cocotb, tb_dir
from ss_model import Params
from ss_top_env import PARAMS_ENV

BLOCK = "snap_select"

TOPLEVEL = "tb_snap_select_cascade"
TEST_MODULE = "cocotb_snap_select_cascade"

TESTS = (
    "cascade_take_together",
    "cascade_bypass",
    "cascade_bypass_per_instance",
    "cascade_rejected_fetch",
    "cascade_wrong_take_splits",
)
PARAM_SETS = {"defaults": (Params(), TESTS)}

# Known design failures, (parameter set, cocotb test): reason. Each stays in the suite as a
# strict xfail until the design is fixed.
KNOWN_FAILURES: dict[tuple[str, str], str] = {}


@pytest.mark.parametrize("set_name, tests", grouped_cases(PARAM_SETS, KNOWN_FAILURES))
def test_snap_select_cascade(set_name, tests):
    params = PARAM_SETS[set_name][0]
    run_cocotb(
        BLOCK,
        toplevel=TOPLEVEL,
        test_module=TEST_MODULE,
        parameters=params.hdl(),
        extra_sources=[tb_dir(BLOCK) / f"{TOPLEVEL}.sv"],
        extra_env={PARAMS_ENV: json.dumps(params.hdl())},
        testcases=tests,
    )
