#!/usr/bin/env bash
# Run the formal proofs and the concurrent property runs
set -u
cd "$(dirname "$0")/.."
BUILD=${BUILD:-build/formal}
SIM_RUN=${SIM_RUN:-tools/sim_run.sh}
SEED=${SEED:-1}
LIMIT=${LIMIT:-900}
JOBS=${JOBS:-$(nproc)}
DURATIONS=${DURATIONS:-dv/tests/durations.txt}
[ -f "$DURATIONS" ] || DURATIONS=/dev/null
mkdir -p "$BUILD"

# Proofs: name, sby file, task, method and depth
PROOFS=(
  "arb_n2|sag_flt_arb.sby|n2|prove, abc pdr, unbounded"
  "arb_n4|sag_flt_arb.sby|n4|prove, abc pdr, unbounded"
  "arb_n2_free|sag_flt_arb.sby|n2_free|prove, k-induction depth 8"
  "arb_n4_free|sag_flt_arb.sby|n4_free|prove, k-induction depth 12"
  "commit_seq|sag_commit_seq.sby||prove, abc pdr, unbounded"
  "banks|sag_banks.sby||prove, k-induction depth 4"
  "ingress_filter|sag_ingress_filter.sby|prove|prove, k-induction depth 4"
  "ingress_filter_bmc|sag_ingress_filter.sby|bmc|bmc, depth 48"
  "frer_interlock|sag_frer.sby|interlock|prove, k-induction depth 10"
  "frer_order|sag_frer.sby|order|prove, k-induction depth 12"
  "frer_wait|sag_frer.sby|wait|prove, abc pdr, unbounded"
  "frer_sweep|sag_frer.sby|sweep|prove, k-induction depth 12"
)

# Proofs that fail on the RTL and stay listed until it is fixed
KNOWN=()

# Property runs in the simulator: name, top, test, files
SIMS=(
  "arb_random|sag_flt_arb_drv|random|rtl/sag_flt_arb.sv formal/sag_flt_arb_props.sv formal/sag_flt_arb_drv.sv"
  "arb_free|sag_flt_arb_drv|free|rtl/sag_flt_arb.sv formal/sag_flt_arb_props.sv formal/sag_flt_arb_drv.sv"
  "commit_seq_random|sag_commit_seq_drv|random|rtl/sag_pkg.sv rtl/sag_commit_seq.sv formal/sag_commit_seq_props.sv formal/sag_commit_seq_drv.sv"
  "banks_random|sag_banks_drv|random|rtl/sag_pkg.sv rtl/sag_ram_sp.sv dv/ram_models/fakeram_256x64.sv rtl/sag_banks.sv formal/sag_banks_props.sv formal/sag_banks_drv.sv"
  "ingress_filter_random|sag_ingress_filter_drv|random|rtl/sag_pkg.sv rtl/sag_flt_pkg.sv rtl/sag_ram_sp.sv rtl/sag_flt_arb.sv rtl/sag_flt_pos.sv rtl/sag_flt_inst.sv rtl/sag_flt_state.sv rtl/sag_ingress_filter.sv formal/sag_ingress_filter_props.sv formal/sag_ingress_filter_drv.sv"
)

failed=0
known_seen=0

is_known() {
  local name=$1 k
  for k in "${KNOWN[@]+"${KNOWN[@]}"}"; do
    [ "$k" = "$name" ] && return 0
  done
  return 1
}

# Report one result, counting failures that are not known
report() {
  local name=$1 ok=$2 detail=$3
  if [ "$ok" = 1 ]; then
    echo "PASS $name ($detail)"
  elif is_known "$name"; then
    echo "KNOWN-FAIL $name ($detail)"
    known_seen=$((known_seen + 1))
  else
    echo "FAIL $name ($detail)"
    failed=$((failed + 1))
  fi
}

# Run one proof in its own folder and leave its exit code and time
prove() {
  local name=$1 sby=$2 task=$3
  local start=$SECONDS
  (cd formal && timeout "$LIMIT" sby -f -d "../$BUILD/$name" "$sby" $task) > "$BUILD/$name.log" 2>&1
  echo "$? $((SECONDS - start))" > "$BUILD/$name.rc"
}

# Start the proofs longest first, JOBS at a time. A proof with no recorded
# time goes first.
order=$(for entry in "${PROOFS[@]}"; do
  name=${entry%%|*}
  seconds=$(awk -v name="$name" '$2 == "formal" && $3 == name {print $1}' "$DURATIONS" | head -n 1)
  echo "${seconds:-999999} $entry"
done | sort -s -k1,1nr | cut -d ' ' -f 2-)
while IFS='|' read -r name sby task method; do
  while [ "$(jobs -rp | wc -l)" -ge "$JOBS" ]; do
    wait -n
  done
  echo "formal: $name ..."
  rm -f "$BUILD/$name.rc"
  prove "$name" "$sby" "$task" &
done <<< "$order"
wait

# Report the proofs in table order
for entry in "${PROOFS[@]}"; do
  IFS='|' read -r name sby task method <<< "$entry"
  log="$BUILD/$name.log"
  rc=1
  secs=0
  [ -f "$BUILD/$name.rc" ] && read -r rc secs < "$BUILD/$name.rc"
  status=$(grep -o 'DONE ([A-Z]*' "$log" | tail -n 1 | sed 's/DONE (//')
  [ -n "$status" ] || status="ERROR rc $rc"
  [ "$rc" = 124 ] && status="TIMEOUT"
  ok=0
  [ "$rc" = 0 ] && [ "$status" = PASS ] && ok=1
  report "$name" "$ok" "$method, $status, ${secs} s"
  if [ "$ok" = 0 ]; then
    grep -E 'failed assertion|counterexample|ERROR' "$log" | head -n 5 | sed 's/^/  /'
  fi
done

# Run the concurrent properties under their drivers
mkdir -p "$BUILD/sim"
for entry in "${SIMS[@]}"; do
  IFS='|' read -r name top test files <<< "$entry"
  echo "sim: $name ..."
  list="$BUILD/sim/$name.f"
  log="$BUILD/sim/$name.log"
  tr ' ' '\n' <<< "$files" > "$list"
  timeout "$LIMIT" bash "$SIM_RUN" "$list" "$top" "$test" "$SEED" "$BUILD/sim/$name" > "$log" 2>&1
  rc=$?
  ok=0
  if [ "$rc" = 0 ] && grep -q '^RESULT PASS' "$log" && ! grep -q 'RESULT FAIL' "$log"; then
    ok=1
  fi
  report "$name" "$ok" "simulator, seed $SEED, $(grep -m 1 '^RESULT' "$log" || echo "no result, rc $rc")"
done

if [ "$known_seen" -gt 0 ]; then
  echo "formal: $known_seen known failures are reported and do not fail the run"
fi
if [ "$failed" -gt 0 ]; then
  echo "formal: $failed failed"
  exit 1
fi
echo "formal: all passed"
