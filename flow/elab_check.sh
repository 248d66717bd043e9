#!/usr/bin/env bash
# Elaboration check of one top at one parameter set: Yosys reads the sources
# through slang and the check fails on a latch, a combinational loop, an
# undriven, multiply driven or tristate net, or an asynchronous set, reset or load.
# Arguments: the top, its parameter set (NAME=VALUE,...; empty for the
# defaults) and the sources; the log and netlist go to ELAB_DIR.
set -euo pipefail

if [ $# -lt 3 ]; then
  echo "elab_check.sh: expected a top, a parameter set and at least one source" >&2
  exit 2
fi
top=$1
param_set=$2
shift 2
out_dir=${ELAB_DIR:-build/elab}
mkdir -p "$out_dir"
set_name=${param_set:-defaults}
stem=$out_dir/$top.$(tr ',=' '__' <<< "$set_name")
overrides=""
if [ -n "$param_set" ]; then
  overrides=$(tr ',' '\n' <<< "$param_set" | sed 's/^/-G /' | tr '\n' ' ')
fi

# Each step logs its name first, so that a failure is named by the last name
# in the log.
#
# Latches show up as latch cells or, for an incomplete always_comb, as the
# hold path that read_slang builds: a loop of multiplexers (and buffers) only,
# the output fed back to a data input. Any other loop is a combinational loop,
# which check reports together with multiply driven nets and undriven nets
# that something reads; it runs on the whole flattened netlist, dead logic
# included. read_slang ties a variable that nothing drives to x, but leaves a
# net that nothing drives (an unconnected input port of an instance, a wire)
# undriven, and opt_clean deletes such a net when nothing reads it either:
# setundef ties every undriven net to x before the clean, so that a net tied
# to an x (or z) constant in the cleaned netlist is an undriven (or tristate)
# net, read or not; no design net is. Flip-flops with an asynchronous set,
# reset or load fail too: every reset is synchronous. A conditional z is a
# tristate buffer cell, a constant z a net tied to z.
echo "yosys read_slang: $top $set_name"
status=0
yosys -q -l "$stem.log" -p "log elab step: elaboration; \
  read_slang --top $top $overrides $*; \
  hierarchy -check -top $top; proc; \
  log elab step: latch; \
  select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr; \
  log elab step: asynchronous set, reset or load; \
  select -assert-none t:\$adff t:\$adffe t:\$aldff t:\$aldffe t:\$dffsr t:\$dffsre; \
  flatten; \
  log elab step: tristate net; \
  select -assert-none t:\$tribuf; \
  log elab step: latch; \
  scc -expect 0 t:\$mux t:\$pmux t:\$bmux t:\$buf w:*; \
  log elab step: check; \
  check -assert; \
  log elab step: netlist; \
  setundef -undriven -undef; opt_clean; write_rtlil $stem.il" > /dev/null || status=$?

# The names of the findings, comma separated.
findings=""
add_finding() {
  findings=${findings:+$findings, }$1
}

if [ $status -ne 0 ]; then
  step=$(sed -n 's/^elab step: //p' "$stem.log" | tail -n 1)
  if [ "$step" = check ]; then
    # check's warnings name each problem it found.
    if grep -q 'found logic loop' "$stem.log"; then add_finding "combinational loop"; fi
    if grep -q 'multiple conflicting drivers' "$stem.log"; then add_finding "multiply driven net"; fi
    if grep -q 'is used but has no driver' "$stem.log"; then add_finding "undriven net"; fi
    step=${findings:-check}
  fi
  tail -n 30 "$stem.log"
  echo "elab: FAILED at $top $set_name: ${step:-yosys}"
  exit 1
fi

# read_slang also makes a wire, never driven or read, for each formal argument
# of a function or task declared in a module, named <scope>.<subroutine>.<argument>:
# such a wire tied whole to x is no design net.
subroutines=$(sed -n -E 's/^[[:space:]]*(function|task)[[:space:]][^(;]*\<([A-Za-z_][A-Za-z0-9_]*)[[:space:]]*[(;].*/\2/p' "$@" \
  | sort -u | tr '\n' ' ')
# The netlist's connections of a net to a constant with an x (or z) bit,
# without those subroutine arguments.
tied_nets() {
  awk -v value="$1" -v tick="'" -v subroutines="$subroutines" '
    BEGIN {
      count = split(subroutines, names, " ")
      for (i = 1; i <= count; i++) subroutine[names[i]] = 1
    }
    /^  connect / && $0 ~ (tick "[01xz]*" value) {
      depth = split(substr($2, 2), scope, ".")
      whole_x = NF == 3 && $3 ~ ("^[0-9]+" tick "x+$")
      if (value == "x" && whole_x && depth > 1 && scope[depth - 1] in subroutine) next
      print substr($0, 1, 200)
    }' "$stem.il"
}
undriven=$(tied_nets x)
tristate=$(tied_nets z)
if [ -n "$undriven" ]; then
  echo "$undriven"
  add_finding "undriven net"
fi
if [ -n "$tristate" ]; then
  echo "$tristate"
  add_finding "tristate net"
fi
if [ -n "$findings" ]; then
  echo "elab: FAILED at $top $set_name: $findings (the nets above are tied to x or z)"
  exit 1
fi
