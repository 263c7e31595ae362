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

# Time the netlist with ideal clocks, which leaves out the buffering of layout
gatesyn tools/synth_paths.tcl "$out/$synth_top.v" "$synth_top" "syn/$synth_top.sdc" "${lib_files[@]}" \
  > "$out/paths.txt" 2>&1 || { echo "synth: timing of the netlist failed, see $out/paths.txt"; exit 1; }
if ! grep -E '^worst slack ' "$out/paths.txt"; then
  echo "synth: no worst slack in $out/paths.txt"
  exit 1
fi
echo "synth: ideal-clock paths in $out/paths.txt"
