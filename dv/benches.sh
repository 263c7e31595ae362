#!/usr/bin/env bash
# List every testbench as: name, file list, top module, test list
set -u
for dir in dv/unit/*/; do
  unit=$(basename "$dir")
  tb="${dir}tb_${unit}.sv"
  [ -f "$tb" ] || tb=$(ls "$dir"tb_*.sv 2>/dev/null | head -n 1)
  [ -n "$tb" ] || continue
  echo "$unit ${dir}files.f $(basename "$tb" .sv) ${dir}tests.txt"
done
echo "top dv/tb/files.f tb_top dv/tests/tests.txt"
[ -f dv/top_small/tests.txt ] && echo "top_small dv/top_small/files.f tb_top_small dv/top_small/tests.txt"
[ -f dv/frer/tests.txt ] && echo "frer dv/frer/files.f tb_frer_top dv/frer/tests.txt"
[ -f dv/frer_small/tests.txt ] && echo "frer_small dv/frer_small/files.f tb_frer_small dv/frer_small/tests.txt"
[ -f dv/ptp/tests.txt ] && echo "ptp dv/ptp/files.f tb_ptp_top dv/ptp/tests.txt"
[ -f dv/ptp_small/tests.txt ] && echo "ptp_small dv/ptp_small/files.f tb_ptp_small dv/ptp_small/tests.txt"
exit 0
