"""pytest runners of the wclk_lock tests of a loss, a re-acquisition and a lock edge within one
flywheel interval (cocotb_wclk_relock), at the defaults, at the 600 MHz set of LOSS_COUNT 16 and
at the 44.1 kHz set of LOSS_COUNT 1, LOCK_COUNT 1 and W 8, on the builds of test_wclk_lock.
"""

import pytest

from sim_runner import grouped_cases
from wclk_env import run_wclk_tests
from wclk_model import Params

TEST_MODULE = "cocotb_wclk_relock"

CLK_600M = "clk_600m_period_w_17_nominal_192k_tol_128_loss_16"
NOMINAL_44K1 = "nominal_44k1_lock_1_loss_1_tol_1_glitch_16"
PARAM_SETS = {
    "defaults": (
        Params(),
        (
            "relock_start_522",
            "relock_p_int_plus_1",
            "relock_p_int_plus_2",
            "relock_close_minus_1",
            "relock_on_close",
            "relock_close_plus_3",
            "relock_start_300",
        ),
    ),
    # LOSS_COUNT + LOCK_COUNT + 1 = 25 fast periods (13,050 clocks) from the first bad edge to the
    # lock edge already exceed P_int + 1 = 12,501: no lock edge at P_int + 1 or 2 here.
    CLK_600M: (
        Params(clk_freq_hz=600_000_000, period_w=17, nominal_rate_hz=192_000, tolerance=128, loss_count=16),
        ("relock_start_522", "relock_close_minus_1", "relock_on_close", "relock_close_plus_3", "relock_start_300"),
    ),
    # A_int + W is 6258 here, 7 clocks beyond P_int + 1; with the fast clock's first edge 300 or
    # 522 clocks after the last accepted edge the lock edge comes long before P_int + 1.
    NOMINAL_44K1: (
        Params(nominal_rate_hz=44_100, lock_count=1, loss_count=1, tolerance=1, glitch_len=16),
        (
            "relock_p_int_plus_1",
            "relock_p_int_plus_2",
            "relock_close_minus_1",
            "relock_on_close",
            "relock_close_plus_3",
        ),
    ),
}
# The seed of the random initial state: another one than the other runs on the same build
# start from.
SEEDS = {"defaults": 4, CLK_600M: 2, NOMINAL_44K1: 3}

# Known design failures, (parameter set, cocotb test): reason. Each stays in the suite as a
# strict xfail until the design is fixed.
KNOWN_FAILURES: dict[tuple[str, str], str] = {}


@pytest.mark.parametrize("set_name, tests", grouped_cases(PARAM_SETS, KNOWN_FAILURES))
def test_wclk_relock(set_name, tests):
    run_wclk_tests(TEST_MODULE, PARAM_SETS[set_name][0], tests, seed=SEEDS[set_name])
