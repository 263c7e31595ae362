#!/usr/bin/env bash
# Build one testbench in Verilator with coverage
#
# Usage: coverage_build.sh DIR FILE_LIST TOP OPT LIBRARY_OPT
set -u
dir=$1
files=$2
top=$3
opt=$4
library_opt=$5
long_opt=-O0
long_lines=5000
obj=$dir/obj
mkdir -p "$dir"

# Translate to C++
echo "coverage_build: $top"
verilator --cc --exe --main --timing --assert --coverage-line --coverage-user -Wno-fatal -Wno-lint -Wno-style \
  --output-split 20000 -f "$files" --top-module "$top" -Mdir "$obj" < /dev/null || exit 1

# Find the files that hold a long initial-block coroutine, the test bodies.
# They run once, and gcc takes minutes over each above -O0.
long=""
if [ "$opt" != "$long_opt" ]; then
  long=$(awk -v limit="$long_lines" '
    FNR == 1 { start = 0 }
    /^VlCoroutine .*_eval_initial__/ { start = FNR }
    /^}$/ && start { if (FNR - start > limit) hit[FILENAME] = 1; start = 0 }
    END { for (name in hit) { sub(/.*\//, "", name); sub(/\.cpp$/, ".o", name); print name } }' "$obj"/*.cpp \
    | sort | tr '\n' ' ')
fi
echo "coverage_build: $top at $opt, $(wc -w <<< "$long") files of long initial blocks at $long_opt: $long"

# Compile those files against the plain header, because gcc refuses the
# precompiled one built at another optimization level. Clear OPT, which the
# Verilator make file adds to every compile.
for kind in fast slow; do
  echo "#include \"V${top}__pch.h\"" > "$obj/V${top}__pch.h.$kind"
done
env -u OPT make -s -C "$obj" -f "V$top.mk" "OPT_FAST=\$(if \$(filter $long,\$@),$long_opt,$opt)" \
  OPT_SLOW="$long_opt" OPT_GLOBAL="$library_opt" < /dev/null
