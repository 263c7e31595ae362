#!/usr/bin/env bash
# Run the seeded tests of the testbenches on many seeds
set -u
BUILD=${BUILD:-build/regress}
JOBS=${JOBS:-2}
SEEDS=${SEEDS:?SEEDS gives the number of seeds}
SIM_RUN=${SIM_RUN:?SIM_RUN names the one-test command}
TIMEOUT=${TIMEOUT:-1800}
LIST=${LIST:-dv/tests/regress.txt}
ONLY=${ONLY:-}

mkdir -p "$BUILD"
if [ ! -f "$LIST" ]; then
  echo "regress: no list $LIST"
  exit 1
fi

# Read the file list, top module and test list of every testbench
declare -A bench_files bench_top bench_list
while read -r bench files top list; do
  bench_files[$bench]=$files
  bench_top[$bench]=$top
  bench_list[$bench]=$list
done < <(bash dv/benches.sh)

# Expand each row, BENCH.PATTERN, against the test list of its testbench
jobs_file="$BUILD/jobs.txt"
: > "$jobs_file"
labels=()
while read -r entry rest; do
  case "$entry" in ""|\#*) continue ;; esac
  case "$rest" in ""|\#*) ;; *) echo "regress: $LIST: unexpected '$rest' after $entry"; exit 1 ;; esac
  bench=${entry%%.*}
  pattern=${entry#*.}
  if [ "$bench" = "$entry" ] || [ -z "$pattern" ]; then
    echo "regress: $LIST: $entry does not name a testbench, as in top.commit_random"
    exit 1
  fi
  if [ -z "${bench_list[$bench]:-}" ]; then
    echo "regress: $LIST: $bench is not a testbench of dv/benches.sh"
    exit 1
  fi
  matched=0
  while read -r name; do
    # shellcheck disable=SC2254
    case "$name" in $pattern) ;; *) continue ;; esac
    matched=1
    labels+=("$bench.$name")
  done < <(awk '!/^#/ && NF && !seen[$1]++ {print $1}' "${bench_list[$bench]}")
  if [ "$matched" -eq 0 ]; then
    echo "regress: $entry matches no test of ${bench_list[$bench]}"
    exit 1
  fi
done < "$LIST"
mapfile -t labels < <(printf '%s\n' "${labels[@]}" | awk 'NF && !seen[$0]++')
if [ -n "$ONLY" ]; then
  mapfile -t labels < <(printf '%s\n' "${labels[@]}" | while read -r label; do
    [[ "$label" == *$ONLY* ]] && echo "$label"
  done)
fi
if [ "${#labels[@]}" -eq 0 ]; then
  echo "regress: no test selected"
  exit 1
fi

# Write one job per test and seed
for seed in $(seq 1 "$SEEDS"); do
  for label in "${labels[@]}"; do
    bench=${label%%.*}
    echo "$bench ${bench_files[$bench]} ${bench_top[$bench]} ${label#*.} $seed" >> "$jobs_file"
  done
done
total=$(wc -l < "$jobs_file")
echo "regress: ${#labels[@]} tests on seeds 1 to $SEEDS, $total runs, $JOBS at a time"

# Run one test on one seed and classify its log
#
# A run on a seed other than 1 must print a draw line, because the regression is only worth
# its time for tests whose stimulus the seed changes. Seed 1 keeps the written case.
run_seed() {
  local bench=$1 files=$2 top=$3 name=$4 seed=$5
  local label="$bench.$name"
  local work="$BUILD/$bench/$name.seed$seed"
  local log="$work/run.log"
  local status=FAIL
  local reason=""
  local begin=$SECONDS
  mkdir -p "$work"
  rm -f "$log" "$work/status"
  timeout "$TIMEOUT" "$SIM_RUN" "$files" "$top" "$name" "$seed" "$work" > "$log" 2>&1
  local rc=$?
  [ $rc -eq 124 ] && echo "TIMEOUT" >> "$log"

  # Check the outcome, then the draws
  if [ ! -s "$log" ]; then
    reason="empty or missing log"
  elif [ $rc -eq 124 ]; then
    reason="time-out after $TIMEOUT s"
  elif grep -q '^RESULT FAIL' "$log"; then
    reason=$(grep -m 1 '^RESULT FAIL' "$log")
  elif ! grep -q '^RESULT PASS' "$log"; then
    reason="no RESULT line"
  elif [ $rc -ne 0 ]; then
    reason="exit code $rc"
  elif [ "$seed" -ne 1 ] && ! grep -Eq '^\[[0-9]+\] draw .+ [0-9]+$' "$log"; then
    reason="$label drew nothing from the seed (no draw line)"
  else
    status=PASS
  fi
  local seconds=$((SECONDS - begin))
  echo "$seconds $label $seed" >> "$BUILD/seconds.txt"
  echo "$status $label seed=$seed $seconds s${reason:+, $reason}" | tee "$work/status"
}
export -f run_seed
export BUILD SIM_RUN TIMEOUT

: > "$BUILD/seconds.txt"
xargs -P "$JOBS" -L 1 bash -c 'run_seed "$0" "$1" "$2" "$3" "$4"' < "$jobs_file" \
  | tee "$BUILD/results.txt"

# Report the run time of each test per seed, for planning longer runs
echo "regress: seconds per run, mean and longest over the seeds"
awk '{ sum[$2] += $1; runs[$2]++; if ($1 > most[$2]) most[$2] = $1 }
     END { for (label in sum) printf "  %-45s %6.1f %5d\n", label, sum[label] / runs[label], most[label] }' \
  "$BUILD/seconds.txt" | sort -k1,1
echo "regress: $(awk '{ total += $1 } END { print total + 0 }' "$BUILD/seconds.txt") s in all runs"

# Summarize
passed=$(grep -c '^PASS ' "$BUILD/results.txt")
failed=$((total - passed))
echo "regress: $passed passed, $failed failed of $total runs"
if [ "$failed" -ne 0 ]; then
  echo "failing runs:"
  while read -r bench _ _ name seed; do
    line=$(awk -v key="$bench.$name seed=$seed" '$2 " " $3 == key' "$BUILD/results.txt")
    case "$line" in
      PASS*) ;;
      "") echo "  $bench.$name seed=$seed, no status" ;;
      *) echo "  $bench.$name seed=$seed${line#* * * * s}" ;;
    esac
  done < "$jobs_file"
  exit 1
fi
