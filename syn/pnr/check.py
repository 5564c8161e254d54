#!/usr/bin/env python3
"""Pass or fail a finished layout from its reports"""

import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
SLACK = r"(-?\d+(?:\.\d+)?)"
LINES = {
    "design": re.compile(r"design (\w+)"),
    "corner": re.compile(rf"corner (\w+) setup_slack {SLACK} setup_tns {SLACK} "
                         rf"setup_violations (\d+) hold_slack {SLACK} hold_tns {SLACK} "
                         rf"hold_violations (\d+)"),
    "nets": re.compile(r"nets (\d+) unrouted (\d+)"),
}
ROUTER = re.compile(r"Number of violations = (\d+)|Completing (\d+)% with (\d+) violations")


def main():
    signoff, drc_report, route_log = (Path(arg) for arg in sys.argv[1:4])
    problems = []
    found = {}

    # Read every line of the sign-off report
    print(f"check: reading {signoff}")
    for number, line in enumerate(signoff.read_text().splitlines(), 1):
        for key, pattern in LINES.items():
            match = pattern.fullmatch(line.strip())
            if match:
                found.setdefault(key, []).append(match.groups())
                break
        else:
            problems.append(f"{signoff.name} line {number} not understood: {line!r}")

    for key in LINES:
        if key not in found:
            problems.append(f"{signoff.name} has no {key} line")
    corners = {groups[0]: groups for groups in found.get("corner", [])}
    for corner in CORNERS:
        if corner not in corners:
            problems.append(f"no timing at corner {corner}")
            continue
        _, setup, setup_total, setup_count, hold, hold_total, hold_count = corners[corner]
        print(f"check: {corner} setup slack {setup} ps, total {setup_total} ps "
              f"({setup_count} violating), hold slack {hold} ps, total {hold_total} ps "
              f"({hold_count} violating)")
        if float(setup) < 0 or int(setup_count):
            problems.append(f"negative setup slack at {corner}")
        if float(hold) < 0 or int(hold_count):
            problems.append(f"negative hold slack at {corner}")
    for nets, unrouted in found.get("nets", []):
        print(f"check: {nets} signal nets, {unrouted} unrouted")
        if int(unrouted):
            problems.append(f"{unrouted} nets unrouted")

    # Take the router's count from its last report
    # Some runs print no DRT-0199 count line, and there the progress line at
    # 100 percent of the last pass carries the final count. A last progress
    # line below 100 percent gives no final count.
    violations = re.findall(r"^\s*violation type:", drc_report.read_text(), re.M)
    reports = ROUTER.findall(route_log.read_text())
    total, percent, progress = reports[-1] if reports else ("", "", "")
    count = total or (progress if percent == "100" else "")
    if not count:
        problems.append(f"{route_log.name} gives no final violation count")
    else:
        print(f"check: router ends with {count} violations, report lists {len(violations)}")
        if int(count) or violations:
            problems.append("router DRC violations remain")

    for problem in problems:
        print(f"check: {problem}")
    print("PASS" if not problems else "FAIL")
    sys.exit(1 if problems else 0)


if __name__ == "__main__":
    try:
        main()
    except (OSError, ValueError, IndexError) as error:
        print(f"check: {error}")
        print("FAIL")
        sys.exit(1)
