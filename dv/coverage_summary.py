#!/usr/bin/env python3
"""Summarize line and branch coverage of each top's RTL and the covergroup bins of each testbench."""
import argparse
import os
import sys

TARGET = 90.0

parser = argparse.ArgumentParser()
parser.add_argument("info", help="merged lcov info of every testbench")
parser.add_argument("--part", action="append", default=[], metavar="NAME=LIST[-LIST...]",
                    help="RTL files of a file list, less those of the lists after a minus sign")
parser.add_argument("--bench", action="append", default=[], metavar="NAME=DATABASE",
                    help="merged coverage database of one testbench")
parser.add_argument("--skip", help="tests left out of the coverage runs, with their reasons")
args = parser.parse_args()


# Read the file names of a file list, relative to its folder
def list_files(path):
    names = []
    folder = os.path.dirname(path)
    with open(path) as handle:
        for line in handle:
            line = line.split("//")[0].strip()
            if not line or line.startswith(("+", "-")):
                continue
            names.append(os.path.normpath(os.path.join(folder, line)))
    return names


# Collect the hit counts of every RTL line and branch
files = {}
current = None
with open(args.info) as handle:
    for line in handle:
        line = line.strip()
        if line.startswith("SF:"):
            current = os.path.normpath(line[3:])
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


# Find a design file in the info by its path
def lookup(name):
    if name in files:
        return files[name]
    for path, data in files.items():
        if path.endswith("/" + name):
            return data
    return None


status = 0

# Report each part of the RTL against the target
if not args.part:
    print("coverage: no RTL part given")
    sys.exit(1)
for part in args.part:
    name, spec = part.split("=", 1)
    lists = spec.split("-")
    members = list_files(lists[0])
    shared = set()
    for other in lists[1:]:
        shared.update(list_files(other))
    members = [path for path in members if path not in shared]
    print()
    print(f"{name} RTL, {len(members)} files of {lists[0]}"
          + (f" not in {', '.join(lists[1:])}" if lists[1:] else ""))
    print(f"  {'file':38s} {'lines':>12s} {'branches':>12s}")
    total_lines = hit_lines = total_branches = hit_branches = 0
    for path in members:
        data = lookup(path)
        if data is None:
            print(f"  {os.path.basename(path):38s} no coverage point")
            continue
        lines = data["lines"]
        branches = data["branches"]
        lh = sum(1 for v in lines.values() if v > 0)
        bh = sum(1 for v in branches.values() if v > 0)
        total_lines += len(lines)
        hit_lines += lh
        total_branches += len(branches)
        hit_branches += bh
        print(f"  {os.path.basename(path):38s} {lh:5d}/{len(lines):<6d} {bh:5d}/{len(branches):<6d}")
    if total_lines == 0:
        print(f"coverage: no design lines found for {name}")
        status = 1
        continue
    line_pct = 100.0 * hit_lines / total_lines
    branch_pct = 100.0 * hit_branches / total_branches if total_branches else 100.0
    met = line_pct >= TARGET and branch_pct >= TARGET
    print(f"{name}: line coverage {line_pct:.1f}% ({hit_lines}/{total_lines}), "
          f"branch coverage {branch_pct:.1f}% ({hit_branches}/{total_branches}), "
          f"target {TARGET:.0f}%, {'met' if met else 'MISSED'}")
    if not met:
        status = 1

# List what is left out, with its reason
print()
print("exclusions: no RTL line or branch is excluded")
if args.skip:
    rows = []
    with open(args.skip) as handle:
        for line in handle:
            if line.startswith("#") or not line.strip():
                continue
            test, _, reason = line.strip().partition(" ")
            rows.append((test, reason.strip()))
    print(f"exclusions: {len(rows)} tests left out of the coverage runs, each still run in make test")
    for test, reason in rows:
        print(f"  {test:38s} {reason if reason else 'NO REASON GIVEN'}")
        if not reason:
            status = 1


# Read the covergroup bins of one coverage database
def read_bins(path):
    bins = {}
    with open(path, errors="replace") as handle:
        for line in handle:
            if not line.startswith("C '"):
                continue
            key, count = line[3:].rstrip().rsplit("' ", 1)
            fields = dict(item.split("\x02", 1) for item in key.split("\x01") if "\x02" in item)
            if fields.get("t") != "covergroup" or "h" not in fields:
                continue
            name = fields["h"]
            bins[name] = bins.get(name, 0) + int(count)
    return bins


# Report the covergroup bins of every testbench
found = 0
for bench in args.bench:
    name, path = bench.split("=", 1)
    print()
    if not os.path.isfile(path):
        print(f"coverage: testbench {name} has no coverage database {path}")
        status = 1
        continue
    bins = read_bins(path)
    if not bins:
        print(f"testbench {name}: no covergroup")
        continue
    found += len(bins)
    groups = {}
    for bin_name, hits in bins.items():
        groups.setdefault(bin_name.split(".")[0], []).append((bin_name, hits))
    total_bins = hit_bins = 0
    print(f"testbench {name}: {'covergroup':29s} {'bins':>12s}")
    for group in sorted(groups):
        entries = groups[group]
        hit = sum(1 for _, hits in entries if hits > 0)
        total_bins += len(entries)
        hit_bins += hit
        print(f"  {group:38s} {hit:5d}/{len(entries):<6d}")
        points_of = {}
        for bin_name, hits in entries:
            parts = bin_name.split(".")
            points_of.setdefault(parts[1] if len(parts) > 1 else "-", []).append(hits)
        for point in sorted(points_of):
            counts = points_of[point]
            print(f"    {point:36s} {sum(1 for c in counts if c > 0):5d}/{len(counts):<6d}")
    print(f"testbench {name}: functional coverage {100.0 * hit_bins / total_bins:.1f}% "
          f"({hit_bins}/{total_bins} bins)")
    empty = sorted(bin_name for bin_name, hits in bins.items() if hits == 0)
    print(f"testbench {name}: empty bins: {len(empty)}")
    for bin_name in empty:
        print(f"    {bin_name}")
if args.bench and found == 0:
    print("coverage: no covergroup data found")
    status = 1
sys.exit(status)
