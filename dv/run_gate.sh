#!/usr/bin/env bash
# Run the netlist tests of a top-level testbench
set -u
BUILD=${BUILD:-build/gate}
NETLIST=${NETLIST:?NETLIST names the synthesized netlist}
GATE_RUN=${GATE_RUN:?GATE_RUN names the one-test command for a netlist}
SEED=${SEED:-1}
TIMEOUT=${TIMEOUT:-1800}
TOP=${TOP:-sag_top}
failed=0

# Pick the bench of the top: one test from a random register state, and leaving reset from X
case $TOP in
  sag_top)
    files=dv/tb/files_gate.f
    bench=tb_top
    runs=("commit_one_stream random" "reset_outputs_known x") ;;
  sag_frer_top)
    files=dv/frer/files_gate.f
    bench=tb_frer_top
    runs=("frer_first_frame random" "frer_reset_outputs_known x") ;;
  *)
    echo "run_gate: no netlist tests for $TOP"
    exit 1 ;;
esac

for run in "${runs[@]}"; do
  read -r name init <<< "$run"
  work="$BUILD/$name"
  mkdir -p "$work"
  echo "run_gate: $name on $NETLIST, start state $init"
  timeout "$TIMEOUT" "$GATE_RUN" "$files" "$bench" "$name" "$SEED" "$work" "$init" "$NETLIST" \
    > "$work/run.log" 2>&1
  rc=$?
  if [ $rc -eq 0 ] && grep -q '^RESULT PASS' "$work/run.log" && ! grep -q '^RESULT FAIL' "$work/run.log"; then
    echo "PASS $bench.$name (netlist)"
  else
    [ $rc -eq 124 ] && echo "run_gate: $name timed out after $TIMEOUT s"
    grep -m 1 '^RESULT' "$work/run.log" || tail -n 5 "$work/run.log"
    echo "FAIL $bench.$name (netlist)"
    failed=$((failed + 1))
  fi
done
echo "run_gate: $failed failed"
[ "$failed" -eq 0 ]
