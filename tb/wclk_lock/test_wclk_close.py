"""pytest runners of the wclk_lock tests of a spurious edge just after an accepted edge or the
lock edge in LOCKED (cocotb_wclk_close), whose update lowers W or raises it: at the 50 MHz set of
GLITCH_LEN 1 and at the defaults, on the builds of test_wclk_lock, and at two sets of GLITCH_LEN 1
and LOSS_COUNT 1 of their own, where that edge loses the lock within three clocks of the
reference.
"""

import pytest

from sim_runner import grouped_cases
from wclk_env import run_wclk_tests
from wclk_model import Params

TEST_MODULE = "cocotb_wclk_close"
# The countdown tracks the window bound through the third cycle after a re-phase; the cases
# sweep the offsets up to the first cycle after that.
TRACKED_FROM = 4
STEPS = ("step_1", "step_half_w", "step_w")


def close_tests(glitch_len: int) -> tuple[str, ...]:
    """The cocotb tests of cocotb_wclk_close at a GLITCH_LEN: the offsets that the filter
    allows up to TRACKED_FROM (at least the two nearest, from 2 * GLITCH_LEN), after an
    accepted edge each with three period steps, a step where W does not change and two late
    next edges; after the lock edge each with a step of 1, and one where W does not change."""
    nearest = 2 * glitch_len
    offsets = sorted({nearest, nearest + 1, *range(nearest, TRACKED_FROM + 1)})
    names = [f"offset_{offset}_{step}" for offset in offsets for step in STEPS]
    names += [f"offset_{nearest}_step_1_same_w", f"offset_{nearest}_step_1_late", f"offset_{offsets[-1]}_step_1_late"]
    # The names of the lock-edge cases end in lock_edge: none is the end of another name, which
    # a test run alone by its name would also match.
    names += [f"offset_{offset}_step_1_lock_edge" for offset in offsets]
    names += [f"offset_{nearest}_step_1_same_w_lock_edge"]
    return tuple(names)


def raise_tests(accepted_offsets: tuple[int, ...], lock_offsets: tuple[int, ...]) -> tuple[str, ...]:
    """The cocotb tests of cocotb_wclk_close whose reference raises W (a climb of the average
    across a whole clock where W steps up): after an accepted edge and after the lock edge, each
    at the offsets given."""
    names = [f"offset_{offset}_raise_w" for offset in accepted_offsets]
    names += [f"offset_{offset}_raise_w_lock_edge" for offset in lock_offsets]
    return tuple(names)


GLITCH_1 = "clk_50m_nominal_8k_glitch_1_lock_255_loss_4"
# GLITCH_LEN 1 with LOSS_COUNT 1: a spurious edge two or three clocks after the reference loses
# the lock there. At 300 MHz and 48 kHz nominal, the other parameters at their defaults, W steps
# from 51 to 50 at the lock period of 6272 clocks, as at the defaults; at 50 MHz with 8 kHz
# nominal and TOLERANCE 1 W is 3 or 2 clocks, so that one clock is a third of it.
LOSS_1 = "glitch_1_loss_1"
LOSS_1_TOL_1 = "clk_50m_nominal_8k_tol_1_glitch_1_loss_1"
# The cases whose reference raises W: at LOSS_COUNT 1, where the spurious edge loses the lock,
# after an accepted edge with that edge two and three clocks after it (within the three cycles
# where the countdown tracks the bound) and four (the first cycle after them), and after the
# lock edge two and three; at LOSS_COUNT 4 and at the defaults, where it disturbs the period,
# after an accepted edge at the nearest offset, and at the defaults after the lock edge too (the
# 50 MHz set's lock edge comes after 256 periods).
LOSS_1_RAISES = raise_tests((2, 3, 4), (2, 3))
PARAM_SETS = {
    GLITCH_1: (
        Params(clk_freq_hz=50_000_000, nominal_rate_hz=8_000, glitch_len=1, lock_count=255, loss_count=4),
        close_tests(1) + raise_tests((2,), ()),
    ),
    "defaults": (Params(), close_tests(4) + raise_tests((8,), (8,))),
    LOSS_1: (Params(glitch_len=1, loss_count=1), close_tests(1) + LOSS_1_RAISES),
    LOSS_1_TOL_1: (
        Params(clk_freq_hz=50_000_000, nominal_rate_hz=8_000, tolerance=1, glitch_len=1, loss_count=1),
        close_tests(1) + LOSS_1_RAISES,
    ),
}
# The seed of the random initial state: on the builds of test_wclk_lock another one than its
# runs start from.
SEEDS = {GLITCH_1: 5, "defaults": 5, LOSS_1: 1, LOSS_1_TOL_1: 1}

# Known design failures, (parameter set, cocotb test): reason. Each stays in the suite as a
# strict xfail until the design is fixed.
KNOWN_FAILURES: dict[tuple[str, str], str] = {}


@pytest.mark.parametrize("set_name, tests", grouped_cases(PARAM_SETS, KNOWN_FAILURES))
def test_wclk_close(set_name, tests):
    run_wclk_tests(TEST_MODULE, PARAM_SETS[set_name][0], tests, seed=SEEDS[set_name])
