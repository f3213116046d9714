#!/bin/bash
# Generate, compile and run the protocol models; fail on any error or unfinished run.
set -euo pipefail
here=$(cd "$(dirname "$0")" && pwd)
out=${MODEL_OUT:-$here/../../build/model}
mkdir -p "$out"
status=0
for model in tg_protocol tg_slice; do
  rumur --threads 2 --deadlock-detection stuck "$here/$model.m" -o "$out/$model.c"
  gcc -O2 -mcx16 -o "$out/$model" "$out/$model.c" -lpthread
  if timeout 300 "$out/$model" > "$out/$model.log" 2>&1 && grep -q "No error found" "$out/$model.log"; then
    echo "$model: $(grep -E 'states, .* rules fired' "$out/$model.log" | tr -s ' \t' ' ')"
  else
    echo "$model: FAILED (see $out/$model.log)"
    status=1
  fi
done
exit $status
