#!/usr/bin/env bash
# Place and route a netlist with the stock flow: NETLIST OUTDIR [TOP]
set -euo pipefail
netlist=$(realpath "$1")
out=$(realpath -m "${2:-build/pnr/layout}")
top=${3:-sag_top}
flow=${FLOW_HOME:-/opt/orfs/flow}
router=/usr/local/bin/laypnr
[ -f "$netlist" ] || { echo "pnr: no netlist $netlist"; exit 1; }
[ -f "$flow/Makefile" ] || { echo "pnr: no flow in $flow"; exit 1; }
[ -x "$router" ] || { echo "pnr: $router missing"; exit 1; }

# Start every run afresh, so that no stage of an older netlist is kept
rm -rf "$out/logs" "$out/objects" "$out/reports" "$out/results"
mkdir -p "$out"

echo "pnr: $top from $netlist into $out, $($router -version 2>&1 | head -n 1)"
start=$(date +%s)
set +e
# Run the flow's stages one by one, also under make -j, whose order it needs
env -u MAKEFLAGS -u MFLAGS make -C "$out" -f "$flow/Makefile" DESIGN_CONFIG="$PWD/pnr/config.mk" PNR_DIR="$PWD/pnr" \
  PNR_TOP="$top" WORK_HOME="$out" OPENROAD_EXE="$router" SYNTH_NETLIST_FILES="$netlist" \
  POST_DETAIL_ROUTE_TCL="$PWD/tools/routed_repair.tcl" finish 2>&1 \
  | tee "$out/flow.log" | grep --line-buffered -E '^([0-9]_[0-9a-z_]+ +[0-9]+ |\[ERROR)'
status=${PIPESTATUS[0]}
set -e
echo "pnr: flow ended with $status after $(( $(date +%s) - start )) s"
exit "$status"
