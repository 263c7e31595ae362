#!/usr/bin/env bash
# Run the random and traffic tests of the top level on many seeds
set -u
BUILD=${BUILD:-build/regress}
JOBS=${JOBS:-2}
SEEDS=${SEEDS:?SEEDS gives the number of seeds}
SIM_RUN=${SIM_RUN:?SIM_RUN names the one-test command}
TIMEOUT=${TIMEOUT:-1800}
LIST=${LIST:-dv/tests/regress.txt}
FILES=dv/tb/files.f
TOP=tb_top

mkdir -p "$BUILD"

# Expand the selection against the top-level test list
names=$(awk '!/^#/ && NF {print $1}' dv/tests/tests.txt | sort -u)
tests=()
while read -r pattern _; do
  case "$pattern" in ""|\#*) continue ;; esac
  matched=0
  for name in $names; do
    # shellcheck disable=SC2254
    case "$name" in $pattern) tests+=("$name"); matched=1 ;; esac
  done
  if [ "$matched" -eq 0 ]; then
    echo "regress: $pattern matches no test of dv/tests/tests.txt"
    exit 1
  fi
done < "$LIST"
mapfile -t tests < <(printf '%s\n' "${tests[@]}" | awk '!seen[$0]++')

# Write one job per test and seed
jobs_file="$BUILD/jobs.txt"
: > "$jobs_file"
for seed in $(seq 1 "$SEEDS"); do
  for name in "${tests[@]}"; do echo "$name $seed" >> "$jobs_file"; done
done
total=$(wc -l < "$jobs_file")
echo "regress: ${#tests[@]} tests on seeds 1 to $SEEDS, $total runs, $JOBS at a time"

# Run one test on one seed
run_seed() {
  local name=$1 seed=$2
  local work="$BUILD/top/$name.seed$seed"
  local status=FAIL
  local begin=$SECONDS
  mkdir -p "$work"
  timeout "$TIMEOUT" "$SIM_RUN" "$FILES" "$TOP" "$name" "$seed" "$work" > "$work/run.log" 2>&1
  local rc=$?
  [ $rc -eq 124 ] && echo "TIMEOUT" >> "$work/run.log"
  if [ $rc -eq 0 ] && grep -q '^RESULT PASS' "$work/run.log" && ! grep -q '^RESULT FAIL' "$work/run.log"; then
    status=PASS
  fi
  echo "$status $name seed=$seed $((SECONDS - begin)) s"
}
export -f run_seed
export BUILD SIM_RUN TIMEOUT FILES TOP

xargs -P "$JOBS" -L 1 bash -c 'run_seed "$0" "$1"' < "$jobs_file" | tee "$BUILD/results.txt"

# Summarize
passed=$(grep -c '^PASS' "$BUILD/results.txt")
failed=$((total - passed))
echo "regress: $passed passed, $failed failed of $total runs"
if [ "$failed" -ne 0 ]; then
  echo "failing runs:"
  while read -r name seed; do
    grep -q "^PASS $name seed=$seed " "$BUILD/results.txt" || echo "  $name seed=$seed"
  done < "$jobs_file"
  exit 1
fi
