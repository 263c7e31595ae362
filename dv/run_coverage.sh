#!/usr/bin/env bash
# Build every testbench in Verilator with coverage, run its tests and summarize
set -u
BUILD=${BUILD:-build/coverage}
JOBS=${JOBS:-2}
SEED=${SEED:-1}
# Compile the generated C++ of a testbench at -O0, or at FAST_OPT when its
# recorded coverage runs take more than FAST_ABOVE CPU-seconds in all, and
# the Verilator library at -O2. Only a long-running testbench gains more from
# the faster runs than its optimized build costs.
OPT=${OPT:--O0}
FAST_OPT=${FAST_OPT:--O2}
FAST_ABOVE=${FAST_ABOVE:-600}
LIBRARY_OPT=${LIBRARY_OPT:--O2}
SKIP=${SKIP:-dv/tests/coverage_skip.txt}
DURATIONS=${DURATIONS:-dv/tests/durations.txt}
mkdir -p "$BUILD"
[ -f "$DURATIONS" ] || DURATIONS=/dev/null
if [ -n "${FULL:-}" ]; then
  SKIP=/dev/null
else
  echo "coverage: leaving out the tests of $SKIP (FULL=1 runs them)"
fi
status=0

# Check that every left-out test gives its reason
if awk '!/^#/ && NF == 1 {print "coverage: " $1 " is left out with no reason"; bad = 1} END {exit bad}' "$SKIP"; then
  :
else
  status=1
fi

# List every bench and test as: bench, file list, top module, test
: > "$BUILD/runs.txt"
while read -r bench files top list; do
  if [ -n "${BENCHES:-}" ] && [[ " $BENCHES " != *" $bench "* ]]; then
    continue
  fi
  [ -f "$list" ] || { echo "coverage: $bench has no test list $list"; status=1; continue; }
  awk -v top="$top" '!/^#/ && index($1, top ".") == 1 {print substr($1, length(top) + 2)}' "$SKIP" > "$BUILD/$bench.skip"
  grep -v '^#' "$list" | awk 'NF {print $1}' | sort -u | grep -vxF -f "$BUILD/$bench.skip" \
    | awk -v bench="$bench" -v files="$files" -v top="$top" '{print bench, files, top, $1}' >> "$BUILD/runs.txt"
done < <(bash dv/benches.sh)
echo "coverage: $(wc -l < "$BUILD/runs.txt") tests, $JOBS at a time"

# Start the longest runs first, by the coverage run times of DURATIONS. A test
# with no recorded time goes first, because a new test may be long.
awk 'FILENAME == ARGV[1] {
       if ($1 ~ /^[0-9]+$/ && $2 == "coverage") known[$3] = $1
       next
     }
     {
       label = $3 "." $4
       print ((label in known) ? known[label] : 999999), $0
     }' "$DURATIONS" "$BUILD/runs.txt" | sort -s -k1,1nr | cut -d ' ' -f 2- > "$BUILD/runs.sorted"

# Write one make file that builds every bench and runs every test, so the
# builds and the runs share the job slots. The bench of the longest test
# builds first. Every target is phony, so a new run rebuilds and reruns all.
makefile=$BUILD/coverage.mk
targets=$(awk -v build="$BUILD" '!seen[$1]++ {printf " %s/%s/obj/V%s", build, $1, $3}' "$BUILD/runs.sorted"
  awk -v build="$BUILD" '{printf " %s/%s/%s.dat", build, $1, $4}' "$BUILD/runs.sorted")
{
  echo "SHELL := /bin/bash"
  echo ".PHONY: all$targets"
  echo "all:$targets"
  awk '!seen[$1]++ {print $1, $2, $3}' "$BUILD/runs.sorted" | while read -r bench files top; do
    dir=$BUILD/$bench
    recorded=$(awk -v top="$top" '$1 ~ /^[0-9]+$/ && $2 == "coverage" && index($3, top ".") == 1 {sum += $1}
                 END {print sum + 0}' "$DURATIONS")
    bench_opt=$OPT
    [ "$recorded" -gt "$FAST_ABOVE" ] && bench_opt=$FAST_OPT
    echo
    echo "$dir/obj/V$top:"
    echo "	@mkdir -p $dir"
    echo "	@echo \"coverage: building $bench at $bench_opt, its recorded runs $recorded s\""
    echo "	+@bash dv/coverage_build.sh $dir $files $top $bench_opt $LIBRARY_OPT > $dir.build.log 2>&1 \\"
    echo "	  || { echo \"coverage: $bench does not build (see $dir.build.log)\"; exit 1; }"
  done
  while read -r bench files top test; do
    dir=$BUILD/$bench
    echo
    echo "$dir/$test.dat: $dir/obj/V$top"
    echo "	@echo \"coverage: $top.$test\""
    echo "	@rm -f \$@; start=\$\$SECONDS; $dir/obj/V$top +TEST=$test +SEED=$SEED +verilator+rand+reset+2 +verilator+seed+$SEED \\"
    echo "	  +verilator+coverage+file+\$@ > $dir/$test.log 2>&1; \\"
    echo "	  echo \"\$\$((SECONDS - start)) coverage $top.$test\" >> $BUILD/seconds.txt"
  done < "$BUILD/runs.sorted"
} > "$makefile"

# Build and run, going on past a bench that does not build
: > "$BUILD/seconds.txt"
make -k -j "$JOBS" -f "$makefile" all || status=1
sort -k1,1nr "$BUILD/seconds.txt" -o "$BUILD/seconds.txt"
echo "coverage: run times in $BUILD/seconds.txt, longest $(head -n 1 "$BUILD/seconds.txt")"

# A test without coverage data fails the run
dats=()
while read -r bench files top test; do
  if [ -s "$BUILD/$bench/$test.dat" ]; then
    dats+=("$BUILD/$bench/$test.dat")
  else
    echo "coverage: $top.$test left no coverage data (see $BUILD/$bench/$test.log)"
    status=1
  fi
done < "$BUILD/runs.sorted"

# Merge and report the design files only
if [ ${#dats[@]} -eq 0 ]; then
  echo "coverage: no coverage data"
  exit 1
fi
verilator_coverage --write-info "$BUILD/merged.info" "${dats[@]}"
verilator_coverage --annotate "$BUILD/annotated" "${dats[@]}" > /dev/null

# Merge each testbench's runs for its covergroup bins
bench_args=()
while read -r bench; do
  bench_dats=()
  for dat in "${dats[@]}"; do
    [[ "$dat" == "$BUILD/$bench/"* ]] && bench_dats+=("$dat")
  done
  [ ${#bench_dats[@]} -gt 0 ] || continue
  verilator_coverage --write "$BUILD/$bench.cov" "${bench_dats[@]}"
  bench_args+=(--bench "$bench=$BUILD/$bench.cov")
done < <(awk '!seen[$1]++ {print $1}' "$BUILD/runs.sorted")

# Report each top's own RTL against the target
python3 dv/coverage_summary.py "$BUILD/merged.info" --part sag_top=rtl/sag.f --part "FRER=rtl/sag_frer.f-rtl/sag.f" \
  --skip "$SKIP" "${bench_args[@]}" || status=1
exit $status
