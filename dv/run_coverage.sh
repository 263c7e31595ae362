#!/usr/bin/env bash
# Build every testbench in Verilator with coverage, run its tests and summarize
set -u
BUILD=${BUILD:-build/coverage}
JOBS=${JOBS:-2}
SEED=${SEED:-1}
mkdir -p "$BUILD"
[ -n "${FULL:-}" ] || echo "coverage: leaving out the top-level tests of dv/tests/coverage_skip.txt (FULL=1 runs them)"
status=0

# Build one testbench and run its listed tests
run_bench() {
  local name=$1 files=$2 top=$3 list=$4
  local dir="$BUILD/$name"
  echo "coverage: building $name"
  # Compile the C++ unoptimized, because the wide XOR networks make files too large to optimize quickly
  if ! verilator --binary --timing --assert --coverage-line --coverage-user -Wno-fatal -Wno-lint -Wno-style \
      --output-split 20000 -MAKEFLAGS OPT_FAST=-O0 -MAKEFLAGS OPT_SLOW=-O0 -MAKEFLAGS OPT_GLOBAL=-O0 \
      -f "$files" --top-module "$top" -Mdir "$dir/obj" -j "$JOBS" < /dev/null > "$dir.build.log" 2>&1; then
    echo "coverage: $name does not build"
    return 1
  fi
  local skip=/dev/null
  [ "$name" = top ] && [ -z "${FULL:-}" ] && skip=dv/tests/coverage_skip.txt
  local tests
  tests=$(grep -v '^#' "$list" | awk 'NF {print $1}' | sort -u | grep -vxF -f <(grep -v '^#' "$skip"))
  echo "$tests" | xargs -P "$JOBS" -I{} bash -c 'echo "coverage: '"$name"'.{}"; rm -f "$0/{}.dat"; "$0/obj/V$1" +TEST={} +SEED="$2" \
        +verilator+rand+reset+2 +verilator+seed+"$2" +verilator+coverage+file+"$0/{}.dat" > "$0/{}.log" 2>&1 || true' \
        "$dir" "$top" "$SEED"

  # A test without coverage data fails the run
  local test missing=0
  for test in $tests; do
    if [ ! -s "$dir/$test.dat" ]; then
      echo "coverage: $name.$test left no coverage data (see $dir/$test.log)"
      missing=1
    fi
  done
  return $missing
}

while read -r bench files top list; do
  mkdir -p "$BUILD/$bench"
  run_bench "$bench" "$files" "$top" "$list" || status=1
done < <(bash dv/benches.sh)

# Merge and report the design files only
dats=$(find "$BUILD" -name '*.dat')
if [ -z "$dats" ]; then
  echo "coverage: no coverage data"
  exit 1
fi
verilator_coverage --write-info "$BUILD/merged.info" $dats
verilator_coverage --write "$BUILD/merged.cov" $dats
verilator_coverage --annotate "$BUILD/annotated" $dats > /dev/null
python3 dv/coverage_summary.py "$BUILD/merged.info" rtl/ "$BUILD/merged.cov" || status=1
exit $status
