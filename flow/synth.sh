#!/usr/bin/env bash
# Synthesizes every block's tops for ASAP7 with the OpenROAD flow scripts at
# each parameter set and times each netlist with OpenSTA at the slow corner
# (WC). Fails on negative setup slack and on any missing netlist, report or
# figure. Arguments, if any, name the runs to make (default: all).
set -euo pipefail

flow_root=$(cd "$(dirname "${BASH_SOURCE[0]}")" && pwd)
repo=$(cd "$flow_root/.." && pwd)
flow_home=${FLOW_HOME:-/opt/orfs/flow}
# The flow runs in its own directory: every path handed to it is absolute.
work_home=$(realpath -m "${SYNTH_WORK_HOME:-$repo/build/synth}")

# Yosys's ABC hangs with a long TMPDIR and with TERM unset.
export TMPDIR=/tmp
export TERM=${TERM:-dumb}

# The runs: flow/runs.sh gives each one's block (flow/<block>/config.mk), top and
# parameters.
source "$flow_root/runs.sh"
all_runs=(snap_select_default snap_select_w32_l256 tdm_rx_default tdm_rx_wide tdm_tx_default
  tdm_tx_wide wclk_lock_default wclk_lock_wide)
# Figures that every timing report of a top must give besides the overall
# worst slack, one line each (sta_report.tcl defines them).
declare -A top_sections=(
  [snap_select]="stage_a stage_a_pins stage_a_regs stage_b out_pcm xfade_ctrl"
)
variants=("${@:-${all_runs[@]}}")
for variant in "${variants[@]}"; do
  if ! run_listed "$variant" "${all_runs[@]}"; then
    echo "synth: no run named $variant (runs: ${all_runs[*]})"
    exit 1
  fi
done

# The flow's make must not inherit the settings of a calling make.
unset MAKEFLAGS MFLAGS MAKELEVEL

# orfs RUN ARGS...: the flow's make for one run.
orfs() {
  local variant=$1
  shift
  make --no-print-directory -C "$flow_home" \
    DESIGN_CONFIG="$flow_root/${run_block[$variant]}/config.mk" \
    WORK_HOME="$work_home" DESIGN_NAME="${run_top[$variant]}" FLOW_VARIANT="$variant" "$@"
}

orfs_var() {
  orfs "$1" "print-$2" | sed -n "s/^$2: //p"
}

mkdir -p "$work_home"
start_time=$SECONDS

# Every run synthesizes at once; each takes minutes.
declare -A synth_pid
for variant in "${variants[@]}"; do
  orfs "$variant" VERILOG_TOP_PARAMS="${top_params[$variant]:-}" synth \
    > "$work_home/synth_$variant.log" 2>&1 &
  synth_pid[$variant]=$!
done

status=0
summary=()
for variant in "${variants[@]}"; do
  if ! wait "${synth_pid[$variant]}"; then
    echo "synth $variant: FAILED, see $work_home/synth_$variant.log"
    tail -n 20 "$work_home/synth_$variant.log"
    status=1
    summary+=("$variant: synthesis failed")
    continue
  fi
  results_dir=$(orfs_var "$variant" RESULTS_DIR)
  reports_dir=$(orfs_var "$variant" REPORTS_DIR)
  netlist="$results_dir/1_2_yosys.v"
  stat_report="$reports_dir/synth_stat.txt"
  timing_report="$work_home/timing_$variant.txt"
  missing=0
  for needed in "$netlist" "$stat_report"; do
    if [[ ! -s $needed ]]; then
      echo "synth $variant: missing $needed"
      missing=1
    fi
  done
  if ((missing)); then
    status=1
    summary+=("$variant: netlist or statistics missing")
    continue
  fi

  design=${run_top[$variant]}
  sections=(${top_sections[$design]:-})
  echo "=== $variant ($design, ${top_params[$variant]:-defaults}): OpenSTA at WC"
  sta_status=0
  STA_LIB_FILES="$(orfs_var "$variant" WC_LIB_FILES)" \
    STA_NETLIST="$netlist" \
    STA_TOP="$design" \
    STA_SDC="$flow_root/${run_block[$variant]}/constraint.sdc" \
    sta -no_splash -exit "$flow_root/sta_report.tcl" > "$timing_report" 2>&1 || sta_status=$?
  figures=$(sed -n '/^=== summary/,$p' "$timing_report")
  # The whole block's area: the "top module" line of hierarchical statistics,
  # else the one module of a flat netlist.
  area=$(sed -En "s/^ *Chip area for top module '\\\\$design': *([0-9.]+)$/\1/p" "$stat_report")
  area=${area:-$(sed -En "s/^ *Chip area for module '\\\\$design': *([0-9.]+)$/\1/p" "$stat_report")}
  printf '%s\n' "$figures" | tail -n +2
  echo "chip area (yosys stat): ${area:-missing} um^2"
  echo "full report: $timing_report"

  # Every figure must be there and be a number; a report that cannot be read fails.
  number='-?[0-9]+\.[0-9]'
  unparsed=()
  grep -Eq "^worst setup slack: $number ps$" <<< "$figures" || unparsed+=(overall)
  for section in "${sections[@]}"; do
    grep -Eq "^worst setup slack $section: $number ps " <<< "$figures" || unparsed+=("$section")
  done
  grep -Eq '^cells: [0-9]+ ' <<< "$figures" || unparsed+=(cells)
  [[ -n $area ]] || unparsed+=(area)
  if ((sta_status != 0)) || ((${#unparsed[@]} > 0)); then
    status=1
    echo "synth $variant: FAILED (OpenSTA exit $sta_status${unparsed:+, missing: ${unparsed[*]}})"
  fi
  figure_line=$(grep -E '^(worst setup slack|cells)' <<< "$figures" \
    | sed -e 's/^worst setup slack/slack/' -e 's/ (.*//' | paste -sd ';' -) || true
  summary+=("$variant: ${figure_line:-no figures}; area ${area:-missing} um^2")
done

echo "=== synth summary (ASAP7, WC, 3333 ps, $((SECONDS - start_time)) s)"
printf '%s\n' "${summary[@]}"
if ((status != 0)); then
  echo "synth: FAILED"
else
  echo "synth: passed"
fi
exit $status
