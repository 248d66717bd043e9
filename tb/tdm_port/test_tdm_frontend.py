"""pytest runner of the tdm_bclk_frontend unit tests (cocotb_tdm_frontend): the front end
with its bound checker in the flat-port wrapper, at the receiver's two lines (FSYNC and
SDIN), one build; the random case runs on a second seed as well."""

import pytest

from sim_runner import grouped_cases
from tdm_env import run_unit_tests

TEST_MODULE = "cocotb_tdm_frontend"
TOPLEVEL = "tb_tdm_frontend"

ALL = ("fe_edge_latency", "fe_fastest_slowest", "fe_bclk_loss", "fe_reset", "fe_random")

PARAM_SETS = {"rx_lines": ({"LINES": 2}, ALL)}

# Known design failures, (parameter set, cocotb test): reason. Each stays in the suite as a
# strict xfail until the design is fixed.
KNOWN_FAILURES: dict[tuple[str, str], str] = {}


def run(set_name: str, tests, seed: int = 1) -> None:
    run_unit_tests("tdm_bclk_frontend", TOPLEVEL, TEST_MODULE, PARAM_SETS[set_name][0], tests, seed)


@pytest.mark.parametrize("set_name, tests", grouped_cases(PARAM_SETS, KNOWN_FAILURES))
def test_tdm_frontend(set_name, tests):
    run(set_name, tests)


# The random case on a further seed (stimulus and initial state), on the same build.
def test_tdm_frontend_seed():
    run("rx_lines", ("fe_random",), seed=2)
