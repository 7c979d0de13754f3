#!/usr/bin/env python3
"""Merges Verilator coverage files and checks the line, branch and cover-point figures of rtl/."""
import argparse
import pathlib
import re
import subprocess
import sys

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[1]))
from run_tests import read_names  # noqa: E402

FIELD = re.compile("\x01([^\x02]+)\x02([^\x01]*)")
POINT = re.compile(r"^C '(.*)' (\d+)$")


def read_points(paths):
    """Cover points and branches of every file, each summed over instances, builds and tests."""
    users = {}
    branches = {}
    for path in paths:
        for number, line in enumerate(path.read_text(errors="replace").splitlines(), 1):
            if not line.startswith("C "):
                continue
            match = POINT.match(line)
            if not match:
                sys.exit(f"{path}:{number}: unparsed coverage line")
            fields = dict(FIELD.findall(match.group(1)))
            page = fields.get("page", "")
            count = int(match.group(2))
            if page.startswith("v_user/"):
                key = (fields.get("f"), int(fields.get("l", "0")), fields.get("o"))
                users[key] = users.get(key, 0) + count
            elif page.startswith("v_branch/"):
                key = (fields.get("f"), int(fields.get("l", "0")), fields.get("S"), fields.get("o"))
                branches[key] = branches.get(key, 0) + count
    return users, branches


def read_info(path):
    files = {}
    name = None
    for number, line in enumerate(path.read_text().splitlines(), 1):
        tag, _, value = line.partition(":")
        if tag == "SF":
            name = value
            files.setdefault(name, {"lines": {}})
        elif tag == "DA":
            row, count = value.split(",")[:2]
            lines = files[name]["lines"]
            lines[int(row)] = max(lines.get(int(row), 0), int(count))
        elif tag in ("end_of_record", "TN", "FN", "FNDA", "FNF", "FNH", "LF", "LH", "BRDA", "BRF", "BRH", ""):
            continue
        else:
            sys.exit(f"{path}:{number}: unparsed line")
    return files


def read_exclusions(path):
    excluded = set()
    if path is None:
        return excluded
    for number, line in enumerate(path.read_text().splitlines(), 1):
        line = line.strip()
        if not line or line.startswith("#"):
            continue
        fields = line.split(None, 2)
        if len(fields) < 3:
            sys.exit(f"{path}:{number}: expected: file line reason")
        excluded.add((fields[0], int(fields[1])))
    return excluded


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--exclusions", type=pathlib.Path)
    parser.add_argument("--target", type=float, default=90.0)
    parser.add_argument("--tests", type=pathlib.Path, required=True, help="the tests measured, one a line")
    parser.add_argument("directory", type=pathlib.Path, help="folder of the tests' coverage files")
    args = parser.parse_args()

    names = read_names(args.tests)
    if not names:
        sys.exit(f"{args.tests}: no test")
    paths = [args.directory / f"{name}.dat" for name in names]
    missing = [str(f) for f in paths if not f.exists()]
    if missing:
        sys.exit("missing coverage file: " + " ".join(missing))
    print(f"coverage of {len(names)} tests of {args.tests}: {' '.join(names)}")
    out_dir = args.directory
    info = out_dir / "merged.info"
    subprocess.run(["verilator_coverage", "--write-info", str(info)] + [str(f) for f in paths], check=True)
    files = read_info(info)
    users, all_branches = read_points(paths)
    excluded = read_exclusions(args.exclusions)

    # PER FILE FIGURES
    total = [0, 0, 0, 0]
    holes = []
    for name in sorted(files):
        if not name.startswith("rtl/"):
            continue
        lines = {row: count for row, count in files[name]["lines"].items() if (name, row) not in excluded}
        branches = {key[1:]: count for key, count in all_branches.items()
                    if key[0] == name and (name, key[1]) not in excluded}
        counts = [sum(1 for c in lines.values() if c), len(lines),
                  sum(1 for c in branches.values() if c), len(branches)]
        total = [a + b for a, b in zip(total, counts)]
        holes += [f"{name}:{row} line" for row, count in sorted(lines.items()) if not count]
        holes += [f"{name}:{key[0]} branch {key[2]}" for key, count in sorted(branches.items(), key=str) if not count]
        print(f"{name:36s} lines {percent(counts[0], counts[1]):6.1f} % of {counts[1]:5d}"
              f"  branches {percent(counts[2], counts[3]):6.1f} % of {counts[3]:5d}")
    if not total[1]:
        sys.exit("no line of rtl/ in the coverage files")
    line_pct = percent(total[0], total[1])
    branch_pct = percent(total[2], total[3])
    print(f"{'rtl/ total':36s} lines {line_pct:6.1f} % of {total[1]:5d}  branches {branch_pct:6.1f} % of {total[3]:5d}")
    (out_dir / "holes.txt").write_text("\n".join(holes) + "\n")
    print(f"uncovered lines and branches: {out_dir / 'holes.txt'}")

    # COVER POINTS
    never = 0
    for (name, line, label), count in sorted(users.items()):
        print(f"cover {name}:{line}:{label:32s} {count:10d}{'' if count else '  never hit'}")
        never += not count
    if not users:
        sys.exit("no cover point in the coverage files")
    failed = line_pct < args.target or branch_pct < args.target or never > 0
    print(f"coverage {'misses' if failed else 'meets'} the target of {args.target:.0f} % and every cover point "
          f"(lines {line_pct:.1f} %, branches {branch_pct:.1f} %, {len(users) - never} of {len(users)} cover points hit)")
    return 1 if failed else 0


def percent(hit, count):
    return 100.0 * hit / count if count else 100.0


if __name__ == "__main__":
    sys.exit(main())
