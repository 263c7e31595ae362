#!/usr/bin/env bash
# Synthesize sag_top at full size for the ASAP7 slow corner
set -euo pipefail
out=${1:-build/synth}
mkdir -p "$out"
lib_dir=${FLOW_HOME:-/opt/orfs/flow}/platforms/asap7/lib/NLDM
[ -d "$lib_dir" ] || { echo "synth: no ASAP7 libraries in $lib_dir"; exit 1; }

# Collect the slow-corner cell libraries, macros last
libs=(
  --lib "$lib_dir/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz"
  --lib "$lib_dir/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz"
  --lib "$lib_dir/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz"
  --lib "$lib_dir/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz"
  --lib "$lib_dir/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib"
)
for macro in fakeram_256x128 fakeram_256x64 fakeram7_2048x39 fakeram7_256x32 fakeram7_256x256; do
  libs+=(--lib "$lib_dir/$macro.lib")
done

echo "synth: sag_top, slow corner, $(nproc) threads"
gatesyn --top sag_top "${libs[@]}" --threads "$(nproc)" \
  --dont-use '*x1p*_ASAP7*' --dont-use '*xp*_ASAP7*' --dont-use 'SDF*' --dont-use 'ICG*' \
  --sdc syn/sag_top.sdc --same-polarity --stat "$out/cells.txt" \
  -o "$out/sag_top.v" -F rtl/sag.f 2>&1 | tee "$out/synth.log"

# Report the figures of the run
if ! grep -E 'FLOW-040' "$out/synth.log"; then
  echo "synth: no result line in the log"
  exit 1
fi
