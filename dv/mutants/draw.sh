#!/usr/bin/env bash
# Draws RTL lines for mutants and prints one table row per line
#
# Usage: dv/mutants/draw.sh FIRST_ID SEED > rows.tsv
# The same seed on the same RTL gives the same rows. Later draws take a new
# seed and a first id past the table's last row, and their rows are appended.
set -euo pipefail
cd "$(dirname "$0")/../.."
export LC_ALL=C

first_id=${1:?first id}
seed=${2:?seed}

# Unit, lines in control logic, lines in datapath logic
plan=(
  "l1     3 2"
  "l2     3 2"
  "xbar   3 2"
  "mem    2 3"
  "csr    2 3"
  "common 2 3"
)

# Fault operators, one sed program each, applied to the first match on a line
operators=(
  "invert_condition s/\\<if (\\(.*\\))\\( begin\\)\\{0,1\\}\$/if (!(\\1))\\2/"
  "eq_to_ne s/ == / != /"
  "ne_to_eq s/ != / == /"
  "and_to_or s/ \\(&\\{1,2\\}\\) /\\n\\1\\n/;s/\\n&&\\n/ || /;s/\\n&\\n/ | /"
  "or_to_and s/ \\(|\\{1,2\\}\\) /\\n\\1\\n/;s/\\n||\\n/ \\&\\& /;s/\\n|\\n/ \\& /"
  "plus_to_minus s/ + / - /"
  "minus_to_plus s/ - / + /"
  "swap_constant s/1'b0/\\n/;t z;s/1'b1/1'b0/;t;s/'0\\>/\\n0/;t y;s/'1\\>/'0/;t;b;:z;s/\\n/1'b1/;b;:y;s/\\n0/'1/"
  "drop_term s/ \\(&&\\|||\\) !\\{0,1\\}[A-Za-z_][A-Za-z0-9_.]*\\(\\[[^]]*\\]\\)\\{0,1\\}\\([);,]\\| &&\\| ||\\)/\\3/"
  "off_by_one s/ < / <= /;t;s/ > / >= /;t;s/ >= / > /"
  "drop_negation s/!\\([A-Za-z_(]\\)/\\1/"
)

# Reproducible byte stream for shuf
random_source() {
  local i
  for i in $(seq 1 256); do
    printf "$(printf '%s %d' "$1" "$i" | sha256sum | sed 's/ .*//; s/../\\x&/g')"
  done
}

# The test that should catch a fault in a file: a unit bench (unit:NAME)
# where one covers the module, otherwise a top-level test (CONFIG:NAME:SEED)
test_for() {
  case $1 in
    rtl/l1/tg_l1_write.sv | rtl/l1/tg_l1wr*.sv | rtl/l1/tg_sync*.sv) echo unit:l1_write ;;
    rtl/l1/*) echo unit:l1 ;;
    rtl/l2/tg_atom.sv) echo unit:atom ;;
    rtl/l2/tg_l2sync.sv) echo unit:l2sync ;;
    rtl/l2/*) echo unit:l2 ;;
    rtl/xbar/*) echo unit:xbar ;;
    rtl/mem/tg_mem_reg.sv) echo unit:tg_mem_reg ;;
    rtl/mem/tg_hinv.sv) echo small:host_invalidate:1 ;;
    rtl/mem/*) echo unit:tg_mem ;;
    rtl/csr/*) echo unit:tg_csr ;;
    rtl/common/tg_ram_sp.sv) echo unit:l1 ;;
    rtl/common/tg_ram_1r1w.sv) echo unit:l2sync ;;
    rtl/common/tg_rst_sync.sv) echo small:reset_mid_traffic:1 ;;
    rtl/common/*) echo unit:xbar ;;
  esac
}

# Candidate lines: logic statements outside assertions and declarations
candidates() {
  awk -v unit="$1" '
    FNR == 1 { depth = 0 }
    depth > 0 || /`TG_ASSERT/ {
      line = $0; gsub(/[^()]/, "", line)
      depth += gsub(/\(/, "", line) - length(line)
      next
    }
    {
      code = $0; sub(/\/\/.*/, "", code)
      if (code ~ /^[ \t]*$/) next
      if (code ~ /^[ \t]*(`|logic|input|output|inout|localparam|parameter|typedef|import|module|function|task|int |genvar|for \(|tg_[a-z0-9_]* |T )/) next
      if (code ~ /\$|assert|cover|property|disable iff/) next
      control = (code ~ /(^|[^a-z])(if|case)([^a-z]|$)|\?|valid|ready|state|grant|push|pop|stall|busy|full|empty|fire|enable/)
      text = $0; sub(/^[ \t]+/, "", text); sub(/[ \t]+$/, "", text)
      print FILENAME "\t" FNR "\t" (control ? "control" : "data") "\t" text
    }' $(ls rtl/"$1"/*.sv | grep -v '_macro\.sv$')
}

# Operators that change a line
applicable() {
  local entry name program
  for entry in "${operators[@]}"; do
    name=${entry%% *}
    program=${entry#* }
    if [ "$(printf '%s\n' "$2" | sed "$program")" != "$2" ]; then
      echo "$name"
    fi
  done
}

mutate() {
  local entry
  for entry in "${operators[@]}"; do
    if [ "${entry%% *}" = "$1" ]; then
      printf '%s\n' "$2" | sed "${entry#* }"
    fi
  done
}

work=$(mktemp -d)
trap 'rm -rf "$work"' EXIT

id=$first_id
for row in "${plan[@]}"; do
  read -r unit control data <<< "$row"
  for kind in control data; do
    count=${!kind}
    candidates "$unit" | awk -F '\t' -v k="$kind" '$3 == k { print $1 "\t" $2 "\t" $4 }' > "$work/lines"
    cut -f 3 "$work/lines" > "$work/text"
    : > "$work/changed"
    for entry in "${operators[@]}"; do
      sed "${entry#* }" "$work/text" | paste -d '\n' "$work/text" - | paste - - -d '\t' \
        | awk -F '\t' '{ print ($1 != $2) }' > "$work/this"
      if [ -s "$work/changed" ]; then
        paste "$work/changed" "$work/this" | awk '{ print ($1 || $2) }' > "$work/any"
        mv "$work/any" "$work/changed"
      else
        mv "$work/this" "$work/changed"
      fi
    done
    pool=$(paste "$work/changed" "$work/lines" | awk -F '\t' '$1 == 1' | cut -f 2-)
    printf '%s\n' "$pool" | shuf -n "$count" --random-source=<(random_source "$seed $unit $kind") \
      | sort -t $'\t' -k1,1 -k2,2n | while IFS=$'\t' read -r file line text; do
      operator=$(applicable "$file" "$text" | shuf -n 1 --random-source=<(random_source "$seed $id"))
      new=$(mutate "$operator" "$text")
      printf 'm%02d\t%s\t%s\t%s\t%s\t%s\t%s\t%s\t%s\t\n' "$id" "$unit" "$kind" "$file" "$line" \
        "$operator" "$(test_for "$file")" "$text" "$new"
      id=$((id + 1))
    done
    id=$((id + count))
  done
done
