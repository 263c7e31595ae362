#!/usr/bin/env bash
# Synthesize one top at full size for the ASAP7 slow corner: OUTDIR [TOP FILE_LIST]
set -euo pipefail
out=${1:-build/synth}
synth_top=${2:-sag_top}
file_list=${3:-rtl/sag.f}
mkdir -p "$out"
threads=${SYNTH_THREADS:-$(nproc)}
source tools/asap7_libs.sh

echo "synth: $synth_top, slow corner, $threads threads"
gatesyn --top "$synth_top" "${libs[@]}" --threads "$threads" \
  "${synth_opts[@]}" --stat "$out/cells.txt" --stages "$out/stages" \
  -o "$out/$synth_top.v" -F "$file_list" 2>&1 | tee "$out/synth.log"

# Report the figures of the run
if ! grep -E 'FLOW-040' "$out/synth.log"; then
  echo "synth: no result line in the log"
  exit 1
fi
