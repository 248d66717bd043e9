#!/usr/bin/env bash
# Lays out a block's top for ASAP7 with the OpenROAD flow scripts, synthesis
# through the final report, one run at a time, and checks each layout with
# pnr_report.tcl. Records the flow's peak memory and wall time. Arguments, if
# any, name the runs to make (default: snap_select_default). The flow's files
# go to PNR_WORK_HOME (default build/pnr).
set -euo pipefail

flow_root=$(cd "$(dirname "${BASH_SOURCE[0]}")" && pwd)
flow_home=${FLOW_HOME:-/opt/orfs/flow}
work_home=$(realpath -m "${PNR_WORK_HOME:-$flow_root/../build/pnr}")
# Threads of each OpenROAD step; detailed route's memory grows with them.
num_cores=${PNR_NUM_CORES:-3}
# A run whose synthesized netlist has more cells than this stops before the
# floorplan (0: no limit).
max_cells=${PNR_MAX_CELLS:-0}
# Each run starts from nothing, so that its memory and time are those of the
# whole flow; PNR_RESUME=1 goes on from the steps already made instead (the
# figures then cover only the steps run).
resume=${PNR_RESUME:-0}

# Yosys's ABC hangs with a long TMPDIR and with TERM unset.
export TMPDIR=/tmp
export TERM=${TERM:-dumb}

# The runs: flow/runs.sh gives each one's block (the design config
# flow/<block>/pnr.mk), top and parameters. The tops of tdm_port and wclk_lock
# are about 2,000 cells each.
source "$flow_root/runs.sh"
all_runs=(snap_select_default snap_select_two snap_select_small tdm_rx_default tdm_tx_default
  wclk_lock_default)
# The net whose buffer tree pnr_report.tcl traces in each block (its
# PNR_FANOUT; the report says which): snap_select's sample_tick input, which
# enables every mix channel and crossfade control; in tdm_port the widest net
# that the BCLK edge detector drives within the clock, a strobe of BCLK's
# edges that loads or clears a whole frame's registers; in wclk_lock the tick
# register's output, which drives only its port: the out path of sample_tick.
declare -A block_fanout=(
  [snap_select]="input_port sample_tick"
  [tdm_port]="strobe {BCLK strobe} u_frontend.bclk_sync u_frontend.bclk_prev_q"
  [wclk_lock]="register_output sample_tick"
)
runs=("${@:-snap_select_default}")
for run in "${runs[@]}"; do
  if ! run_listed "$run" "${all_runs[@]}"; then
    echo "pnr: no run named $run (runs: ${all_runs[*]})"
    exit 1
  fi
done

# The flow's make must not inherit the settings of a calling make.
unset MAKEFLAGS MFLAGS MAKELEVEL

# orfs_command RUN: the flow's make for one run, into the array orfs_make.
# The top goes to the flow in DESIGN_NAME through the environment (each
# config.mk sets it with ?=), so that a block's own top needs no argument.
orfs_command() {
  export DESIGN_NAME=${run_top[$1]}
  orfs_make=(make --no-print-directory -C "$flow_home"
    DESIGN_CONFIG="$flow_root/${run_block[$1]}/pnr.mk"
    WORK_HOME="$work_home" FLOW_VARIANT="$1" NUM_CORES="$num_cores"
    VERILOG_TOP_PARAMS="${top_params[$1]}")
}

# orfs RUN ARGS...: runs the flow's make for one run.
orfs() {
  orfs_command "$1"
  shift
  "${orfs_make[@]}" "$@"
}

orfs_var() {
  orfs "$1" "print-$2" | sed -n "s/^$2: //p"
}

# peak_mb FILE: the largest resident set of any process under one
# /usr/bin/time -v (the largest flow step, not their sum).
peak_mb() {
  local kbytes
  kbytes=$(sed -En 's/^\s*Maximum resident set size \(kbytes\): ([0-9]+)$/\1/p' "$1" 2> /dev/null)
  [[ -n $kbytes ]] && echo $((kbytes / 1024))
}

mkdir -p "$work_home"
status=0
summary=()
for run in "${runs[@]}"; do
  echo "=== $run (${run_top[$run]}, ${top_params[$run]:-defaults}): ASAP7, $num_cores threads"
  flow_log="$work_home/pnr_$run.log"
  : > "$flow_log"
  report="$work_home/report_$run.txt"
  results_dir=$(orfs_var "$run" RESULTS_DIR)
  reports_dir=$(orfs_var "$run" REPORTS_DIR)
  log_dir=$(orfs_var "$run" LOG_DIR)
  if ((!resume)); then
    for run_dir in "$results_dir" "$reports_dir" "$log_dir" "$(orfs_var "$run" OBJECTS_DIR)"; do
      # Only the run's own folders under the work home.
      if [[ $run_dir == "$work_home"/*/"$run" ]]; then
        rm -rf "$run_dir"
      fi
    done
  fi
  start_time=$SECONDS

  # Synthesis first, so that a netlist over the cell limit is not laid out.
  flow_status=0
  orfs_command "$run"
  /usr/bin/time -v -o "$work_home/time_${run}_synth.txt" "${orfs_make[@]}" synth \
    >> "$flow_log" 2>&1 || flow_status=$?
  cells=$(sed -En 's/^ +([0-9]+) +[0-9.eE+]+ +cells$/\1/p' "$reports_dir/synth_stat.txt" \
    2> /dev/null | tail -n 1) || true
  if ((flow_status != 0)) || [[ -z $cells ]]; then
    echo "pnr $run: FAILED in synthesis, see $flow_log"
    tail -n 20 "$flow_log"
    status=1
    summary+=("$run: synthesis failed")
    continue
  fi
  # Detailed route, the largest step, needs some 0.2 to 0.3 MB a cell.
  available_mb=$(($(sed -En 's/^MemAvailable: +([0-9]+) kB$/\1/p' /proc/meminfo) / 1024))
  echo "synthesized: $cells cells; $((available_mb / 1024)) GB of memory available"
  if ((max_cells > 0 && cells > max_cells)); then
    echo "pnr $run: FAILED, $cells cells after synthesis, more than PNR_MAX_CELLS=$max_cells"
    status=1
    summary+=("$run: $cells cells, not laid out")
    continue
  fi

  /usr/bin/time -v -o "$work_home/time_$run.txt" "${orfs_make[@]}" finish \
    >> "$flow_log" 2>&1 || flow_status=$?
  wall_time=$((SECONDS - start_time))
  synth_peak=$(peak_mb "$work_home/time_${run}_synth.txt") || true
  layout_peak=$(peak_mb "$work_home/time_$run.txt") || true
  if ((flow_status != 0)); then
    echo "pnr $run: the flow FAILED (exit $flow_status), see $flow_log"
    tail -n 20 "$flow_log"
  fi

  # The flow's own record of each step: wall time and peak memory.
  echo "--- flow steps: elapsed seconds, peak memory MB"
  orfs "$run" elapsed 2> /dev/null | grep -E '^[0-9]' || true

  report_status=0
  openroad_exe=$(orfs_var "$run" OPENROAD_EXE)
  PNR_RESULTS_DIR="$results_dir" PNR_REPORTS_DIR="$reports_dir" PNR_LOG_DIR="$log_dir" \
    PNR_TOP="${run_top[$run]}" PNR_FANOUT="${block_fanout[${run_block[$run]}]}" \
    PNR_WC_LIB_FILES="$(orfs_var "$run" WC_LIB_FILES)" \
    PNR_BC_LIB_FILES="$(orfs_var "$run" BC_LIB_FILES)" \
    "$openroad_exe" -no_splash -no_init -threads "$num_cores" -exit "$flow_root/pnr_report.tcl" \
    > "$report" 2>&1 || report_status=$?
  sed -n '/^=== summary/,$p' "$report" | tail -n +2
  echo "flow peak memory: synthesis ${synth_peak:-missing} MB," \
    "layout ${layout_peak:-missing} MB (the largest single step)"
  printf 'flow wall time: %d s (%dh%02dm), synthesis included\n' "$wall_time" \
    $((wall_time / 3600)) $((wall_time % 3600 / 60))
  echo "full report: $report"
  if ((flow_status != 0)) || ((report_status != 0)) || [[ -z $layout_peak ]]; then
    status=1
    summary+=("$run: FAILED (flow exit $flow_status, report exit $report_status)")
  else
    summary+=("$run: passed; $cells cells synthesized, peak ${layout_peak} MB, ${wall_time} s")
  fi
done

echo "=== pnr summary (ASAP7, setup and hold at WC and BC, 3333 ps)"
printf '%s\n' "${summary[@]}"
if ((status != 0)); then
  echo "pnr: FAILED"
else
  echo "pnr: passed"
fi
exit $status
