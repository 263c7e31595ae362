#!/usr/bin/env bash
# Synthesize sag_top at full size for the ASAP7 slow corner
set -euo pipefail
out=${1:-build/synth}
mkdir -p "$out"
source tools/asap7_libs.sh

echo "synth: sag_top, slow corner, $(nproc) threads"
gatesyn --top sag_top "${libs[@]}" --threads "$(nproc)" \
  "${synth_opts[@]}" --stat "$out/cells.txt" --stages "$out/stages" \
  -o "$out/sag_top.v" -F rtl/sag.f 2>&1 | tee "$out/synth.log"

# Report the figures of the run
if ! grep -E 'FLOW-040' "$out/synth.log"; then
  echo "synth: no result line in the log"
  exit 1
fi
