#!/usr/bin/env python3
"""Summarize line and branch coverage of the design files and the testbench covergroups."""
import sys

info, prefix = sys.argv[1], sys.argv[2]
points = sys.argv[3] if len(sys.argv) > 3 else None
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
status = 0 if line_pct >= 90.0 and branch_pct >= 90.0 else 1

# Covergroup bins from the merged coverage database
if points:
    bins = {}
    with open(points) as handle:
        for line in handle:
            if not line.startswith("C '"):
                continue
            key, count = line[3:].rstrip().rsplit("' ", 1)
            fields = dict(item.split("\x02", 1) for item in key.split("\x01") if "\x02" in item)
            if fields.get("t") != "covergroup" or "h" not in fields:
                continue
            name = fields["h"]
            bins[name] = bins.get(name, 0) + int(count)
    if not bins:
        print("coverage: no covergroup data found")
        sys.exit(1)
    groups = {}
    for name, hits in bins.items():
        groups.setdefault(name.split(".")[0], []).append((name, hits))
    total_bins = hit_bins = 0
    print(f"{'covergroup':40s} {'bins':>12s}")
    for group in sorted(groups):
        entries = groups[group]
        hit = sum(1 for _, hits in entries if hits > 0)
        total_bins += len(entries)
        hit_bins += hit
        print(f"{group:40s} {hit:5d}/{len(entries):<6d}")
        points_of = {}
        for name, hits in entries:
            points_of.setdefault(name.split(".")[1], []).append(hits)
        for point in sorted(points_of):
            counts = points_of[point]
            print(f"  {point:38s} {sum(1 for c in counts if c > 0):5d}/{len(counts):<6d}")
    print(f"functional coverage {100.0 * hit_bins / total_bins:.1f}% ({hit_bins}/{total_bins} bins)")
    empty = sorted(name for name, hits in bins.items() if hits == 0)
    print(f"empty bins: {len(empty)}")
    for name in empty:
        print(f"  {name}")
sys.exit(status)
