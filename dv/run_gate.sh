#!/usr/bin/env bash
# Run the netlist tests of the top-level testbench
set -u
BUILD=${BUILD:-build/gate}
NETLIST=${NETLIST:?NETLIST names the synthesized netlist}
GATE_RUN=${GATE_RUN:?GATE_RUN names the one-test command for a netlist}
SEED=${SEED:-1}
TIMEOUT=${TIMEOUT:-1800}
failed=0

# Commit one stream from a random register state, and leave reset from X
for run in "commit_one_stream random" "reset_outputs_known x"; do
  read -r name init <<< "$run"
  work="$BUILD/$name"
  mkdir -p "$work"
  echo "run_gate: $name on $NETLIST, start state $init"
  timeout "$TIMEOUT" "$GATE_RUN" dv/tb/files_gate.f tb_top "$name" "$SEED" "$work" "$init" "$NETLIST" \
    > "$work/run.log" 2>&1
  rc=$?
  if [ $rc -eq 0 ] && grep -q '^RESULT PASS' "$work/run.log" && ! grep -q '^RESULT FAIL' "$work/run.log"; then
    echo "PASS tb_top.$name (netlist)"
  else
    [ $rc -eq 124 ] && echo "run_gate: $name timed out after $TIMEOUT s"
    grep -m 1 '^RESULT' "$work/run.log" || tail -n 5 "$work/run.log"
    echo "FAIL tb_top.$name (netlist)"
    failed=$((failed + 1))
  fi
done
echo "run_gate: $failed failed"
[ "$failed" -eq 0 ]
