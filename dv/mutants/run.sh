#!/usr/bin/env bash
# Run the mutant table
#
# Usage: run.sh [UNIT|ID ...]   (no argument runs every row)
set -u
ROOT=$(cd "$(dirname "$0")/../.." && pwd)
TABLE=$ROOT/dv/mutants/mutants.tsv
BUILD=${BUILD:-$ROOT/build/mutants}
SIM_RUN=${SIM_RUN:?SIM_RUN names the one-test command}
SEED=${SEED:-1}
TIMEOUT=${TIMEOUT:-900}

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

# Unit folder of a testbench top, as the test runner finds it
bench_dir() {
  local top=$1 dir
  for dir in "$ROOT"/dv/unit/*/; do
    [ -f "$dir$top.sv" ] && { basename "$dir"; return 0; }
  done
  return 1
}

SELECT=("$@")
killed=0
survived=0
waived=0
nobuild=0
gone=0
mkdir -p "$BUILD"
echo "mutants: table $TABLE"

while IFS=$'\t' read -r id unit class file line op old new test waiver; do
  [ "$id" = id ] && continue
  [ -n "$id" ] || continue
  wanted "$id" "$unit" || continue
  top=${test%%.*}
  name=${test#*.}
  work=$BUILD/$id
  log=$work/run.log

  # Fresh copy of the sources
  rm -rf "$work"
  mkdir -p "$work"
  cp -r "$ROOT/rtl" "$ROOT/dv" "$work/"

  # The old text must still be on its line
  current=$(sed -n "${line}p" "$work/$file" | sed -e 's/^[[:space:]]*//' -e 's/[[:space:]]*$//')
  if [ "$current" != "$old" ]; then
    echo "$id $unit $test: line gone ($file:$line)"
    gone=$((gone + 1))
    continue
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
    echo "$id $unit $test: NOBUILD (change is not one line)"
    nobuild=$((nobuild + 1))
    continue
  fi

  # Build check, since a copy that does not compile kills nothing
  dir=$(bench_dir "$top") || { echo "$id $unit $test: no testbench $top"; nobuild=$((nobuild + 1)); continue; }
  if ! (cd "$work" && verilator --lint-only -Wno-fatal -Wno-lint -Wno-style --timing \
      -f "dv/unit/$dir/files.f" --top-module "$top") > "$work/build.log" 2>&1; then
    echo "$id $unit $test: NOBUILD (see $work/build.log)"
    nobuild=$((nobuild + 1))
    continue
  fi

  # Run the row's test inside the copy
  (cd "$work" && timeout "$TIMEOUT" "$SIM_RUN" "dv/unit/$dir/files.f" "$top" "$name" "$SEED" "$work/sim") \
    > "$log" 2>&1
  rc=$?
  if [ $rc -eq 124 ]; then
    verdict="KILLED (time-out)"
  elif grep -q '^RESULT FAIL' "$log"; then
    verdict="KILLED ($(grep -m 1 '^RESULT FAIL' "$log" | cut -c 13-))"
  elif [ $rc -eq 0 ] && grep -q '^RESULT PASS' "$log"; then
    verdict=SURVIVED
  elif grep -q '^RESULT PASS' "$log"; then
    verdict="KILLED (error after the pass line)"
  else
    verdict="KILLED (no result line, see $log)"
  fi
  case "$verdict" in
    SURVIVED)
      if [ -n "${waiver:-}" ]; then
        verdict="SURVIVED, waived: $waiver"
        waived=$((waived + 1))
      else
        survived=$((survived + 1))
      fi
      ;;
    *) killed=$((killed + 1)) ;;
  esac
  echo "$id $unit $class $file:$line $op $test: $verdict"
done < "$TABLE"

[ "$gone" -gt 0 ] && echo "mutants: $gone rows whose line is gone"
echo "$killed killed, $survived survived, $waived waived, $nobuild nobuild"
[ "$survived" -eq 0 ]
