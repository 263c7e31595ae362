#!/usr/bin/env bash
# Deliberate faults in copies of the FRER models
set -uo pipefail

# ONLY, a regular expression, runs just the faults whose names match it

here="$(cd "$(dirname "${BASH_SOURCE[0]}")" && pwd)"
BUILD="${BUILD:-build/model}/faults"
THREADS="${THREADS:-2}"
LIMIT_SECONDS="${LIMIT_SECONDS:-300}"
mkdir -p "$BUILD"

# Run one faulty copy and pass only if it fails with the expected message
expect_failure() {
  local name="$1" model="$2" expected="$3"
  shift 3
  if [ -n "${ONLY:-}" ] && ! grep -Eq "$ONLY" <<< "$name"; then
    return 0
  fi
  local source="$BUILD/$name.m"
  sed "$@" "$here/$model" > "$source"
  if cmp -s "$source" "$here/$model"; then
    echo "fault: $name did not change the model"
    return 1
  fi

  rumur --quiet --threads "$THREADS" --value-type int16_t \
    --counterexample-trace full --output "$BUILD/$name.c" "$source" \
    && cc -std=gnu11 -O2 -mcx16 -pthread -o "$BUILD/$name" "$BUILD/$name.c" \
    || { echo "fault: $name cannot be built"; return 1; }

  local start seconds
  start=$(date +%s)
  timeout "$LIMIT_SECONDS" "$BUILD/$name" > "$BUILD/$name.log" 2>&1
  seconds=$(( $(date +%s) - start ))
  local message
  message=$(grep -A 2 'error trace for the error' "$BUILD/$name.log" | sed -n '3p' | sed 's/^[[:space:]]*//')
  if [ -z "$message" ]; then
    echo "fault: $name NOT caught in $seconds s"
    return 1
  fi
  if ! grep -Eq "$expected" <<< "$message"; then
    echo "fault: $name caught by an unexpected check: $message"
    return 1
  fi
  echo "fault: $name caught in $seconds s: $message"
}

failed=0

# Pipeline: the arbiter skips a source whose handle is in flight
expect_failure pipe_skip_rule frer_pipe.m 'waits longer than the bound' \
  -e 's/^  HOLD_TURN: true;/  HOLD_TURN: false;/' || failed=1

# Pipeline: the interlock frees the handle two cycles early
expect_failure pipe_interlock_early frer_pipe.m 'stale read|lost write' \
  -e 's/^    if age <= WRITE_LAG then/    if age <= WRITE_LAG - 2 then/' || failed=1

# Pipeline: the arbiter issues in odd cycles too
expect_failure pipe_odd_issue frer_pipe.m 'RAM read and write in the same cycle|one answer every second cycle' \
  -e 's/^  if phase = 0 then/  if true then/' || failed=1

# Pipeline: the write-back comes in cycle 6, in the phase of the reads
expect_failure pipe_early_write frer_pipe.m 'RAM read and write in the same cycle' \
  -e 's/^  writer := pipe\[WRITE_LAG\];/  writer := pipe[WRITE_LAG - 1];/' || failed=1

# Pipeline: a channel takes a new request while its buffer is full
expect_failure pipe_ready_while_full frer_pipe.m 'buffered, in flight or answered' \
  -e 's/^    if channel_choice(requests, channel) != REQUEST_STREAMS & buffer\[channel\].full then/    if false then/' \
  -e 's/^    if !was_requesting\[channel\] & choice\[channel\] != REQUEST_STREAMS then/    if choice[channel] != REQUEST_STREAMS then/' || failed=1

# Pipeline: the search starts at the last granted source instead of after it
expect_failure pipe_search_from_last frer_pipe.m 'waits longer than the bound' \
  -e 's/candidate := (last + step) % SOURCES;/candidate := (last + step - 1) % SOURCES;/' || failed=1

# Pipeline: the answer is routed by the stream number instead of the channel
expect_failure pipe_answer_routing frer_pipe.m "answer on another channel's port" \
  -e 's/owner := answer.source;/owner := answer.stream;/' || failed=1

# Pipeline: the bounds are tight, one cycle less fails
expect_failure pipe_wait_tight frer_pipe.m 'waits longer than the bound' \
  -e 's/^  REQUEST_STREAMS: 2;/  REQUEST_STREAMS: 1;/' \
  -e 's/^  REQUEST_SETS: 9;/  REQUEST_SETS: 4;/' \
  -e 's/^  WAIT_BOUND: (WRITE_LAG + 1) \* SOURCES - 2;/  WAIT_BOUND: (WRITE_LAG + 1) * SOURCES - 3;/' || failed=1
expect_failure pipe_sweep_tight frer_pipe.m 'sweep overrun' \
  -e 's/^  TICK_PERIOD: 64;/  TICK_PERIOD: 58;/' || failed=1

# Operations: the requester restarts its tags at the reset
expect_failure ops_tag_restart frer_ops.m 'tags are distinct|paired with the wrong frame' \
  -e 's/^  epoch := epoch + 1;/  epoch := epoch + 1;\n  for channel: channel_t do requesters[channel].next_tag := 0; end;/' || failed=1

# Operations: the requester pairs an answer with its oldest request without comparing tags
expect_failure ops_no_tag_check frer_ops.m 'paired with the wrong frame' \
  -e 's/^      if requester.list\[1\].tag = answer.tag then/      if true then/' || failed=1

# Operations: the write-back stores the version it read, losing the update
expect_failure ops_write_back_unchanged frer_ops.m 'stale read' \
  -e 's/^    stream.version := (operation.version + 1) % VERSIONS;/    stream.version := operation.version;/' || failed=1

# Operations: the pipeline writes back its newest operation first
expect_failure ops_newest_first frer_ops.m 'out of order|lost write|stale read|another command|no sweep' \
  -e 's/^  operation := flight\[1\];/  operation := flight[flight_count];/' || failed=1

# Operations: no interlock on frames
expect_failure ops_no_interlock frer_ops.m 'two operations on one stream|stale read' \
  -e 's/^  buffer\[channel\].valid & flight_count < STREAMS & !in_flight(buffer\[channel\].stream)/  buffer[channel].valid \& flight_count < STREAMS/' || failed=1

# Operations: a requester window no larger than what the unit holds
expect_failure ops_small_window frer_ops.m 'full window' \
  -e 's/^  WINDOW: 4;/  WINDOW: 3;/' || failed=1

# Operations: a requester window larger than its tags
expect_failure ops_window_over_tags frer_ops.m 'tags are distinct|wrong frame' \
  -e 's/^  WINDOW: 4;/  WINDOW: 5;/' || failed=1

# Operations: a configuration write into recover mode leaves TakeAny alone
expect_failure ops_cfg_keeps_take_any frer_ops.m 'TakeAny' \
  -e '/^        if operation.mode = MODE_RECOVER & stream.mode != MODE_RECOVER then$/{n;s/stream.take_any := true;/stream.take_any := stream.take_any;/}' || failed=1

if [ "$failed" -ne 0 ]; then
  echo "fault: FAILED, a planted fault went unnoticed"
  exit 1
fi
echo "fault: every planted fault was caught"
