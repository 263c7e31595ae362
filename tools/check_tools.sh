#!/usr/bin/env bash
# Check that the flow's tools are on PATH
set -u
status=0
for tool in poppy gatesyn verilator slang; do
  if command -v "$tool" >/dev/null 2>&1; then
    echo "check_tools: $tool found"
  else
    echo "check_tools: $tool missing"
    status=1
  fi
done
exit $status
