#!/usr/bin/env bash
# Run the mutant table
#
# Usage: run.sh [UNIT|ID ...]   (no argument runs every row)
# JOBS rows run at once (default the core count), each in its own copy under
# BUILD, the longest first by the run times of DURATIONS.
set -u
ROOT=$(cd "$(dirname "$0")/../.." && pwd)
TABLE=$ROOT/dv/mutants/mutants.tsv
BUILD=${BUILD:-$ROOT/build/mutants}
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
  [ ${#SELECT[@]} -eq 0 ] && return 0
  for name in "${SELECT[@]}"; do
    if [ "$name" = "$id" ] || [ "$name" = "$unit" ]; then
      return 0
    fi
  done
  return 1
}

# Folder of a testbench top, as the test runner finds it
bench_dir() {
  local top=$1 dir
  for dir in "$ROOT"/dv/unit/*/ "$ROOT"/dv/frer/; do
    [ -f "$dir$top.sv" ] && { echo "${dir#"$ROOT"/}"; return 0; }
  done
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
  local current changed dir rc verdict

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

  dir=$(bench_dir "$top") || {
    echo "$id $unit $class $file:$line $op $test: NOBUILD (no testbench $top)" > "$work/verdict"
    return
  }

  # Run the row's test inside the copy
  local start=$SECONDS
  (cd "$work" && timeout "$TIMEOUT" "$SIM_RUN" "${dir}files.f" "$top" "$name" "$SEED" "$work/sim") \
    > "$log" 2>&1
  rc=$?
  echo "$((SECONDS - start)) mutant $id" >> "$BUILD/seconds.txt"
  verdict=$(verdict_of "$rc" "$log")
  if [ "$verdict" = SURVIVED ] && [ -n "$waiver" ]; then
    verdict="WAIVED ($waiver)"
  fi
  echo "$id $unit $class $file:$line $op $test: $verdict" > "$work/verdict"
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
nobuild=0
timeout=0
noresult=0
gone=0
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
    NOBUILD*) nobuild=$((nobuild + 1)) ;;
    TIMEOUT*) timeout=$((timeout + 1)) ;;
    GONE*) gone=$((gone + 1)) ;;
    *) noresult=$((noresult + 1)) ;;
  esac
done

echo "$killed killed, $survived survived, $waived waived, $timeout timeout, $nobuild nobuild, $gone gone, $noresult noresult"
# Fail on a row whose line no longer holds its text, because text that moved needs its new
# line in the table and a row whose line is gone leaves the table
[ "$gone" -eq 0 ] || echo "mutants: give each gone row its new line, or take it out of the table"
[ "$survived" -eq 0 ] && [ "$timeout" -eq 0 ] && [ "$noresult" -eq 0 ] && [ "$gone" -eq 0 ]
