#!/usr/bin/env bash
# Lists the lines that mutation testing of a block draws from: every statement line of the
# block's synthesizable units (checkers, cover module and interfaces excluded), one
# "file:line<TAB>text" per line (text without its indentation), in file order.
set -eu -o pipefail

if [ $# -ne 1 ]; then
  echo "usage: $0 BLOCK" >&2
  exit 2
fi
block=$1
repo=$(cd "$(dirname "${BASH_SOURCE[0]}")/../.." && pwd)
cd "$repo"
if ! compgen -G "rtl/$block/*.sv" >/dev/null; then
  echo "$0: no rtl/$block/*.sv" >&2
  exit 2
fi

# The block's own type names (the last name of every typedef) and interface names: a line
# that starts with one declares a variable, a port or an interface instance.
types=$(awk '
  /^[ \t]*typedef/ { open = 1 }
  open && /;[ \t]*(\/\/.*)?$/ {
    line = $0; sub(/[ \t]*;.*$/, "", line); n = split(line, words, /[^A-Za-z0-9_]+/)
    if (words[n] != "") print words[n]
    open = 0
  }
  /^[ \t]*interface[ \t]+[A-Za-z_]/ {
    line = $0; sub(/^[ \t]*interface[ \t]+/, "", line); sub(/[^A-Za-z0-9_].*$/, "", line)
    print line
  }' rtl/"$block"/*.sv | sort -u | paste -sd '|')
[ -n "$types" ] || types='(no type)'

for file in rtl/"$block"/*.sv; do
  case $file in
    *_checker.sv | *_cover.sv | *_if.sv) continue ;;
  esac
  # A statement: an assignment, a return, a condition, a case item, a loop header or an
  # instance's connection. Declarations (a type, parameter or port keyword or one of the
  # block's types first, or an enum member) and comment lines are not.
  awk -v file="$file" -v types="$types" '
    { text = $0; sub(/^[ \t]+/, "", text) }
    text == "" || text ~ /^\/[\/*]/ { next }
    text ~ /^(logic|localparam|parameter|typedef|input|output|inout|module|package|import|function|endfunction)/ { next }
    text ~ ("^(" types ")[ .(#]") { next }
    text ~ /^[A-Z][A-Z0-9_]* += [0-9]+\047[bdh][0-9a-fA-F]+,?/ { next }
    text ~ /<=|[^=!<>]=[^=]|^return |^(end else )?if \(|^(unique )?case \(|^[A-Za-z_]+: |^for \(|^\.[A-Za-z_]+ *\(/ {
      printf "%s:%d\t%s\n", file, FNR, text
    }
  ' "$file"
done
