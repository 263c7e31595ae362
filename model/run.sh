#!/usr/bin/env bash
# FRER model checks
set -euo pipefail

here="$(cd "$(dirname "${BASH_SOURCE[0]}")" && pwd)"
BUILD="${BUILD:-build/model}"
THREADS="${THREADS:-2}"
LIMIT_SECONDS="${LIMIT_SECONDS:-300}"
mkdir -p "$BUILD"

# Build and run one model; its copy may have constants changed by sed expressions
check() {
  local name="$1" model="$2"
  shift 2
  local source="$BUILD/$name.m"
  sed "$@" "$here/$model" > "$source"

  echo "model: $name, translating"
  # Negative loop steps need a signed value type, so do not let rumur pick one
  if ! rumur --quiet --threads "$THREADS" --value-type int16_t \
      --output "$BUILD/$name.c" "$source"; then
    echo "model: $name cannot be translated"
    return 1
  fi
  echo "model: $name, compiling"
  if ! cc -std=gnu11 -O2 -mcx16 -pthread -o "$BUILD/$name" "$BUILD/$name.c"; then
    echo "model: $name cannot be compiled"
    return 1
  fi

  echo "model: $name, checking"
  local start status=0
  start=$(date +%s)
  timeout "$LIMIT_SECONDS" "$BUILD/$name" > "$BUILD/$name.log" 2>&1 || status=$?
  local seconds=$(( $(date +%s) - start ))
  local explored
  explored=$(grep -Eo '[0-9]+ states, [0-9]+ rules fired' "$BUILD/$name.log" | tail -n 1 || true)

  if [ "$status" -eq 124 ]; then
    echo "model: $name FAILED, still running after $LIMIT_SECONDS s"
    return 1
  fi
  if [ "$status" -ne 0 ] || ! grep -q 'No error found' "$BUILD/$name.log"; then
    echo "model: $name FAILED after $seconds s, see $BUILD/$name.log"
    grep -A 2 'error trace for the error' "$BUILD/$name.log" | sed -n '3p' || true
    return 1
  fi
  echo "model: $name passed, $explored in $seconds s"
}

failed=0
check pipe frer_pipe.m -e '' || failed=1
check pipe_one_stream frer_pipe.m \
  -e 's/^  REQUEST_STREAMS: 2;/  REQUEST_STREAMS: 1;/' \
  -e 's/^  REQUEST_SETS: 9;/  REQUEST_SETS: 4;/' || failed=1
check ops frer_ops.m -e '' || failed=1

if [ "$failed" -ne 0 ]; then
  echo "model: FAILED"
  exit 1
fi
echo "model: all checks passed"
