#!/usr/bin/env bash
# Run every listed test and summarize
set -u
BUILD=${BUILD:-build/test}
JOBS=${JOBS:-2}
SIM_RUN=${SIM_RUN:?SIM_RUN names the one-test command}
SEED=${SEED:-1}
TIMEOUT=${TIMEOUT:-900}
ONLY=${ONLY:-}

mkdir -p "$BUILD"
jobs_file="$BUILD/jobs.txt"
: > "$jobs_file"

# Collect the test lists of the unit and top-level testbenches. A row is a test name,
# then optionally seed=N and the flag known, in either order.
add_list() {
  local dir=$1 files=$2 top=$3 list=$4
  [ -f "$list" ] || return 0
  local name rest word flag test_seed
  while read -r name rest; do
    case "$name" in ""|\#*) continue ;; esac
    flag=-
    test_seed=-
    for word in $rest; do
      case "$word" in
        known) flag=known ;;
        seed=[0-9]*) test_seed=${word#seed=} ;;
        *) echo "run_tests: $list: unknown field '$word' for $name"; exit 1 ;;
      esac
    done
    if [ -n "$ONLY" ] && [[ "$top.$name" != *$ONLY* ]]; then continue; fi
    echo "$files $top $name $flag $test_seed $dir" >> "$jobs_file"
  done < "$list"
}
while read -r bench files top list; do
  add_list "$bench" "$files" "$top" "$list" || exit 1
done < <(bash dv/benches.sh)

# Start the longest tests first, by the run times of DURATIONS. A test with no
# recorded time goes ahead of all others, because a new test may be long.
DURATIONS=${DURATIONS:-dv/tests/durations.txt}
[ -f "$DURATIONS" ] || DURATIONS=/dev/null
awk 'FILENAME == ARGV[1] {
       if ($1 ~ /^[0-9]+$/ && $2 == "test") { seconds = $1; $1 = $2 = ""; sub(/^  /, ""); known[$0] = seconds }
       next
     }
     {
       label = $2 "." $3
       if ($5 != "-") label = label " seed=" $5
       print ((label in known) ? known[label] : 999999) "\t" $0
     }' "$DURATIONS" "$jobs_file" | sort -s -t $'\t' -k1,1nr | cut -f2- > "$jobs_file.sorted"
mv "$jobs_file.sorted" "$jobs_file"

total=$(wc -l < "$jobs_file")
echo "run_tests: $total tests, $JOBS at a time"
if [ "$total" -eq 0 ]; then
  echo "run_tests: no test found"
  exit 1
fi

# Run one test and classify its log
run_one() {
  local files=$1 top=$2 name=$3 flag=$4 test_seed=$5 dir=$6
  local work="$BUILD/$dir/$name"
  local label="$top.$name"
  if [ "$test_seed" = - ]; then
    test_seed=$SEED
  else
    work="$work.seed$test_seed"
    label="$label seed=$test_seed"
  fi
  mkdir -p "$work"
  local status start=$SECONDS
  timeout "$TIMEOUT" "$SIM_RUN" "$files" "$top" "$name" "$test_seed" "$work" > "$work/run.log" 2>&1
  local rc=$?
  echo "$((SECONDS - start)) test $label" >> "$BUILD/seconds.txt"
  if [ $rc -eq 0 ] && grep -q '^RESULT PASS' "$work/run.log" && ! grep -q '^RESULT FAIL' "$work/run.log"; then
    status=PASS
  else
    status=FAIL
  fi
  [ $rc -eq 124 ] && echo "TIMEOUT" >> "$work/run.log"
  if [ "$flag" = known ]; then
    status="KNOWN-$status"
  fi
  echo "$status $label" | tee "$work/status"
}
export -f run_one
export BUILD SIM_RUN SEED TIMEOUT
export -n ONLY

: > "$BUILD/seconds.txt"
xargs -P "$JOBS" -L 1 bash -c 'run_one "$0" "$1" "$2" "$3" "$4" "$5"' < "$jobs_file" > "$BUILD/results.txt"

sort "$BUILD/results.txt"

# Keep this run's times, longest first, to refresh the durations list from
sort -k1,1nr "$BUILD/seconds.txt" -o "$BUILD/seconds.txt"
echo "run_tests: run times in $BUILD/seconds.txt, longest $(head -n 1 "$BUILD/seconds.txt")"
passed=$(grep -c '^PASS' "$BUILD/results.txt")
failed=$(grep -c '^FAIL' "$BUILD/results.txt")
known_fail=$(grep -c '^KNOWN-FAIL' "$BUILD/results.txt")
known_pass=$(grep -c '^KNOWN-PASS' "$BUILD/results.txt")
ran=$((passed + failed + known_fail + known_pass))
if [ "$ran" -ne "$total" ]; then
  echo "run_tests: $((total - ran)) tests left no status"
  failed=$((failed + total - ran))
fi
echo "known issues: $known_fail failing as listed, $known_pass listed but passing"
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
