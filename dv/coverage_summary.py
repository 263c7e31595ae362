#!/usr/bin/env python3
"""Summarize line and branch coverage of the design files in an lcov file."""
import sys

info, prefix = sys.argv[1], sys.argv[2]
files = {}
current = None
with open(info) as handle:
    for line in handle:
        line = line.strip()
        if line.startswith("SF:"):
            current = line[3:]
            files.setdefault(current, {"lines": {}, "branches": {}})
        elif line.startswith("DA:") and current:
            number, hits = line[3:].split(",")[:2]
            entry = files[current]["lines"]
            entry[number] = max(entry.get(number, 0), int(hits))
        elif line.startswith("BRDA:") and current:
            number, block, branch, hits = line[5:].split(",")
            key = (number, block, branch)
            taken = 0 if hits == "-" else int(hits)
            entry = files[current]["branches"]
            entry[key] = max(entry.get(key, 0), taken)

total_lines = hit_lines = total_branches = hit_branches = 0
print(f"{'file':40s} {'lines':>12s} {'branches':>12s}")
for name in sorted(files):
    if prefix not in name:
        continue
    lines = files[name]["lines"]
    branches = files[name]["branches"]
    lh = sum(1 for v in lines.values() if v > 0)
    bh = sum(1 for v in branches.values() if v > 0)
    total_lines += len(lines)
    hit_lines += lh
    total_branches += len(branches)
    hit_branches += bh
    print(f"{name.split('/')[-1]:40s} {lh:5d}/{len(lines):<6d} {bh:5d}/{len(branches):<6d}")

if total_lines == 0:
    print("coverage: no design lines found")
    sys.exit(1)
line_pct = 100.0 * hit_lines / total_lines
branch_pct = 100.0 * hit_branches / total_branches if total_branches else 100.0
print(f"line coverage {line_pct:.1f}% ({hit_lines}/{total_lines}), "
      f"branch coverage {branch_pct:.1f}% ({hit_branches}/{total_branches}), target 90%")
sys.exit(0 if line_pct >= 90.0 and branch_pct >= 90.0 else 1)
