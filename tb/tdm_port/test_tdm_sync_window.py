"""pytest runner of the capture-window tests (cocotb_tdm_sync_window): the loop wrapper
(one tdm_tx and one tdm_rx) at the default parameters, built with the testbench model of
sync_2ff that takes input changes one clock late at random in place of the RTL one, on two
seeds (the window's LFSR follows the run's seed), with every bound checker."""

import json

import pytest

from sim_runner import REPO, design_sources, grouped_cases, run_cocotb, tb_dir

BLOCK = "tdm_port"
TEST_MODULE = "cocotb_tdm_sync_window"
TOPLEVEL = "tb_tdm_loopback"
PARAMS_ENV = "TDM_HDL_PARAMS"
PARAMETERS = {"N_CH": 8, "SAMPLE_W": 24}
RTL_SYNC = REPO / "rtl" / "common" / "sync_2ff.sv"
WINDOW_SYNC = tb_dir(BLOCK) / "models" / "sync_2ff_window.sv"

ALL = ("window_loop_fast", "window_loop_slow", "window_rx_pins")


def window_sources() -> list:
    sources = [WINDOW_SYNC if path == RTL_SYNC else path for path in design_sources(BLOCK)]
    assert WINDOW_SYNC in sources, "the design's file list has no sync_2ff to replace"
    return sources + [tb_dir(BLOCK) / f"{TOPLEVEL}.sv"]


SEEDS = (1, 2)
PARAM_SETS = {f"seed_{seed}": (seed, ALL) for seed in SEEDS}


@pytest.mark.parametrize("set_name, tests", grouped_cases(PARAM_SETS, {}))
def test_tdm_sync_window(set_name, tests):
    seed, _ = PARAM_SETS[set_name]
    run_cocotb(
        BLOCK,
        TOPLEVEL,
        TEST_MODULE,
        parameters=PARAMETERS,
        sources=window_sources(),
        extra_env={PARAMS_ENV: json.dumps(PARAMETERS)},
        testcases=tests,
        seed=seed,
    )
