#!/usr/bin/env python3
"""Layout sign-off check of a routed block."""

import json
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
CHECKS = ("setup", "hold")
COUNTS = (
    "signal_nets",
    "unrouted_nets",
    "standard_cells",
    "physical_cells",
    "macros",
)
AREAS = (
    "core_area_um2",
    "core_width_um",
    "core_height_um",
    "standard_cell_area_um2",
    "macro_area_um2",
    "utilization_percent",
)
NUMBER = r"(-?[0-9]+(?:\.[0-9]+)?)"


def fail(message):
    print(f"check_signoff: FAILED: {message}")
    sys.exit(1)


def read_lines(path):
    if not path.is_file():
        fail(f"{path} is missing")
    return path.read_text().splitlines()


def parse_signoff(path):
    slack_line = re.compile(
        rf"^(\w+) (\w+) worst_slack {NUMBER} total_negative_slack {NUMBER}$"
    )
    figure_line = re.compile(rf"^(\w+) {NUMBER}$")
    slacks = {}
    figures = {}
    for number, line in enumerate(read_lines(path), 1):
        match = slack_line.match(line)
        if match:
            corner, check, worst, total = match.groups()
            slacks[(corner, check)] = (float(worst), float(total))
            continue
        match = figure_line.match(line)
        if match:
            figures[match.group(1)] = float(match.group(2))
            continue
        fail(f"{path}:{number}: cannot parse '{line}'")
    return slacks, figures


def count_drc(path):
    # Count violations, and refuse any line that is not part of one
    violations = 0
    for number, line in enumerate(read_lines(path), 1):
        text = line.strip()
        if text.startswith("violation type:"):
            violations += 1
        elif not re.match(r"^(srcs:|bbox = |comment:|$)", text):
            fail(f"{path}:{number}: cannot parse '{line}'")
    return violations


def route_metric(path, key):
    if not path.is_file():
        fail(f"{path} is missing")
    try:
        metrics = json.loads(path.read_text())
    except ValueError as error:
        fail(f"{path}: cannot parse: {error}")
    if key not in metrics:
        fail(f"{path} has no {key}")
    return metrics[key]


def main():
    if len(sys.argv) != 4:
        fail("usage: check_signoff.py REPORTS_DIR LOGS_DIR RUNTIME_FILE")
    reports = Path(sys.argv[1])
    logs = Path(sys.argv[2])
    runtime_file = Path(sys.argv[3])

    slacks, figures = parse_signoff(reports / "signoff.rpt")
    violations = count_drc(reports / "5_route_drc.rpt")

    # The router's own count must agree with its report
    counted = route_metric(logs / "5_2_route.json", "detailedroute__route__drc_errors")
    if counted != violations:
        fail(f"the router counts {counted} DRC violations, its report lists {violations}")

    runtime = None
    for line in read_lines(runtime_file):
        match = re.match(r"^flow_seconds ([0-9]+)$", line)
        if match:
            runtime = int(match.group(1))
    if runtime is None:
        fail(f"{runtime_file} holds no flow_seconds line")

    # Every corner and check must be reported, and every figure
    problems = []
    for corner in CORNERS:
        for check in CHECKS:
            if (corner, check) not in slacks:
                fail(f"no {check} slack for corner {corner}")
            worst, total = slacks[(corner, check)]
            print(
                f"check_signoff: {corner} {check}: worst slack {worst:.1f} ps, "
                f"total negative slack {total:.1f} ps"
            )
            if worst < 0 or total < 0:
                problems.append(f"negative {check} slack at corner {corner}")
    for name in COUNTS + AREAS:
        if name not in figures:
            fail(f"signoff.rpt has no {name} line")
    for name in COUNTS + AREAS:
        print(f"check_signoff: {name} {figures[name]:g}")
    print(f"check_signoff: router DRC violations {violations}")
    print(f"check_signoff: flow run time {runtime} s")

    if figures["signal_nets"] == 0 or figures["standard_cells"] == 0:
        problems.append("the layout holds no signal nets or no cells")
    if figures["unrouted_nets"] != 0:
        problems.append(f"{figures['unrouted_nets']:g} unrouted nets")
    if violations != 0:
        problems.append(f"{violations} router DRC violations")

    if problems:
        fail(", ".join(problems))
    print("check_signoff: passed")


if __name__ == "__main__":
    main()
