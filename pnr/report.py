#!/usr/bin/env python3
"""Summary of a sag_top layout against its targets"""

import json
import re
import sys
from pathlib import Path

TARGET_PERIOD_PS = 1876
CORNERS = ("WC", "BC")
CHECKS = ("setup", "hold")
WORST_LISTED = 10

ENDPOINT = re.compile(r"^(\S+)(?: \([^)]*\))?\s+(-?\d+\.\d+)\s+(-?\d+\.\d+)\s+(-?\d+\.\d+) \((MET|VIOLATED)\)$")


class ReportError(Exception):
    pass


# Split the sign-off report into its labelled sections
def read_sections(path):
    if not path.is_file():
        raise ReportError(f"no sign-off report {path}")
    sections = {}
    name = None
    for line in path.read_text().splitlines():
        if line.startswith("== "):
            name = line[3:].strip()
            sections[name] = []
        elif name is None:
            raise ReportError(f"{path}: text before the first section: {line!r}")
        else:
            sections[name].append(line)
    return sections


def section(sections, name):
    if name not in sections:
        raise ReportError(f"sign-off report has no section '{name}'")
    return sections[name]


# Parse the endpoint lines of a slack section, refusing any other line
def endpoints(lines, name):
    ends = []
    for line in lines:
        text = line.strip()
        if not text or text == "No paths found." or text.startswith(("max_delay/setup", "min_delay/hold")):
            continue
        if text.startswith(("Required", "Endpoint", "---")):
            continue
        match = ENDPOINT.match(text)
        if not match:
            raise ReportError(f"section '{name}': unparsed line {text!r}")
        ends.append((match.group(1), float(match.group(4))))
    return ends


def single_count(lines, name):
    values = [line.strip() for line in lines if line.strip()]
    if len(values) != 1 or not values[0].isdigit():
        raise ReportError(f"section '{name}': expected one count, found {values!r}")
    return int(values[0])


def metric(metrics, key, source):
    if key not in metrics:
        raise ReportError(f"{source} has no metric {key}")
    return metrics[key]


def read_json(path):
    if not path.is_file():
        raise ReportError(f"no metrics file {path}")
    return json.loads(path.read_text())


def main():
    if len(sys.argv) != 3:
        print("usage: report.py REPORTS_DIR LOGS_DIR")
        return 2
    reports = Path(sys.argv[1])
    logs = Path(sys.argv[2])
    print(f"report: layout figures from {reports} and {logs}")
    misses = []

    try:
        sections = read_sections(reports / "6_signoff.rpt")

        # Read the worst and the failing ends of each check and corner
        slack = {}
        failing = {}
        for check in CHECKS:
            for corner in CORNERS:
                worst_name = f"{check} {corner} worst"
                worst = endpoints(section(sections, worst_name), worst_name)
                if not worst:
                    raise ReportError(f"section '{worst_name}': no timed end")
                slack[check, corner] = min(value for _, value in worst)
                failing_name = f"{check} {corner} failing"
                failing[check, corner] = endpoints(section(sections, failing_name), failing_name)
        unrouted = single_count(section(sections, "unrouted nets"), "unrouted nets")
        antennas = single_count(section(sections, "antenna nets"), "antenna nets")

        # Read the routing and final metrics of the flow
        route_source = logs / "5_2_route.json"
        route = read_json(route_source)
        drc = int(metric(route, "detailedroute__route__drc_errors", route_source))
        final_source = logs / "6_report.json"
        final = read_json(final_source)
        cells = int(metric(final, "finish__design__instance__count__stdcell", final_source))
        cell_area = float(metric(final, "finish__design__instance__area__stdcell", final_source))
        macros = int(metric(final, "finish__design__instance__count__macros", final_source))
        macro_area = float(metric(final, "finish__design__instance__area__macros", final_source))
        core_area = float(metric(final, "finish__design__core__area", final_source))
        utilisation = float(metric(final, "finish__design__instance__utilization", final_source))
    except (ReportError, ValueError, json.JSONDecodeError) as error:
        print(f"report: FAIL {error}")
        return 1

    # Print the figures
    setup_tns = sum(value for _, value in failing["setup", "WC"])
    print(f"clock period target        {TARGET_PERIOD_PS} ps")
    print(f"setup WNS at WC            {slack['setup', 'WC']:.1f} ps")
    print(f"setup TNS at WC            {setup_tns:.1f} ps ({len(failing['setup', 'WC'])} failing ends)")
    print(f"setup WNS at BC            {slack['setup', 'BC']:.1f} ps")
    print(f"hold WNS at BC             {slack['hold', 'BC']:.1f} ps ({len(failing['hold', 'BC'])} failing ends)")
    print(f"hold WNS at WC             {slack['hold', 'WC']:.1f} ps")
    print(f"unrouted nets              {unrouted}")
    print(f"routing DRC violations     {drc}")
    print(f"antenna violations         {antennas}")
    print(f"standard cells             {cells}, {cell_area:.0f} um2")
    print(f"macros                     {macros}, {macro_area:.0f} um2")
    print(f"core area, utilisation     {core_area:.0f} um2, {100 * utilisation:.1f} %")

    # Compare with the targets
    for check in CHECKS:
        for corner in CORNERS:
            if slack[check, corner] < 0:
                misses.append(f"{check} slack {slack[check, corner]:.1f} ps at {corner}")
    if unrouted:
        misses.append(f"{unrouted} unrouted nets")
    if drc:
        misses.append(f"{drc} routing DRC violations")
    if antennas:
        misses.append(f"{antennas} antenna violations")

    # List the worst failing ends
    for check in CHECKS:
        for corner in CORNERS:
            ends = sorted(failing[check, corner], key=lambda end: end[1])
            if ends:
                print(f"worst failing {check} ends at {corner}:")
                for name, value in ends[:WORST_LISTED]:
                    print(f"  {value:9.1f} ps  {name}")

    for miss in misses:
        print(f"report: MISS {miss}")
    if misses:
        print(f"report: {len(misses)} targets missed")
        return 1
    print("report: every target met")
    return 0


if __name__ == "__main__":
    sys.exit(main())
