#!/usr/bin/env bash
# Mutation testing (outside CI): for each row of a block's mutant table
# tests/cases/<block>_mutants.tsv, a copy of the repository's rtl/, tb/ and tests/ gets the
# row's one-line fault and runs the row's test. Ends with "mutants: passed" or "mutants: FAILED".
#
#   run_mutants.sh [--check] [BLOCK...]
#
# BLOCK: the blocks to run (default: every block with a table). --check applies every row to a
# copy and checks that the copy differs from the sources in that one line only and that the
# row's test exists, without running any test. MUTANT_IDS (ids separated by spaces) runs only
# those rows of each table; MUTANT_TABLE_DIR is the folder of the tables (default
# tests/cases); MUTANT_JOBS runs that many at once; MUTANT_TIMEOUT_S is the
# wall-clock limit of one test run.
#
# A row locates its line by text: the old text is compared with each line of the file with
# the indentation and trailing blanks of both removed; the occurrence field is "-" where the
# text occurs once in the file, else the occurrence (1 = the first in the file). The new text
# replaces the line with the line's own indentation. A text not found, found more than once
# without an occurrence, or given an occurrence although it occurs once is an error of the
# row, never a kill.
set -u -o pipefail

repo=$(cd "$(dirname "${BASH_SOURCE[0]}")/../.." && pwd)
cd "$repo" || exit 1
build=${BUILD:-build}
python=${PYTHON:-python3}
jobs=${MUTANT_JOBS:-3}
limit_s=${MUTANT_TIMEOUT_S:-2400}
ids=${MUTANT_IDS:-}
tables=${MUTANT_TABLE_DIR:-tests/cases}
max_waived=2

check_only=0
if [ "${1:-}" = "--check" ]; then
  check_only=1
  shift
fi
if [ $# -gt 0 ]; then
  blocks=("$@")
else
  mapfile -t blocks < <(for table in "$tables"/*_mutants.tsv; do
    [ -e "$table" ] && basename "$table" _mutants.tsv
  done)
fi
if [ ${#blocks[@]} -eq 0 ]; then
  echo "mutants: no table $tables/<block>_mutants.tsv"
  echo "mutants: FAILED"
  exit 1
fi
mkdir -p "$build/mutants"
root=$(cd "$build/mutants" && pwd)

# Exceptions that are a test's check failing: AssertionError and the testbenches' own
# subclasses of it (the models' and scoreboards' check errors), and the watchdog's timeout.
check_errors=$(grep -rhoE --include='*.py' 'class [A-Za-z_]+\(AssertionError\)' tb |
  sed -E 's/class ([A-Za-z_]+).*/\1/' | sort -u | paste -sd '|')
check_errors="AssertionError|SimTimeoutError${check_errors:+|$check_errors}"

trim() {
  local text=$1
  text=${text#"${text%%[![:space:]]*}"}
  printf '%s' "${text%"${text##*[![:space:]]}"}"
}

# Applies row fields file, occurrence, old, new to the copy in folder $1: prints the line
# number it changed, or the reason it could not and returns 2.
apply_fault() {
  local dir=$1 file=$2 occurrence=$3 old=$4 new=$5 status
  if [ ! -f "$dir/$file" ]; then
    echo "no file $file"
    return 2
  fi
  OLD=$old NEW=$new OCC=$occurrence OUT="$dir/$file.mutant" awk '
    function trim(text) { sub(/^[ \t]+/, "", text); sub(/[ \t\r]+$/, "", text); return text }
    BEGIN { old = trim(ENVIRON["OLD"]); new = trim(ENVIRON["NEW"]); occurrence = ENVIRON["OCC"] }
    { lines[NR] = $0; if (trim($0) == old) hits[++found] = NR }
    END {
      if (found == 0) { print "old text not found"; exit 2 }
      if (occurrence == "-") {
        if (found > 1) { print "old text found " found " times and the row gives no occurrence"; exit 2 }
        target = hits[1]
      } else if (found == 1) {
        print "old text found once but the row gives occurrence " occurrence; exit 2
      } else if (occurrence + 0 > found) {
        print "old text found " found " times, not " occurrence; exit 2
      } else {
        target = hits[occurrence + 0]
      }
      match(lines[target], /^[ \t]*/)
      indent = substr(lines[target], 1, RLENGTH)
      for (i = 1; i <= NR; i++) print (i == target ? indent new : lines[i]) > ENVIRON["OUT"]
      print target
    }' "$dir/$file"
  status=$?
  if [ $status -ne 0 ]; then
    rm -f "$dir/$file.mutant"
    return 2
  fi
  mv "$dir/$file.mutant" "$dir/$file"
}

# The files the tests need, copied once per block to $work/source when the block's run
# starts, so that every baseline and mutant of the run sees the same sources.
copied_trees=(rtl tb tests pytest.ini)
snapshot() {
  rm -rf "$work/source" && mkdir -p "$work/source" || return 1
  tar --exclude=__pycache__ -cf - "${copied_trees[@]}" | tar -xf - -C "$work/source"
}

# A fresh copy of the snapshot, in folder $1.
make_copy() {
  local dir=$1
  rm -rf "$dir" && cp -a "$work/source" "$dir"
}

# Checks a row's fields; prints the reason a row is malformed.
row_problem() {
  local row=$1 id file occurrence class old new test note
  IFS=$'\t' read -r id file occurrence class old new test note <<<"$row"
  if [ "$(awk -F '\t' '{ print NF }' <<<"$row")" -ne 8 ]; then
    echo "the row has not 8 fields"
  elif ! awk -F '\t' '{ for (i = 1; i <= NF; i++) if ($i == "") exit 1 }' <<<"$row"; then
    echo "the row has an empty field"
  elif ! [[ $occurrence == - || $occurrence =~ ^[1-9][0-9]*$ ]]; then
    echo "occurrence is neither - nor a number: $occurrence"
  elif [ "$class" != control ] && [ "$class" != datapath ]; then
    echo "class is neither control nor datapath: $class"
  elif [ "$(trim "$old")" = "$(trim "$new")" ]; then
    echo "the new text is the old text"
  elif [ -z "$(trim "$new")" ]; then
    echo "the new text is empty"
  elif [[ $test != tb/*::* ]]; then
    echo "the test is not a pytest node id under tb/: $test"
  fi
}

# Runs test $2 in copy $1 and prints its result and detail, tab-separated. Killed: the test
# failed on an assertion, a checker error or the testbench's watchdog. Passed: a mutant in
# the copy survived. Error: the build failed, no test ran or the wall-clock limit struck; an
# error is never a kill.
run_test() {
  local dir=$1 test=$2 status built=1 failed crashes
  (cd "$dir" && SS_BUILD_DIR=build/sim PYTHONDONTWRITEBYTECODE=1 timeout "$limit_s" \
    "$python" -m pytest -p no:cacheprovider -q "$test" >pytest.log 2>&1)
  status=$?
  # A build folder of the runner without its simulator executable is a failed build.
  for sim in "$dir"/build/sim/*_??????????; do
    [ -d "$sim" ] || continue
    [ -x "$sim/$(basename "${sim%_*}")" ] || built=0
  done
  failed=$(grep -oE '[A-Za-z0-9_]+\.[A-Za-z0-9_]+ +FAIL' "$dir/pytest.log" | awk '{ print $1 }' | sort -u | paste -sd ' ')
  # Exceptions of the failing cocotb tests (pytest's own lines start with "E "): a kill is
  # a check error or the watchdog; any other exception is a crash of the test, not a kill.
  crashes=$(grep -vE '^E ' "$dir/pytest.log" |
    grep -oE '^[[:space:]]+([A-Za-z_]+\.)*[A-Za-z_]+(Error|Exception|Violation|Failure|Undefined):' |
    sed -E 's/^[[:space:]]+//; s/:$//; s/.*\.//' | sort -u |
    grep -vxE "$check_errors" | paste -sd ' ')
  if [ $status -eq 124 ]; then
    printf 'error\twall-clock limit of %s s\n' "$limit_s"
  elif [ $status -eq 0 ] && grep -qE '^[0-9]+ passed' "$dir/pytest.log"; then
    printf 'passed\t%s\n' "$(tail -n 1 "$dir/pytest.log")"
  elif [ $status -ne 1 ]; then
    printf 'error\tpytest status %s: %s\n' "$status" "$(grep -m 1 -E '^ERROR' "$dir/pytest.log" | cut -c 1-150)"
  elif [ $built -eq 0 ] || ! compgen -G "$dir/build/sim/*_??????????" >/dev/null; then
    printf 'error\tbuild failed or nothing built: %s\n' "$(grep -m 1 -E '%Error|ERROR' "$dir/pytest.log" | cut -c 1-150)"
  elif grep -q 'Assertion failed' "$dir/pytest.log"; then
    printf 'killed\tchecker: %s\n' "$(grep -m 1 -oE 'Assertion failed.{0,150}' "$dir/pytest.log")"
  elif [ -n "$crashes" ]; then
    printf 'error\tthe test crashed (%s): %s\n' "$crashes" "$failed"
  elif grep -q 'SimTimeoutError' "$dir/pytest.log"; then
    printf 'killed\twatchdog (%s)\n' "$failed"
  elif [ -n "$failed" ]; then
    printf 'killed\tassertion (%s)\n' "$failed"
  else
    printf 'error\tno failing cocotb test: %s\n' "$(grep -m 1 -E '^E ' "$dir/pytest.log" | cut -c 1-150)"
  fi
}

# The folder of test $1's run on an unchanged copy, in the block's folder.
baseline_of() {
  printf '%s/baseline_%s' "$work" "$(printf '%s' "$1" | cksum | cut -d ' ' -f 1)"
}

# Runs test $1 on an unchanged copy; its result and detail go to <folder>.result. A mutant
# counts as killed only by a test that passes without it.
run_baseline() {
  local dir
  dir=$(baseline_of "$1")
  if make_copy "$dir"; then
    run_test "$dir" "$1" >"$dir.result"
  else
    printf 'error\tcopy failed\n' >"$dir.result"
  fi
  rm -rf "$dir/build"
}

# Mutant row $1: the result line of the results table (id, file, line, class, test, result,
# seconds, detail). The line is where the old text was found.
run_mutant() {
  local row=$1 id file occurrence class old new test note dir result detail base line problem start
  IFS=$'\t' read -r id file occurrence class old new test note <<<"$row"
  # The id names a folder that is emptied: letters, digits, - and _ only.
  [[ $id =~ ^[A-Za-z0-9_-]+$ ]] || return
  dir=$work/$id
  base=$(baseline_of "$test").result
  start=$SECONDS
  line=-
  problem=$(row_problem "$row")
  if [ -n "$problem" ]; then
    result=error detail=$problem
  elif ! make_copy "$dir"; then
    result=error detail="copy failed"
  elif ! line=$(apply_fault "$dir" "$file" "$occurrence" "$old" "$new"); then
    result=error detail="$file: $line" line=-
  else
    IFS=$'\t' read -r result detail < <(run_test "$dir" "$test")
    if [ "$(cut -f 1 "$base")" != passed ]; then
      result=error detail="the test fails without the mutant: $(cut -f 2 "$base")"
    elif [ "$result" = passed ]; then
      result=survived
      case $note in
        "equivalent: "* | "equivalent ("*"): "*) detail="equivalent: ${note#*: }" ;;
        "waived: "*) result=waived detail=${note#waived: } ;;
      esac
    fi
  fi
  # The builds are large and never reused: the log stays.
  rm -rf "$dir/build"
  printf '%s\t%s\t%s\t%s\t%s\t%s\t%s\t%s\n' "$id" "$file" "$line" "$class" "$test" "$result" \
    "$((SECONDS - start))" "$detail" >"$dir.result"
}

# Check of row $1 without a test run: the copy with the fault differs from the snapshot in
# the located line only, and the row's test exists.
check_mutant() {
  local row=$1 id file occurrence class old new test note dir line problem differing changes expected
  IFS=$'\t' read -r id file occurrence class old new test note <<<"$row"
  [[ $id =~ ^[A-Za-z0-9_-]+$ ]] || return
  dir=$work/check_$id
  line=-
  problem=$(row_problem "$row")
  if [ -z "$problem" ] && ! make_copy "$dir"; then
    problem="copy failed"
  fi
  if [ -z "$problem" ] && ! line=$(apply_fault "$dir" "$file" "$occurrence" "$old" "$new"); then
    problem="$file: $line" line=-
  fi
  if [ -z "$problem" ]; then
    differing=$(diff -rq "$work/source" "$dir" 2>&1)
    expected="Files $work/source/$file and $dir/$file differ"
    changes=$(diff "$work/source/$file" "$dir/$file")
    if [ "$differing" != "$expected" ]; then
      problem="the copy differs in more than $file: $(head -n 3 <<<"$differing" | paste -sd ' ')"
    elif [ "$(head -n 1 <<<"$changes")" != "${line}c${line}" ] || [ "$(wc -l <<<"$changes")" -ne 4 ]; then
      problem="the change is not line $line alone: $(head -n 3 <<<"$changes" | paste -sd ' ')"
    elif [ "$(trim "$(sed -n 2p <<<"$changes" | cut -c 3-)")" != "$(trim "$old")" ] ||
      [ "$(trim "$(sed -n 4p <<<"$changes" | cut -c 3-)")" != "$(trim "$new")" ]; then
      problem="the changed line is not the row's old and new text"
    elif ! grep -qxF -- "$test" "$work/collected.txt"; then
      problem="no test $test"
    fi
  fi
  rm -rf "$dir"
  if [ -n "$problem" ]; then
    printf '%s\t%s\t%s\t%s\t%s\terror\t0\t%s\n' "$id" "$file" "$line" "$class" "$test" "$problem" >"$dir.result"
  else
    printf '%s\t%s\t%s\t%s\t%s\tchecked\t0\tone line changed, test exists\n' "$id" "$file" "$line" "$class" "$test" >"$dir.result"
  fi
}

export -f trim apply_fault snapshot make_copy row_problem run_test baseline_of run_baseline run_mutant \
  check_mutant
export limit_s python check_errors

# The run, in one function so that the whole of it is read before it starts.
main() {
  failed_blocks=()
  total_start=$SECONDS
  for block in "${blocks[@]}"; do
    block_start=$SECONDS
    table=$tables/${block}_mutants.tsv
    if [ ! -f "$table" ]; then
      echo "mutants $block: no table $table"
      failed_blocks+=("$block")
      continue
    fi
    work=$root/$block
    export work
    mkdir -p "$work"
    # Two runs of one block in one build folder would empty each other's folders.
    exec {lock_fd}>"$work.lock"
    if ! flock -n "$lock_fd"; then
      echo "mutants $block: another run uses $work"
      failed_blocks+=("$block")
      continue
    fi
    results=$work/results.tsv
    if [ $check_only -eq 1 ]; then
      rm -f "$work"/check_*.result
      results=$work/check_results.tsv
    else
      rm -f "$work"/*.result
    fi

    # Rows of the table: id, file, occurrence, class, old, new, test, note (tab-separated).
    mapfile -t rows < <(grep -v -e '^#' -e '^id	' -e '^[[:space:]]*$' "$table")
    if [ -n "$ids" ]; then
      mapfile -t rows < <(printf '%s\n' "${rows[@]}" | awk -F '\t' -v ids=" $ids " 'index(ids, " " $1 " ")')
    fi
    if [ ${#rows[@]} -eq 0 ] || [ -z "${rows[0]}" ]; then
      echo "mutants $block: no mutant to run in $table"
      failed_blocks+=("$block")
      continue
    fi
    duplicates=$(printf '%s\n' "${rows[@]}" | cut -f 1 | sort | uniq -d | paste -sd ' ')
    if [ -n "$duplicates" ]; then
      echo "mutants $block: ids used twice in $table: $duplicates"
      failed_blocks+=("$block")
      continue
    fi
    mapfile -t tests < <(printf '%s\n' "${rows[@]}" | cut -f 7 | sort -u)
    if ! snapshot; then
      echo "mutants $block: the copy of the sources failed"
      failed_blocks+=("$block")
      continue
    fi

    if [ $check_only -eq 1 ]; then
      echo "mutants $block: checking ${#rows[@]} rows of $table (no test run)"
      for test in "${tests[@]}"; do
        (cd "$work/source" && PYTHONDONTWRITEBYTECODE=1 "$python" -m pytest -p no:cacheprovider \
          --collect-only -q "$test" 2>/dev/null | grep -E '^tb/')
      done >"$work/collected.txt"
      printf '%s\n' "${rows[@]}" | xargs -d '\n' -P "$jobs" -I {} bash -c 'check_mutant "$1"' _ {}
    else
      echo "mutants $block: ${#rows[@]} mutants, ${#tests[@]} baseline runs, $jobs at once (logs in $work)"
      # One baseline per distinct test, then the mutants, at most $jobs at once.
      printf '%s\n' "${tests[@]}" | xargs -d '\n' -P "$jobs" -I {} bash -c 'run_baseline "$1"' _ {}
      for test in "${tests[@]}"; do
        printf 'baseline %-70s %s\n' "$test" "$(cut -f 1 "$(baseline_of "$test").result" 2>/dev/null)"
      done
      printf '%s\n' "${rows[@]}" | xargs -d '\n' -P "$jobs" -I {} bash -c 'run_mutant "$1"' _ {}
    fi

    printf 'id\tunit_file\tline\tclass\ttest\tresult\tseconds\tdetail\n' >"$results"
    for row in "${rows[@]}"; do
      id=${row%%$'\t'*}
      result_file=$work/$id.result
      [ $check_only -eq 1 ] && result_file=$work/check_$id.result
      if [ -s "$result_file" ]; then
        cat "$result_file" >>"$results"
      else
        printf '%s\t-\t-\t-\t-\terror\t0\tno result recorded\n' "$id" >>"$results"
      fi
    done
    column -t -s $'\t' -o '  ' <(cut -f 1,2,3,4,6,7,8 "$results")

    count() { awk -F '\t' -v r="$1" 'NR > 1 && $6 == r' "$results" | wc -l; }
    errors=$(count error)
    if [ $check_only -eq 1 ]; then
      echo "mutants $block: ${#rows[@]} checked, $errors errors ($((SECONDS - block_start)) s)"
      [ "$errors" -eq 0 ] || failed_blocks+=("$block")
      exec {lock_fd}>&-
      continue
    fi
    killed=$(count killed) survived=$(count survived) waived=$(count waived)
    equivalent=$(awk -F '\t' 'NR > 1 && $6 == "survived" && $8 ~ /^equivalent: /' "$results" | wc -l)
    echo "mutants $block: ${#rows[@]} run, $killed killed, $survived survived ($equivalent equivalent)," \
      "$waived waived, $errors errors ($((SECONDS - block_start)) s)"
    if [ "$errors" -ne 0 ] || [ "$survived" -ne "$equivalent" ] || [ "$waived" -gt $max_waived ]; then
      failed_blocks+=("$block")
    fi
    exec {lock_fd}>&-
  done

  echo "mutants: ${blocks[*]} in $((SECONDS - total_start)) s"
  if [ ${#failed_blocks[@]} -eq 0 ]; then
    echo "mutants: passed"
  else
    echo "mutants: FAILED (${failed_blocks[*]})"
    return 1
  fi
}

main
