"""Pass or fail of one layout run from the flow's reports."""

import json
import re
import sys
from pathlib import Path

CORNERS = ("slow", "fast")
CHECKS = {"max": "setup", "min": "hold"}


def find_one(run_dir, pattern):
    found = sorted(run_dir.glob(pattern))
    if len(found) != 1:
        raise SystemExit(f"FAIL: expected one {pattern} under {run_dir}, found {len(found)}")
    return found[0]


def read_signoff(path):
    slacks = {}
    unrouted = None
    section = None
    for line in path.read_text().splitlines():
        words = line.split()
        if len(words) == 3 and words[0] == "corner":
            section = (words[1], words[2])
            slacks[section] = []
        elif re.fullmatch(r"unrouted nets \d+", line.strip()):
            unrouted = int(words[2])
        elif section and len(words) == 2 and re.fullmatch(r"-?\d+(\.\d+)?", words[1]):
            slacks[section].append(float(words[1]))
        elif words and words[0] != "Group" and not line.startswith("---"):
            raise SystemExit(f"FAIL: {path}: unread line: {line}")
    return slacks, unrouted


def main():
    run_dir = Path(sys.argv[1])
    name = sys.argv[2] if len(sys.argv) > 2 else run_dir.name
    rows = []

    # TIMING AND ROUTING
    slacks, unrouted = read_signoff(find_one(run_dir, "reports/*/*/*/signoff.rpt"))
    for corner in CORNERS:
        for check, label in CHECKS.items():
            values = slacks.get((corner, check))
            worst = min(values) if values else None
            rows.append((f"worst {label} slack, {corner} (ns)", worst, worst is not None and worst >= 0))
    rows.append(("unrouted nets", unrouted, unrouted == 0))

    # ROUTER DRC
    metrics = json.loads(find_one(run_dir, "logs/*/*/*/5_2_route.json").read_text())
    drc = metrics.get("detailedroute__route__drc_errors")
    rows.append(("router DRC violations", drc, drc == 0))

    # SIZE
    report = json.loads(find_one(run_dir, "logs/*/*/*/6_report.json").read_text())
    cells = report.get("finish__design__instance__count__stdcell")
    macros = report.get("finish__design__instance__count__macros")
    die_area = report.get("finish__design__die__area")
    die_side = None if die_area is None else f"{die_area ** 0.5 / 1000:.2f}"
    sizes = [("cells after layout", cells), ("macros", macros), ("die side (mm)", die_side)]
    rows += [(label, value, value is not None) for label, value in sizes]

    print(f"{name}")
    print(f"{'figure':36} {'value':>10}  result")
    for label, value, passed in rows:
        shown = "missing" if value is None else value
        print(f"{label:36} {shown:>10}  {'pass' if passed else 'FAIL'}")
    passed = all(row[2] for row in rows)
    print("PASS" if passed else "FAIL")
    return 0 if passed else 1


if __name__ == "__main__":
    sys.exit(main())
