"""pytest runners of the wclk_lock tests of a spurious edge just after an accepted edge in
LOCKED (cocotb_wclk_close), at the 50 MHz set of GLITCH_LEN 1 and at the defaults, on the
builds of test_wclk_lock.
"""

import pytest

from sim_runner import grouped_cases
from wclk_env import run_wclk_tests
from wclk_model import Params

TEST_MODULE = "cocotb_wclk_close"
# The specification defines the flywheel's countdown from this cycle after a reference on.
TRACKED_FROM = 4
STEPS = ("step_1", "step_half_w", "step_w")


def close_tests(glitch_len: int) -> tuple[str, ...]:
    """The cocotb tests of cocotb_wclk_close at a GLITCH_LEN: the offsets that the filter
    allows up to TRACKED_FROM (at least the two nearest, from 2 * GLITCH_LEN), each with
    three period steps, a step where W does not change and two late next edges."""
    nearest = 2 * glitch_len
    offsets = sorted({nearest, nearest + 1, *range(nearest, TRACKED_FROM + 1)})
    names = [f"offset_{offset}_{step}" for offset in offsets for step in STEPS]
    names += [f"offset_{nearest}_step_1_same_w", f"offset_{nearest}_step_1_late", f"offset_{offsets[-1]}_step_1_late"]
    return tuple(names)


GLITCH_1 = "clk_50m_nominal_8k_glitch_1_lock_255_loss_4"
PARAM_SETS = {
    GLITCH_1: (
        Params(clk_freq_hz=50_000_000, nominal_rate_hz=8_000, glitch_len=1, lock_count=255, loss_count=4),
        close_tests(1),
    ),
    "defaults": (Params(), close_tests(4)),
}
# The seed of the random initial state: another one than test_wclk_lock's runs on the same
# build start from.
SEEDS = {GLITCH_1: 5, "defaults": 5}

# Known design failures, (parameter set, cocotb test): reason. Each stays in the suite as a
# strict xfail until the design is fixed.
KNOWN_FAILURES: dict[tuple[str, str], str] = {}


@pytest.mark.parametrize("set_name, tests", grouped_cases(PARAM_SETS, KNOWN_FAILURES))
def test_wclk_close(set_name, tests):
    run_wclk_tests(TEST_MODULE, PARAM_SETS[set_name][0], tests, seed=SEEDS[set_name])
