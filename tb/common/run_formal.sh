#!/usr/bin/env bash
# Runs every SymbiYosys proof of the formal folders given as arguments, each
# task in its own folder under $BUILD/formal/<block>, prints one line per
# proof and the overall verdict; fails when no proof ran.
set -u -o pipefail

if [ $# -eq 0 ]; then
  echo "usage: run_formal.sh FORMAL_DIR..." >&2
  exit 2
fi

build=${BUILD:-build}
mkdir -p "$build/formal"
work_base=$(cd "$build/formal" && pwd)

# The value of one [options] key of a task's configuration.
option_of() {
  awk -v key="$2" '/^\[/ { section = $0; next } section == "[options]" && $1 == key { print $2 }' <<<"$1"
}

start_dir=$(pwd)
failed=0
total=0
printf '%-34s %-8s %-16s %-22s %s\n' proof result engine kind seconds
for dir in "$@"; do
  cd "$start_dir" || exit 1
  if ! formal_dir=$(cd "$dir" 2>/dev/null && pwd); then
    echo "$dir: no such folder"
    total=$((total + 1))
    failed=$((failed + 1))
    continue
  fi
  # The folder tb/<block>/formal names the block.
  block=$(basename "$(dirname "$formal_dir")")
  work_root=$work_base/$block
  mkdir -p "$work_root"
  # The .sby files name their sources relative to their own folder.
  cd "$formal_dir" || exit 1
  for sby_file in *.sby; do
    [ -e "$sby_file" ] || continue
    stem=${sby_file%.sby}
    mapfile -t tasks < <(sby --dumptasks "$sby_file")
    if [ ${#tasks[@]} -eq 0 ]; then
      tasks=("")
    fi
    for task in "${tasks[@]}"; do
      name=$stem${task:+_$task}
      total=$((total + 1))
      work_dir=$work_root/$name
      config=$(sby --dumpcfg "$sby_file" ${task:+"$task"})
      mode=$(option_of "$config" mode)
      depth=$(option_of "$config" depth)
      engine=$(awk '/^\[/ { section = $0; next } section == "[engines]" && NF { print; exit }' <<<"$config")
      started=$(date +%s.%N)
      sby -f -d "$work_dir" "$sby_file" ${task:+"$task"} >"$work_root/$name.log" 2>&1
      seconds=$(awk -v start="$started" -v stop="$(date +%s.%N)" 'BEGIN { printf "%.1f", stop - start }')
      result=MISSING
      if [ -s "$work_dir/status" ]; then
        result=$(awk 'NR == 1 { print $1 }' "$work_dir/status")
      fi
      case $mode in
        prove)
          if [ "${engine%% *}" = abc ]; then
            kind="unbounded"
          else
            kind="k-induction, k=${depth:-20}"
          fi
          ;;
        bmc) kind="bounded, depth ${depth:-20}" ;;
        cover) kind="cover, depth ${depth:-20}" ;;
        *) kind="mode ${mode:-unknown}" ;;
      esac
      # A proof by k-induction passes only with both base case and induction step.
      if [ "$result" = PASS ] && [ "$mode" = prove ] && [ "${engine%% *}" = smtbmc ] &&
        ! grep -q 'successful proof by k-induction' "$work_root/$name.log"; then
        result=UNPROVEN
      fi
      printf '%-34s %-8s %-16s %-22s %s\n' "$name" "$result" "$engine" "$kind" "$seconds"
      if [ "$result" != PASS ]; then
        failed=$((failed + 1))
        grep -E 'failed assertion|Unreached cover|ERROR' "$work_root/$name.log" | head -n 5
      fi
    done
  done
done

if [ $total -eq 0 ] || [ $failed -ne 0 ]; then
  echo "formal: FAILED, $failed of $total proofs"
  exit 1
fi
echo "formal: passed"
