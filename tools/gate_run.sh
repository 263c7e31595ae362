#!/usr/bin/env bash
# Run one test of the top-level testbench on a netlist
set -u
files=$1
top=$2
test=$3
seed=$4
work=$5
init=$6
netlist=$7
cells=${FLOW_HOME:-/opt/orfs/flow}/platforms/asap7/verilog/stdcell
mkdir -p "$work"
[ -f "$netlist" ] || { echo "gate_run: no netlist $netlist"; exit 1; }
[ -d "$cells" ] || { echo "gate_run: no cell models in $cells"; exit 1; }

# Start from X, or from a random register state as the RTL tests do
case "$init" in
  x) start=() ;;
  random) start=(-initreg "random:$seed") ;;
  *) echo "gate_run: start state $init is neither x nor random"; exit 1 ;;
esac

exec poppy sim --cache "$work/../cache" -f "$files" +define+GATE_NETLIST "$netlist" \
  "$cells"/asap7sc7p5t_*_RVT_*.v "$cells/empty.v" -nospecify \
  --top "$top" "${start[@]}" --seed "$seed" +TEST="$test" +SEED="$seed"
