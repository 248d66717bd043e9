#!/usr/bin/env bash
# Code and functional coverage per block: runs each block's test suite in coverage mode,
# merges the block's data and writes its report (tb/common/coverage_report.py); ends with
# "coverage: passed" or "coverage: FAILED" and the blocks that failed.
# Arguments: the blocks (default every block); --report-only merges and reports the data
# of the last run again.
set -u -o pipefail

repo=$(cd "$(dirname "${BASH_SOURCE[0]}")/../.." && pwd)
cd "$repo" || exit 1
build=${BUILD:-build}
jobs=${JOBS:-2}
python=${PYTHON:-python3}
# The simulation runner's build root; each block's coverage builds and data go to a
# folder of their own under it, so that the data of one block is never merged into another's.
sim_root=${SS_BUILD_DIR:-$build/sim}
report_root=$build/coverage_report

report_only=0
blocks=()
for arg in "$@"; do
  if [ "$arg" = --report-only ]; then
    report_only=1
  else
    blocks+=("$arg")
  fi
done
if [ ${#blocks[@]} -eq 0 ]; then
  for list in rtl/*/*.f; do
    block=$(basename "$(dirname "$list")")
    if [ "$list" = "rtl/$block/$block.f" ]; then
      blocks+=("$block")
    fi
  done
fi

# Verilator's runtime objects are the same in every build: ccache compiles them once.
OBJCACHE=$(command -v ccache || true)
export OBJCACHE
mkdir -p "$build"
CCACHE_DIR=${CCACHE_DIR:-$(cd "$build" && pwd)/ccache}
export CCACHE_DIR

failed=()
summary=()
for block in "${blocks[@]}"; do
  export SS_BUILD_DIR=$sim_root/$block
  data_dir=$SS_BUILD_DIR/coverage
  out_dir=$report_root/$block
  problems=()
  if [ ! -f "rtl/$block/$block.f" ]; then
    echo "coverage: $block: not a block (no rtl/$block/$block.f)"
    failed+=("$block")
    continue
  fi
  mkdir -p "$out_dir"

  wall=""
  if [ $report_only -eq 0 ]; then
    rm -rf "${data_dir:?}" "${out_dir:?}"/*
    # The block's suite: tb/<block>/test_*.py (its subfolders hold other flows).
    tests=(tb/"$block"/test_*.py)
    echo "coverage: $block: pytest -n $jobs ${tests[*]} (log in $out_dir/pytest.log)"
    start=$SECONDS
    SS_COVERAGE=1 "$python" -m pytest -p no:cacheprovider -n "$jobs" --dist load \
      --junitxml="$out_dir/test-results.xml" "${tests[@]}" >"$out_dir/pytest.log" 2>&1
    pytest_status=$?
    elapsed=$((SECONDS - start))
    wall=$(printf '%d min %02d s' $((elapsed / 60)) $((elapsed % 60)))
    echo "coverage: $block: $(tail -n 1 "$out_dir/pytest.log") (wall time $wall)"
    if [ $pytest_status -ne 0 ]; then
      grep -E '^(FAILED|ERROR) ' "$out_dir/pytest.log"
      problems+=("pytest ended with status $pytest_status")
    fi
  fi

  shopt -s nullglob
  data_files=("$data_dir"/*.dat)
  shopt -u nullglob
  rm -f "$out_dir/merged.dat"
  rm -rf "$out_dir/annotated"
  if [ ${#data_files[@]} -eq 0 ]; then
    problems+=("no coverage data in $data_dir")
  else
    echo "coverage: $block: merging ${#data_files[@]} data files into $out_dir/merged.dat"
    if ! verilator_coverage --write "$out_dir/merged.dat" "${data_files[@]}" ||
      ! verilator_coverage --annotate "$out_dir/annotated" --annotate-all "$out_dir/merged.dat" >/dev/null; then
      problems+=("verilator_coverage failed")
    fi
  fi
  # The report checks the runs' list and data files too, so it runs even without data.
  "$python" tb/common/coverage_report.py "$block" --merged "$out_dir/merged.dat" --data-dir "$data_dir" \
    --report "$out_dir/coverage_report.txt"
  report_status=$?
  if [ $report_status -eq 1 ]; then
    problems+=("below the target or incomplete: the report's findings above")
  elif [ $report_status -ne 0 ]; then
    problems+=("the report ended with status $report_status")
  fi

  if [ ${#problems[@]} -ne 0 ]; then
    printf "coverage: $block: %s\n" "${problems[@]}"
    failed+=("$block")
    verdict=FAILED
  else
    verdict=passed
  fi
  echo "coverage: $block: report in $out_dir/coverage_report.txt, annotated sources in $out_dir/annotated"
  summary+=("$block: $verdict${wall:+, suite in $wall}")
done

printf 'coverage: %s\n' "${summary[@]}"
if [ ${#failed[@]} -ne 0 ]; then
  echo "coverage: FAILED: ${failed[*]}"
  exit 1
fi
echo "coverage: passed"
