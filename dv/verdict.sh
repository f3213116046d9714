#!/usr/bin/env bash
# Result of one top-level test run: pass, known or FAIL, then the reason
#
# Usage: dv/verdict.sh LOG STATUS NAME CONFIG SEED LIST...
set -uo pipefail

log=$1
status=$2
name=$3
config=$4
seed=$5
shift 5

if [ "$status" -eq 0 ] && grep -q "^TEST PASSED $name\$" "$log"; then
  echo "pass"
  exit 0
fi
if [ "$status" -eq 124 ]; then
  echo "FAIL timed out"
  exit 0
fi

row=$(awk -v n="$name" -v c="$config" -v s="$seed" '$1 == n && $2 == c && $3 == s && $4 == "known"' "$@" | head -n 1)
if [ -z "$row" ]; then
  echo "FAIL"
  exit 0
fi

# A known row records its failure as an extended regular expression in
# double quotes after the word known
pattern=$(printf '%s\n' "$row" | sed -n 's/^[^ \t]*[ \t]\+[^ \t]*[ \t]\+[^ \t]*[ \t]\+known[ \t]\+"\([^"]\+\)".*/\1/p')
# and, for a row known for a measured figure, the range of that figure
# (within LO HI), which the expression's first group must give on every line
bounds=$(printf '%s\n' "$row" | sed -n 's/^.*[ \t]known[ \t]\+"[^"]\+"[ \t]\+within[ \t]\+\([0-9.]\+\)[ \t]\+\([0-9.]\+\)[ \t].*/\1 \2/p')
errors=$(grep '^ERROR' "$log")

# First ERROR line whose figure is missing or outside the range
out_of_range() {
  local low=${bounds% *} high=${bounds#* } line figure
  while IFS= read -r line; do
    [[ $line =~ $pattern ]] || continue
    figure=${BASH_REMATCH[1]:-}
    if [[ ! $figure =~ ^[0-9]+(\.[0-9]+)?$ ]] ||
       ! awk -v f="$figure" -v l="$low" -v h="$high" 'BEGIN { exit !(f >= l && f <= h) }'; then
      printf '%s\n' "$line"
      return
    fi
  done <<< "$errors"
}

if [ -z "$pattern" ]; then
  echo "FAIL known row without the failure it is known for"
elif [ -z "$bounds" ] && printf '%s\n' "$row" | grep -q -E '"[[:space:]]+within[[:space:]]'; then
  echo "FAIL known row whose range is not LO HI"
elif ! grep -q -E "^TEST FAILED $name: [0-9]+ errors\$" "$log"; then
  echo "FAIL stopped before the testbench's final report"
elif [ -z "$errors" ]; then
  echo "FAIL no ERROR line"
elif printf '%s\n' "$errors" | grep -q -v -E -e "$pattern"; then
  echo "FAIL other than the known failure: $(printf '%s\n' "$errors" | grep -v -E -e "$pattern" | head -n 1 | cut -c 1-160)"
elif [ -n "$bounds" ] && [ -n "$(out_of_range)" ]; then
  echo "FAIL figure outside the known range $bounds: $(out_of_range | cut -c 1-160)"
else
  echo "known"
fi
