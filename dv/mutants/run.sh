#!/usr/bin/env bash
# Run the mutant table
#
# Usage: run.sh [UNIT|ID ...]   (no argument runs every row but those of PENDING)
# JOBS rows run at once (default the core count), each in its own copy under
# BUILD, the longest first by the run times of DURATIONS. Every test named by a
# chosen row first runs once on an unchanged copy.
set -u
ROOT=$(cd "$(dirname "$0")/../.." && pwd)
TABLE=$ROOT/dv/mutants/mutants.tsv
PENDING=${PENDING:-$ROOT/dv/mutants/pending.txt}
KNOWN=${KNOWN:-$ROOT/dv/mutants/known.txt}
BUILD=${BUILD:-$ROOT/build/mutants}
mkdir -p "$BUILD" && BUILD=$(cd "$BUILD" && pwd)
SIM_RUN=${SIM_RUN:?SIM_RUN names the one-test command}
SEED=${SEED:-1}
TIMEOUT=${TIMEOUT:-900}
JOBS=${JOBS:-$(nproc)}
DURATIONS=${DURATIONS:-$ROOT/dv/tests/durations.txt}
[ -f "$DURATIONS" ] || DURATIONS=/dev/null

# The one-test command is given relative to the repository, the copy has no tools
case "$SIM_RUN" in
  /*) ;;
  *) [ -e "$ROOT/$SIM_RUN" ] && SIM_RUN=$ROOT/$SIM_RUN ;;
esac

wanted() {
  local id=$1 unit=$2
  local name
  [ ${#SELECT[@]} -eq 0 ] && ! pending_reason "$unit" > /dev/null && return 0
  for name in "${SELECT[@]}"; do
    if [ "$name" = "$id" ] || [ "$name" = "$unit" ]; then
      return 0
    fi
  done
  return 1
}

# Reason why a unit's rows are left out of a full run, if it is listed
pending_reason() {
  local unit=$1 name reason
  [ -f "$PENDING" ] || return 1
  while read -r name reason; do
    case "$name" in ""|\#*) continue ;; esac
    [ "$name" = "$unit" ] && { echo "$reason"; return 0; }
  done < "$PENDING"
  return 1
}

# Reason why a surviving row is a listed known issue, if it is listed
known_reason() {
  local id=$1 name reason
  [ -f "$KNOWN" ] || return 1
  while read -r name reason; do
    case "$name" in ""|\#*) continue ;; esac
    [ "$name" = "$id" ] && { echo "$reason"; return 0; }
  done < "$KNOWN"
  return 1
}

# Keep the first 2 MB and the last 200 kB of a run's output. A mutant that makes
# a test print an error every cycle until the watchdog wrote logs of over 10 GB.
keep_ends() {
  head -c 2000000
  tail -c 200000
}

# File list of a testbench top, from the testbench list that the test runner reads
bench_files() {
  local top=$1 bench files bench_top list
  while read -r bench files bench_top list; do
    [ "$bench_top" = "$top" ] && { echo "$files"; return 0; }
  done < <(cd "$ROOT" && bash dv/benches.sh)
  return 1
}

# Verdict of one finished run from its exit code and log.
# Only a RESULT FAIL line (the cycle watchdog prints one) or a run-time error
# or assertion message is a kill. A compile error with no test run is NOBUILD,
# and the wall-clock limit is TIMEOUT. Neither is a kill.
verdict_of() {
  local rc=$1 log=$2
  if [ "$rc" -eq 124 ]; then
    echo "TIMEOUT (${TIMEOUT} s wall clock)"
  elif grep -q '^RESULT FAIL' "$log"; then
    echo "KILLED ($(grep -m 1 '^RESULT FAIL' "$log" | cut -c 13-))"
  elif grep -qE '^(ERROR|FATAL):' "$log"; then
    echo "KILLED ($(grep -m 1 -E '^(ERROR|FATAL):' "$log" | cut -c 1-100))"
  elif grep -qE '^[^ ]+:[0-9]+: error:' "$log" && ! grep -q '^RESULT' "$log"; then
    echo "NOBUILD ($(grep -m 1 -E '^[^ ]+:[0-9]+: error:' "$log" | cut -c 1-100))"
  elif [ "$rc" -eq 0 ] && grep -q '^RESULT PASS' "$log"; then
    echo SURVIVED
  else
    echo "NORESULT (exit $rc, no result line, see $log)"
  fi
}

# Copy, mutate and run one row; writes the verdict line to its folder
run_row() {
  local id=$1 unit=$2 class=$3 file=$4 line=$5 op=$6 old=$7 new=$8 test=$9 waiver=${10}
  local top=${test%%.*}
  local name=${test#*.}
  local work=$BUILD/$id
  local log=$work/run.log
  local current changed files rc verdict reason

  # Fresh copy of the sources
  rm -rf "$work"
  mkdir -p "$work"
  cp -r "$ROOT/rtl" "$ROOT/dv" "$work/"

  # The old text must still be on its line
  current=$(sed -n "${line}p" "$work/$file" | sed -e 's/^[[:space:]]*//' -e 's/[[:space:]]*$//')
  if [ "$current" != "$old" ]; then
    echo "$id $unit $class $file:$line $op $test: GONE (line no longer holds the old text)" > "$work/verdict"
    return
  fi

  # Apply the one-line change, keeping the indentation
  OLD="$old" NEW="$new" LINE="$line" python3 - "$work/$file" <<'PY'
import os, sys
path = sys.argv[1]
lines = open(path).read().split("\n")
index = int(os.environ["LINE"]) - 1
text = lines[index]
indent = text[: len(text) - len(text.lstrip())]
lines[index] = indent + os.environ["NEW"]
open(path, "w").write("\n".join(lines))
PY
  changed=$(diff "$ROOT/$file" "$work/$file" | grep -c '^[<>]')
  if [ "$changed" -ne 2 ]; then
    echo "$id $unit $class $file:$line $op $test: NOBUILD (change is not one line)" > "$work/verdict"
    return
  fi

  files=$(bench_files "$top") || {
    echo "$id $unit $class $file:$line $op $test: NOBUILD (no testbench $top)" > "$work/verdict"
    return
  }

  # A test that fails on the unchanged RTL can kill nothing
  if [ "$(cat "$BUILD/baseline/$test/verdict" 2>/dev/null)" != PASS ]; then
    echo "$id $unit $class $file:$line $op $test: NOBASELINE (the test does not pass on the unchanged RTL)" \
      > "$work/verdict"
    return
  fi

  # Run the row's test inside the copy
  local start=$SECONDS
  (cd "$work" && timeout "$TIMEOUT" "$SIM_RUN" "$files" "$top" "$name" "$SEED" "$work/sim") 2>&1 \
    | keep_ends > "$log"
  rc=${PIPESTATUS[0]}
  echo "$((SECONDS - start)) mutant $id" >> "$BUILD/seconds.txt"
  verdict=$(verdict_of "$rc" "$log")
  if [ "$verdict" = SURVIVED ] && [ -n "$waiver" ]; then
    verdict="WAIVED ($waiver)"
  elif [ "$verdict" = SURVIVED ] && reason=$(known_reason "$id"); then
    verdict="KNOWN-SURVIVED ($reason)"
  fi
  echo "$id $unit $class $file:$line $op $test: $verdict" > "$work/verdict"

  # Drop the copy and keep the log and the verdict
  rm -rf "$work/rtl" "$work/dv" "$work/sim" "$work/cache"
}

# Run one test on an unchanged copy; writes PASS or the reason it failed
run_baseline() {
  local test=$1
  local top=${test%%.*}
  local name=${test#*.}
  local work=$BUILD/baseline/$test
  local log=$work/run.log
  local files rc
  rm -rf "$work"
  mkdir -p "$work"
  files=$(bench_files "$top") || { echo "no testbench $top" > "$work/verdict"; return; }
  (cd "$BUILD/baseline/src" && timeout "$TIMEOUT" "$SIM_RUN" "$files" "$top" "$name" "$SEED" "$work/sim") \
    > "$log" 2>&1
  rc=$?
  if [ "$rc" -eq 0 ] && grep -q '^RESULT PASS' "$log" && ! grep -q '^RESULT FAIL' "$log"; then
    echo PASS > "$work/verdict"
  elif [ "$rc" -eq 124 ]; then
    echo "TIMEOUT (${TIMEOUT} s wall clock)" > "$work/verdict"
  else
    echo "FAIL (exit $rc, see $log)" > "$work/verdict"
  fi
}

SELECT=("$@")
mkdir -p "$BUILD"
echo "mutants: table $TABLE, $JOBS rows at a time, seed $SEED"

# Keep the rows in table order for the report
ids=()
while IFS=$'\t' read -r id unit rest; do
  [ "$id" = id ] && continue
  [ -n "$id" ] || continue
  wanted "$id" "$unit" || continue
  ids+=("$id")
done < "$TABLE"

# Run each chosen row's test once on the unchanged sources
rm -rf "$BUILD/baseline"
mkdir -p "$BUILD/baseline/src"
cp -r "$ROOT/rtl" "$ROOT/dv" "$BUILD/baseline/src/"
while IFS=$'\t' read -r id unit class file line op old new test waiver; do
  [ "$id" = id ] && continue
  [ -n "$id" ] || continue
  wanted "$id" "$unit" || continue
  echo "$test"
done < "$TABLE" | sort -u > "$BUILD/baseline/tests.txt"
echo "mutants: $(wc -l < "$BUILD/baseline/tests.txt") tests on the unchanged RTL first"
while read -r test; do
  while [ "$(jobs -rp | wc -l)" -ge "$JOBS" ]; do
    wait -n
  done
  run_baseline "$test" &
done < "$BUILD/baseline/tests.txt"
wait
while read -r test; do
  echo "mutants: baseline $test: $(cat "$BUILD/baseline/$test/verdict")"
done < "$BUILD/baseline/tests.txt"

# Order the rows longest first. A row with no recorded time goes first.
awk -F '\t' 'FILENAME == ARGV[1] {
       split($0, field, " ")
       if (field[1] ~ /^[0-9]+$/ && field[2] == "mutant") known[field[3]] = field[1]
       next
     }
     $1 != "id" && $1 != "" {print ((($1) in known) ? known[$1] : 999999) "\t" $0}' \
  "$DURATIONS" "$TABLE" | sort -s -t $'\t' -k1,1nr | cut -f 2- > "$BUILD/rows.sorted"

# Start the rows, at most JOBS at once
: > "$BUILD/seconds.txt"
while IFS=$'\t' read -r id unit class file line op old new test waiver; do
  wanted "$id" "$unit" || continue
  while [ "$(jobs -rp | wc -l)" -ge "$JOBS" ]; do
    wait -n
  done
  echo "mutants: start $id ($unit, $test)"
  run_row "$id" "$unit" "$class" "$file" "$line" "$op" "$old" "$new" "$test" "${waiver:-}" &
done < "$BUILD/rows.sorted"
wait
sort -k1,1nr "$BUILD/seconds.txt" -o "$BUILD/seconds.txt"

# Report in table order
killed=0
survived=0
waived=0
known=0
nobuild=0
timeout=0
noresult=0
gone=0
nobaseline=0
pending=0
while IFS=$'\t' read -r id unit rest; do
  [ "$id" = id ] && continue
  [ -n "$id" ] || continue
  if [ ${#SELECT[@]} -eq 0 ] && reason=$(pending_reason "$unit"); then
    echo "$id $unit: PENDING, not run ($reason)"
    pending=$((pending + 1))
  fi
done < "$TABLE"
for id in "${ids[@]}"; do
  if [ ! -f "$BUILD/$id/verdict" ]; then
    echo "$id: NORESULT (runner left no verdict)"
    noresult=$((noresult + 1))
    continue
  fi
  text=$(cat "$BUILD/$id/verdict")
  echo "$text"
  case "${text#*: }" in
    KILLED*) killed=$((killed + 1)) ;;
    SURVIVED*) survived=$((survived + 1)) ;;
    WAIVED*) waived=$((waived + 1)) ;;
    KNOWN-SURVIVED*) known=$((known + 1)) ;;
    NOBUILD*) nobuild=$((nobuild + 1)) ;;
    TIMEOUT*) timeout=$((timeout + 1)) ;;
    GONE*) gone=$((gone + 1)) ;;
    NOBASELINE*) nobaseline=$((nobaseline + 1)) ;;
    *) noresult=$((noresult + 1)) ;;
  esac
done

echo "$killed killed, $survived survived, $known survived as listed known issues, $waived waived," \
  "$timeout timeout, $nobuild nobuild, $gone gone, $nobaseline nobaseline, $noresult noresult, $pending pending"
# Fail on a row whose line no longer holds its text, because text that moved needs its new
# line in the table and a row whose line is gone leaves the table
[ "$gone" -eq 0 ] || echo "mutants: give each gone row its new line, or take it out of the table"
[ "$nobaseline" -eq 0 ] || echo "mutants: a row whose test fails on the unchanged RTL is not judged"
[ "$survived" -eq 0 ] && [ "$timeout" -eq 0 ] && [ "$noresult" -eq 0 ] && [ "$gone" -eq 0 ] && [ "$nobaseline" -eq 0 ]
