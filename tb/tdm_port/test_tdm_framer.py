"""pytest runner of the tdm_framer unit tests (cocotb_tdm_framer): the framer with its
bound checker in the flat-port wrapper, two builds (N_CH = 32 and 5); the random case runs
on a second seed as well."""

import pytest

from sim_runner import grouped_cases
from tdm_env import run_unit_tests

TEST_MODULE = "cocotb_tdm_framer"
TOPLEVEL = "tb_tdm_framer"

ALL = (
    "fr_formats_positions",
    "fr_fsync_edges",
    "fr_sync_errors",
    "fr_bclk_loss",
    "fr_enable_reset",
    "fr_random",
)

# N_CH = 32 takes every slot count up to 32 with 5-bit slot indices; N_CH = 5 is not a
# power of two, so that illegal slot counts (6 to 8) fit the 3-bit slot index.
PARAM_SETS = {
    "n_ch_32": ({"N_CH": 32}, ALL),
    "n_ch_5": ({"N_CH": 5}, ("fr_formats_positions", "fr_enable_reset", "fr_random")),
}

# Known design failures, (parameter set, cocotb test): reason. Each stays in the suite as a
# strict xfail until the design is fixed.
KNOWN_FAILURES: dict[tuple[str, str], str] = {}


def run(set_name: str, tests, seed: int = 1) -> None:
    run_unit_tests("tdm_framer", TOPLEVEL, TEST_MODULE, PARAM_SETS[set_name][0], tests, seed)


@pytest.mark.parametrize("set_name, tests", grouped_cases(PARAM_SETS, KNOWN_FAILURES))
def test_tdm_framer(set_name, tests):
    run(set_name, tests)


# The random case on a further seed (stimulus and initial state), on the same build.
def test_tdm_framer_seed():
    run("n_ch_32", ("fr_random",), seed=2)
