"""Coverage report of one block from the merged data of its runs: line, branch and toggle
figures per unit of its design, every line and branch point not hit (waived with its reason
or missing), and the bins of the block's cover modules, each of which must be hit.

Exits 0 when the block meets its target, 1 with its findings, 2 on a usage error.
"""

import argparse
import re
import sys
from collections import defaultdict
from dataclasses import dataclass, field
from pathlib import Path

from sim_runner import REPO, read_filelist, rtl_list, tb_dir

TARGET_PERCENT = 95.0
KINDS = ("line", "branch", "toggle")
TARGET_KINDS = ("line", "branch")
# A bin hit by this many runs or fewer is listed with its runs: the tests that reach it.
FEW_RUNS = 3
RUNS_LIST = "runs.txt"

# Verilator's coverage data: a header line, then one point a line, C '<fields>' <count>, the
# fields each \x01<name>\x02<value>.
DATA_HEADER = "# SystemC::Coverage-3"
POINT_LINE = re.compile(r"^C '(.*)' (\d+)$")
REQUIRED_FIELDS = ("f", "l", "t", "o")
USER_MARKER = "\x01t\x02user\x01"
WAIVER_LINE = re.compile(r"^(\S+\.sv):(\d+)\s+(line|branch)\s+(\S+):\s*(\S.*)$")


@dataclass
class Point:
    fields: dict[str, str]
    count: int


@dataclass
class Missed:
    line: int
    kind: str
    point: str
    span: str
    text: str
    reason: str | None


@dataclass
class Report:
    lines: list[str] = field(default_factory=list)
    failures: list[str] = field(default_factory=list)


def read_points(path: Path, marker: str | None = None) -> tuple[list[Point], list[str]]:
    """The points of a coverage data file, or those whose line holds marker, and the errors:
    every line that is neither the header nor a complete point is one."""
    points = []
    errors = []
    for number, line in enumerate(path.read_text(encoding="latin-1").splitlines(), 1):
        if marker is not None and marker not in line:
            continue
        if not line.strip() or line == DATA_HEADER:
            continue
        match = POINT_LINE.match(line)
        fields = {}
        if match:
            items = match.group(1).split("\x01")
            fields = dict(item.split("\x02", 1) for item in items if "\x02" in item)
        if not match or any(name not in fields for name in REQUIRED_FIELDS) or not fields["l"].isdigit():
            errors.append(f"{path.name}:{number}: unparsed line: {line[:120]!r}")
            continue
        points.append(Point(fields, int(match.group(2))))
    return points, errors


def read_waivers(path: Path) -> tuple[dict[tuple[str, int, str, str], str], list[str]]:
    """Waivers as {(file name, line, kind, point): reason} from lines 'file:line kind point: reason'
    (a missing file waives nothing), and the lines that are not waivers."""
    waivers = {}
    errors = []
    if not path.exists():
        return waivers, errors
    for number, text in enumerate(path.read_text().splitlines(), 1):
        text = text.strip()
        if not text or text.startswith("#"):
            continue
        match = WAIVER_LINE.match(text)
        if not match:
            errors.append(f"{path.name}:{number}: not 'file.sv:line kind point: reason': {text}")
            continue
        name, line, kind, point, reason = match.groups()
        waivers[(name, int(line), kind, point)] = reason
    return waivers, errors


def read_runs(data_dir: Path) -> tuple[dict[str, str], list[str]]:
    """The runs' list {data file name: run} that the simulation runner writes, and the
    failures: no run recorded, or a data file due that is missing or empty."""
    runs_list = data_dir / RUNS_LIST
    if not runs_list.exists() or not runs_list.read_text().strip():
        return {}, [f"no coverage run recorded in {runs_list}"]
    run_names = {}
    failures = []
    for number, entry in enumerate(runs_list.read_text().splitlines(), 1):
        if not entry.strip():
            continue
        name, _, run = entry.partition("\t")
        if not name.endswith(".dat"):
            failures.append(f"{RUNS_LIST}:{number}: unparsed line: {entry!r}")
            continue
        run_names[name] = run or name
    for name in sorted(run_names):
        data_file = data_dir / name
        if not data_file.exists() or data_file.stat().st_size == 0:
            failures.append(f"missing data file {data_file}")
    return run_names, failures


class SourceLines:
    """The stripped text of source lines, each file read once."""

    def __init__(self) -> None:
        self.files: dict[str, list[str]] = {}

    def __call__(self, path: str, line: int) -> str:
        if path not in self.files:
            source = Path(path)
            self.files[path] = source.read_text().splitlines() if source.exists() else []
        lines = self.files[path]
        return lines[line - 1].strip() if 0 < line <= len(lines) else "?"


def percent(hit: int, total: int) -> float:
    return 100.0 * hit / total if total else 100.0


def code_report(block: str, units_of: dict[str, str], points: list[Point], waiver_file: Path, report: Report) -> None:
    """The table per unit and the list of points not hit; units_of maps each source path of the
    design to its unit's name."""
    resolved: dict[str, str | None] = {}

    def unit_of(path: str) -> str | None:
        if path not in resolved:
            resolved[path] = units_of.get(str(Path(path).resolve()))
        return resolved[path]

    # One entry per point of the source, whatever the instance or parameter set: a point is hit
    # if any run of any build hit it.
    code: dict[tuple, int] = defaultdict(int)
    spans = {}
    for point in points:
        kind = point.fields["t"]
        if kind in KINDS and unit_of(point.fields["f"]):
            key = (point.fields["f"], int(point.fields["l"]), point.fields.get("n", ""), kind, point.fields["o"])
            code[key] += point.count
            spans[key] = point.fields.get("S", point.fields["l"])

    waivers, waiver_errors = read_waivers(waiver_file)
    used_waivers = set()
    source_line = SourceLines()

    units = sorted(set(units_of.values()))
    totals = {unit: {kind: [0, 0, 0] for kind in KINDS} for unit in units}  # hit, waived, total
    missed: dict[str, list[Missed]] = defaultdict(list)
    for key, count in sorted(code.items(), key=lambda item: (item[0][0], item[0][1], item[0][3])):
        path, line, _, kind, point = key
        unit = unit_of(path)
        entry = totals[unit][kind]
        entry[2] += 1
        if count > 0:
            entry[0] += 1
            continue
        if kind not in TARGET_KINDS:
            continue
        reason = waivers.get((unit, line, kind, point))
        if reason:
            entry[1] += 1
            used_waivers.add((unit, line, kind, point))
        missed[unit].append(Missed(line, kind, point, spans[key], source_line(path, line), reason))

    out = report.lines
    shared = sorted(path for path in units_of if Path(path).parent != REPO / "rtl" / block)
    out.append(f"Code coverage of rtl/{block} (checkers and cover modules excluded), all runs merged")
    if shared:
        names = ", ".join(str(Path(path).relative_to(REPO)) for path in shared)
        out.append(f"with the shared units of its file list: {names}")
    out.append(f"target: {TARGET_PERCENT:.0f} % of line and of branch points per unit, waived points counted as hit")
    out.append("Verilator's points: a line point per block of statements, a branch point per arm of each")
    out.append("if and ?:, a toggle point per bit and direction of each signal up to 256 bits wide.")
    out.append("")
    header = (
        f"{'unit':24} {'line %':>7} {'line hit/total':>15} {'branch %':>9} {'branch hit/total':>17}"
        f" {'toggle %':>9} {'toggle hit/total':>17}  verdict"
    )
    out.append(header)
    out.append("-" * len(header))
    for unit in units:
        cells = []
        verdict = []
        for kind in KINDS:
            hit, waived, total = totals[unit][kind]
            cells.append(f"{percent(hit, total):6.1f}" if total else "   n/a")
            cells.append(f"{hit}/{total}" + (f" +{waived}w" if waived else ""))
            if kind in TARGET_KINDS and total and percent(hit + waived, total) < TARGET_PERCENT:
                verdict.append(f"{kind} below {TARGET_PERCENT:.0f} %")
        if not any(totals[unit][kind][2] for kind in KINDS):
            verdict.append("no coverage data")
        out.append(
            f"{unit:24} {cells[0]:>7} {cells[1]:>15} {cells[2]:>9} {cells[3]:>17} {cells[4]:>9} {cells[5]:>17}  "
            + (", ".join(verdict) if verdict else "ok")
        )
        report.failures += [f"{unit}: {item}" for item in verdict]
    all_totals = {kind: [sum(totals[unit][kind][i] for unit in units) for i in range(3)] for kind in KINDS}
    out.append("-" * len(header))
    out.append(
        f"{'all':24} "
        + " ".join(
            f"{percent(all_totals[kind][0], all_totals[kind][2]):{7 if kind == 'line' else 9}.1f} "
            f"{str(all_totals[kind][0]) + '/' + str(all_totals[kind][2]):>{15 if kind == 'line' else 17}}"
            for kind in KINDS
        )
    )
    out.append(f"('+Nw': points not hit but waived in {waiver_file.name})")
    out.append("")

    out.append("Line and branch points not hit (file:line kind point [lines of the block]: source)")
    if not any(missed.values()):
        out.append("  none")
    for unit in units:
        for item in missed[unit]:
            out.append(f"  {unit}:{item.line} {item.kind} {item.point} [{item.span}]: {item.text}")
            out.append(f"      {'waived: ' + item.reason if item.reason else 'MISSING'}")
    out.append("")

    # Without data every waiver would read as stale: the missing data is the finding then.
    if code:
        for unit, line, kind, point in sorted(set(waivers) - used_waivers):
            report.failures.append(f"stale waiver {unit}:{line} {kind} {point}: no such point left unhit")
    report.failures += waiver_errors


def cover_report(cover_file: Path, points: list[Point], data_dir: Path, run_names: dict[str, str], report: Report) -> None:
    """The bins of one cover module, counts summed over every run, with the runs that hit the
    rarest; every cover of the module must be hit, whether or not a build elaborated it."""
    bins: dict[str, int] = defaultdict(int)
    for point in points:
        if point.fields["t"] == "user" and Path(point.fields["f"]) == cover_file:
            bins[point.fields["o"]] += point.count
    declared = re.findall(r"^\s*(c_\w+)\s*:\s*cover\s+property", cover_file.read_text(), re.MULTILINE)

    bin_runs = defaultdict(set)
    for data_file in sorted(data_dir.glob("*.dat")):
        run_points, errors = read_points(data_file, USER_MARKER)
        report.failures += errors
        for point in run_points:
            if point.count and Path(point.fields["f"]) == cover_file:
                bin_runs[point.fields["o"]].add(run_names.get(data_file.name, data_file.name))

    out = report.lines
    out.append(f"Functional coverage: the covers of {cover_file.name}, counts summed over every run")
    width = max(len(name) for name in declared) if declared else 10
    out.append(f"  {'bin':{width}} hit  count  runs")
    for name in declared:
        count = bins.get(name, 0)
        runs = sorted(bin_runs.get(name, ()))
        out.append(f"  {name:{width}} {'hit ' if count else 'MISS'} {count:6} {len(runs):5}")
        if 0 < len(runs) <= FEW_RUNS:
            out += [f"      {run}" for run in runs]
        if not count:
            report.failures.append(f"bin {name} not hit")
    for name in sorted(set(bins) - set(declared)):
        out.append(f"  {name:{width}} (in the data but not in {cover_file.name})")
    if not declared:
        report.failures.append(f"{cover_file.name} declares no cover property")
    out.append(f"  {sum(1 for name in declared if bins.get(name))} of {len(declared)} bins hit")
    out.append("")


def design_units(block: str) -> dict[str, str]:
    """{resolved source path: unit name} of the block's synthesizable file list, the files of
    rtl/common it lists included; checkers and cover modules are never in it."""
    units = {}
    for path in read_filelist(rtl_list(block)):
        if not path.stem.endswith(("_checker", "_cover")):
            units[str(path.resolve())] = path.name
    return units


def block_report(
    block: str, merged: Path, data_dir: Path, waiver_file: Path, cover_files: list[Path], report_file: Path | None
) -> Report:
    report = Report()
    run_names, run_failures = read_runs(data_dir)
    report.failures += run_failures
    if not merged.exists():
        report.failures.append(f"no merged coverage data {merged}")
        points = []
    else:
        points, errors = read_points(merged)
        report.failures += errors
        if not points:
            report.failures.append(f"no coverage point in {merged}")
    code_report(block, design_units(block), points, waiver_file, report)
    for cover_file in cover_files:
        cover_report(cover_file, points, data_dir, run_names, report)
    if report_file is not None:
        report_file.parent.mkdir(parents=True, exist_ok=True)
        report_file.write_text("\n".join(report.lines) + "\n")
    return report


def parse_args(argv: list[str]) -> argparse.Namespace:
    parser = argparse.ArgumentParser(description=__doc__.split("\n\n")[0])
    parser.add_argument("block", help="the block, a folder of rtl/ with its file list rtl/<block>/<block>.f")
    parser.add_argument("--merged", type=Path, required=True, help="the block's data merged by verilator_coverage")
    parser.add_argument("--data-dir", type=Path, required=True, help="the folder of the runs' data files and runs.txt")
    parser.add_argument("--report", type=Path, help="the report file to write (the report is printed too)")
    parser.add_argument(
        "--waivers", type=Path, help="the waivers of points not hit (default tb/<block>/coverage_waivers.txt)"
    )
    parser.add_argument(
        "--cover", type=Path, action="append", help="a cover module (default every rtl/<block>/*_cover.sv)"
    )
    return parser.parse_args(argv)


def main(argv: list[str]) -> int:
    args = parse_args(argv)
    if not rtl_list(args.block).exists():
        print(f"coverage: {args.block}: no file list {rtl_list(args.block)}", file=sys.stderr)
        return 2
    waiver_file = (args.waivers or tb_dir(args.block) / "coverage_waivers.txt").resolve()
    cover_files = [path.resolve() for path in args.cover or sorted((REPO / "rtl" / args.block).glob("*_cover.sv"))]
    report = block_report(
        args.block, args.merged.resolve(), args.data_dir.resolve(), waiver_file, cover_files, args.report
    )
    print("\n".join(report.lines))
    for failure in report.failures:
        print(f"coverage: {args.block}: {failure}")
    return 1 if report.failures else 0


if __name__ == "__main__":
    sys.exit(main(sys.argv[1:]))
