#!/usr/bin/env bash
# Applies one mutant of the table to a copy of the RTL and runs its test
#
# Usage: dv/mutants/run.sh ID
# Prints one line: killed, survived, equivalent, waived, known, timeout, build
# error, line gone or error.
# Only a failing test counts as a kill, the testbench watchdog included; a
# build error or a wall-clock time-out is not a kill.
set -uo pipefail
cd "$(dirname "$0")/../.."

id=${1:?mutant id}
table=${MUTANT_TABLE:-dv/mutants/mutants.tsv}
limit=${MUTANT_TIMEOUT:-300}
build=${MUTANT_BUILD:-build/mutants}
export CCACHE_DIR=${CCACHE_DIR:-$PWD/build/ccache}

row=$(awk -F '\t' -v id="$id" '$1 == id' "$table")
if [ -z "$row" ]; then
  echo "error       $id: no such row in $table"
  exit 1
fi
IFS=$'\t' read -r _ unit _ file line operator test old new waiver <<< "$row"
label="$id $unit $file:$line $operator $test"
dir=$build/$id
rm -rf "$dir"
mkdir -p "$dir"

# Copy of the sources
cp -r Makefile rtl dv syn formal "$dir"/

# Nearest line with the old text, at most 100 lines away
found=$(OLD="$old" awk -v near="$line" '
  { text = $0; sub(/^[ \t]+/, "", text); sub(/[ \t]+$/, "", text) }
  text == ENVIRON["OLD"] {
    distance = FNR > near ? FNR - near : near - FNR
    if (best == "" || distance < best_distance) { best = FNR; best_distance = distance }
  }
  END { if (best != "" && best_distance <= 100) print best }' "$file")
if [ -z "$found" ]; then
  echo "line gone   $label"
  exit 0
fi

NEW="$new" awk -v at="$found" '
  FNR == at { match($0, /^[ \t]*/); $0 = substr($0, 1, RLENGTH) ENVIRON["NEW"] }
  { print }' "$file" > "$dir/$file"
if [ "$(diff "$file" "$dir/$file" | grep -c '^[<>]')" -ne 2 ]; then
  echo "error       $label: the fault does not change exactly one line"
  exit 1
fi
[ "$found" = "$line" ] || label="$label (now line $found)"

# Build and run the test
case $test in
  unit:*)
    name=${test#unit:}
    target=build/unit/$name/sim
    run=("$dir/$target" +verilator+seed+1 +stop_on_fail)
    ;;
  *:*:*)
    IFS=: read -r config name seed <<< "$test"
    target=build/tb/$config/Vtb_top
    run=("$dir/$target" +test="$name" +seed="$seed" +verilator+seed+"$seed" +verilator+rand+reset+2 +stop_on_error)
    ;;
  *)
    echo "error       $label: test not understood"
    exit 1
    ;;
esac
# The test ends at its first failed check, which decides the outcome.
# A coverage build writes its data beside the copy's logs, not into the checkout
run+=(+verilator+coverage+file+"$dir/coverage.dat")
if ! make -C "$dir" --no-print-directory "$target" DV_JOBS="${MUTANT_BUILD_JOBS:-2}" > "$dir/build.log" 2>&1; then
  echo "build error $label"
  exit 0
fi
timeout "$limit" "${run[@]}" > "$dir/run.log" 2>&1 < /dev/null
status=$?

if [ $status -eq 124 ]; then
  outcome=timeout
elif [ "${test#unit:}" != "$test" ]; then
  summary=$(grep -E '^[0-9]+ passed, [0-9]+ failed' "$dir/run.log" | tail -n 1)
  if [ $status -eq 0 ] && echo "$summary" | grep -q ' 0 failed$'; then
    outcome=survived
  else
    outcome=killed
  fi
elif [ $status -eq 0 ] && grep -q "^TEST PASSED $name" "$dir/run.log"; then
  outcome=survived
else
  outcome=killed
fi
# A survivor with an eqy comparison of its own is equivalent if eqy proves it
if [ $outcome = survived ] && [ -f "dv/mutants/$id.eqy" ]; then
  sed "s|{COPY}|$dir|g" "dv/mutants/$id.eqy" > "$dir/$id.eqy"
  if eqy -f -d "$dir/eqy" "$dir/$id.eqy" > "$dir/eqy.log" 2>&1 \
    && grep -q "Successfully proved designs equivalent" "$dir/eqy.log"; then
    outcome=equivalent
  fi
fi
# A survivor with a proof of its own is equivalent if sby proves, on the
# unchanged RTL, that the fault never changes the value of its line
if [ $outcome = survived ] && [ -f "dv/mutants/$id.sby" ]; then
  prefix=$(realpath -m "$dir")/sby
  if (cd dv/mutants && timeout "$limit" sby -f --prefix "$prefix" "$id.sby") > "$dir/sby.log" 2>&1 \
    && grep -q "DONE (PASS" "$dir/sby.log"; then
    outcome=equivalent
  fi
fi
# A row still waiting for its test is marked known with the outcome it is
# known for in double quotes (known "survived" or known "timeout", then the
# reason). Only that outcome is reported as known, and a mark without one is
# an error.
if [ "${waiver#known}" != "$waiver" ]; then
  expected=$(printf '%s\n' "$waiver" | sed -n 's/^known[ \t]\+"\([a-z]\+\)".*/\1/p')
  if [ -z "$expected" ]; then
    printf '%-11s %s\n' error "$label: known mark without the outcome it is known for"
    exit 1
  fi
  [ $outcome != "$expected" ] || outcome=known
elif [ $outcome = survived ] && [ -n "$waiver" ]; then
  outcome=waived
fi
printf '%-11s %s\n' "$outcome" "$label"
