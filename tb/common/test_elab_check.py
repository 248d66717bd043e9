"""The elaboration check (flow/elab_check.sh, which make elab runs on every top): each
deliberately faulty design of tests/cases/elab must fail with the finding it is made for,
and clean units of the project must pass."""

import os
import re
import shutil
import subprocess

import pytest

from sim_runner import REPO, build_root, unit_sources

SCRIPT = REPO / "flow" / "elab_check.sh"
CASES = REPO / "tests" / "cases" / "elab"
TIMEOUT_S = 60
# The closing line of a failed check, and the note after a finding read from the netlist.
FAILED_LINE = re.compile(r"^elab: FAILED at (\S+) (\S+): (.*)$")
NETLIST_NOTE = " (the nets above are tied to x or z)"

# top: (the other case files it instantiates, the finding, a net the output must name or None)
FAULTY = {
    "elab_latch": ((), "latch", None),
    "elab_comb_loop": ((), "combinational loop", "loop_a"),
    "elab_undriven_used": ((), "undriven net", r"\offset 8'x"),
    "elab_undriven_used_net": ((), "undriven net", "offset"),
    "elab_undriven_unused": ((), "undriven net", r"\spare 8'x"),
    "elab_undriven_unused_net": ((), "undriven net", r"\spare 8'x"),
    "elab_open_input": (("elab_spare_input",), "undriven net", r"\u_spare_input.spare_in 8'x"),
    "elab_multi_driven": ((), "multiply driven net", "data_out"),
    "elab_tristate": ((), "tristate net", None),
    "elab_async_reset": ((), "asynchronous set, reset or load", None),
}

# Clean designs: (top, parameter set, sources, a line the netlist must hold or None). At
# WIDTH=4 the synchronizer's input is 4 bits wide: the parameter set reaches the design.
# The crossfade control has functions declared in the module, whose formal arguments
# read_slang leaves as wires that nothing drives or reads: no undriven nets.
SYNC_2FF = [REPO / "rtl" / "common" / "sync_2ff.sv"]
CLEAN = [
    pytest.param("sync_2ff", "", SYNC_2FF, None, id="sync_2ff_defaults"),
    pytest.param("sync_2ff", "WIDTH=4", SYNC_2FF, r"^  wire width 4 input \d+ \\async_in$", id="sync_2ff_width_4"),
    pytest.param(
        "tb_ss_xfade_ctrl",
        "N_OUTPUTS=4,XFADE_LEN=4",
        unit_sources("snap_select", "ss_xfade_ctrl") + [REPO / "tb" / "snap_select" / "tb_ss_xfade_ctrl.sv"],
        r"^  wire width 2 \\u_xfade_ctrl\.other_rank\.slot$",
        id="tb_ss_xfade_ctrl",
    ),
]


def run_check(top: str, param_set: str, sources) -> subprocess.CompletedProcess:
    assert shutil.which("yosys"), "yosys is not on PATH"
    out_dir = build_root() / "elab_check"
    return subprocess.run(
        ["bash", str(SCRIPT), top, param_set, *[str(path) for path in sources]],
        cwd=REPO,
        env={**os.environ, "ELAB_DIR": str(out_dir)},
        capture_output=True,
        text=True,
        timeout=TIMEOUT_S,
        check=False,
    )


def test_every_case_is_run():
    """Every file of tests/cases/elab is a faulty top here or a unit one of them instantiates."""
    listed = set(FAULTY) | {name for others, _, _ in FAULTY.values() for name in others}
    present = {path.stem for path in CASES.glob("*.sv")}
    assert present == listed, f"not run: {sorted(present - listed)}; missing: {sorted(listed - present)}"


@pytest.mark.parametrize("top", FAULTY)
def test_elab_check_faulty(top):
    others, finding, net = FAULTY[top]
    sources = [CASES / f"{name}.sv" for name in others] + [CASES / f"{top}.sv"]
    result = run_check(top, "", sources)
    output = result.stdout + result.stderr
    assert result.returncode == 1, f"{top}: exit {result.returncode}, expected a failed check:\n{output[-3000:]}"
    last = result.stdout.rstrip("\n").splitlines()[-1]
    match = FAILED_LINE.match(last)
    assert match, f"{top}: the last line is not a failed check: {last!r}\n{output[-3000:]}"
    assert match.group(1, 2) == (top, "defaults"), f"{top}: the check names another run: {last!r}"
    assert match.group(3).removesuffix(NETLIST_NOTE) == finding, f"{top}: expected {finding!r}, got {last!r}"
    if net is not None:
        assert net in output, f"{top}: the output does not name {net!r}:\n{output[-3000:]}"


@pytest.mark.parametrize("top, param_set, sources, netlist_line", CLEAN)
def test_elab_check_clean(top, param_set, sources, netlist_line):
    result = run_check(top, param_set, sources)
    output = result.stdout + result.stderr
    set_name = param_set or "defaults"
    assert result.returncode == 0, f"{top} {set_name}: the check failed:\n{output[-3000:]}"
    assert result.stdout == f"yosys read_slang: {top} {set_name}\n", output
    if netlist_line is not None:
        stem = f"{top}.{set_name.replace(',', '_').replace('=', '_')}"
        netlist = (build_root() / "elab_check" / f"{stem}.il").read_text()
        assert re.search(netlist_line, netlist, re.MULTILINE), f"{top} {set_name}: no line {netlist_line!r}"
