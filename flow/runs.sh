# The named runs of make synth (flow/synth.sh) and make pnr (flow/pnr.sh), sourced by both:
# each run's block (flow/<block>/), its top module and VERILOG_TOP_PARAMS (a Tcl list of
# parameter and value); parameters not named keep their defaults. Each script lists the runs
# it makes.
# shellcheck shell=bash
declare -A run_top=(
  [snap_select_default]=snap_select
  [snap_select_w32_l256]=snap_select
  [snap_select_two]=snap_select
  [snap_select_small]=snap_select
  [tdm_rx_default]=tdm_rx
  [tdm_rx_wide]=tdm_rx
  [tdm_tx_default]=tdm_tx
  [tdm_tx_wide]=tdm_tx
  [wclk_lock_default]=wclk_lock
  [wclk_lock_wide]=wclk_lock
)
# Each top's block; a run's block is that of its top.
declare -A top_block=(
  [snap_select]=snap_select
  [tdm_rx]=tdm_port
  [tdm_tx]=tdm_port
  [wclk_lock]=wclk_lock
)
declare -A run_block=()
for named_run in "${!run_top[@]}"; do
  run_block[$named_run]=${top_block[${run_top[$named_run]}]}
done
unset named_run
# snap_select_two keeps every default but the number of outputs: two mix channels of the
# full datapath, about 11,000 cells; snap_select_small: about 5,000 cells.
declare -A top_params=(
  [snap_select_default]=""
  [snap_select_w32_l256]="SAMPLE_W 32 XFADE_LEN 256"
  [snap_select_two]="N_OUTPUTS 2"
  [snap_select_small]="N_OUTPUTS 2 N_INPUTS 2 SAMPLE_W 16 XFADE_LEN 4"
  [tdm_rx_default]=""
  [tdm_rx_wide]="N_CH 32 SAMPLE_W 32"
  [tdm_tx_default]=""
  [tdm_tx_wide]="N_CH 32 SAMPLE_W 32"
  [wclk_lock_default]=""
  [wclk_lock_wide]="CLK_FREQ_HZ 600000000 NOMINAL_RATE_HZ 192000 PERIOD_W 24 TOLERANCE 127"
)

# run_listed RUN RUNS...: whether RUN is one of RUNS.
run_listed() {
  local run=$1 listed
  shift
  for listed in "$@"; do
    [[ $listed == "$run" ]] && return 0
  done
  return 1
}
