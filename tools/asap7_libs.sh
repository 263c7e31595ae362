# Slow-corner libraries and cell choices of synthesis, sourced by synth.sh and equiv.sh

lib_dir=${FLOW_HOME:-/opt/orfs/flow}/platforms/asap7/lib/NLDM
if [ ! -d "$lib_dir" ]; then
  echo "no ASAP7 libraries in $lib_dir"
  exit 1
fi

# Collect the cell libraries, macros last
lib_files=(
  "$lib_dir/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz"
  "$lib_dir/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz"
  "$lib_dir/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz"
  "$lib_dir/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz"
  "$lib_dir/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib"
)
for macro in fakeram_256x128 fakeram_256x64 fakeram7_2048x39 fakeram7_256x32 fakeram7_256x256 fakeram7_64x256; do
  lib_files+=("$lib_dir/$macro.lib")
done

libs=()
for file in "${lib_files[@]}"; do
  libs+=(--lib "$file")
done

# Keep the cell choices of every synthesis run alike
synth_opts=(
  --dont-use '*x1p*_ASAP7*' --dont-use '*xp*_ASAP7*' --dont-use 'SDF*' --dont-use 'ICG*'
  --sdc "syn/${synth_top:-sag_top}.sdc" --same-polarity
)
