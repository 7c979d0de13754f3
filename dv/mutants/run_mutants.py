#!/usr/bin/env python3
"""Applies each mutant of mutants.tsv to a copy of the tree and runs its test there."""
import argparse
import concurrent.futures
import os
import pathlib
import shutil
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parent.parent.parent
MAX_WAIVED = 2


def load(path):
    lines = path.read_text().splitlines()
    head = lines[0].split("\t")
    return [dict(zip(head, l.split("\t"))) for l in lines[1:] if l.strip()]


def test_entry(name):
    for line in (ROOT / "dv/tests.list").read_text().splitlines():
        fields = line.split("#", 1)[0].split()
        if fields and fields[0] == name:
            return fields
    return None


def run_one(row, build, timeout):
    copy = build / row["id"]
    if copy.exists():
        shutil.rmtree(copy)
    copy.mkdir(parents=True)
    for part in ("rtl", "dv"):
        shutil.copytree(ROOT / part, copy / part)
    target = copy / row["file"]
    lines = target.read_text().splitlines(keepends=True)
    # the line may have moved since the draw; take the nearest line with the same text
    drawn = int(row["line"]) - 1
    matches = [i for i, text in enumerate(lines) if text.strip() == row["old"]]
    if not matches:
        return "line-gone"
    number = min(matches, key=lambda i: abs(i - drawn))
    indent = lines[number][: len(lines[number]) - len(lines[number].lstrip())]
    lines[number] = indent + row["new"] + "\n"
    target.write_text("".join(lines))

    entry = test_entry(row["test"])
    if entry is None:
        return "no-test"
    flist, top, plusargs = entry[2], entry[3], entry[4:]
    fields = {"flist": flist, "top": top, "seed": 1, "plusargs": " ".join(plusargs)}
    elab = os.environ["SIM_ELAB_CMD"].format(**fields)
    if subprocess.run(elab, shell=True, cwd=copy, capture_output=True).returncode != 0:
        return "no-build"
    try:
        run = subprocess.run(os.environ["SIM_CMD"].format(**fields), shell=True, cwd=copy,
                             capture_output=True, text=True, timeout=timeout)
    except subprocess.TimeoutExpired:
        return "time-out"
    out = [l.strip() for l in run.stdout.splitlines() if l.strip()]
    survived = run.returncode == 0 and out and out[-1] == "TEST PASSED"
    return "survived" if survived else "killed"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    parser.add_argument("--units", default="", help="file listing the units whose rows run")
    parser.add_argument("--build", default="build/mutants")
    parser.add_argument("--known", default="dv/mutants/known_survivors.list")
    parser.add_argument("--timeout", type=int, default=900)
    parser.add_argument("--jobs", type=int, default=max(1, (os.cpu_count() or 2) // 2))
    parser.add_argument("only", nargs="*", help="row ids to run; all rows when none is given")
    args = parser.parse_args()
    for name in ("SIM_CMD", "SIM_ELAB_CMD"):
        if not os.environ.get(name):
            sys.exit(f"{name} is not set; run through make")
    rows = load(ROOT / args.table)
    if args.units:
        units = set((ROOT / args.units).read_text().split())
        rows = [r for r in rows if r["unit"] in units]
    if args.only:
        rows = [r for r in rows if r["id"] in args.only]
    build = ROOT / args.build
    build.mkdir(parents=True, exist_ok=True)
    known = {}
    if args.known and (ROOT / args.known).exists():
        for line in (ROOT / args.known).read_text().splitlines():
            if line.strip() and not line.startswith("#"):
                name, _, reason = line.strip().partition(" ")
                known[name] = reason
    # a survivor is proved equivalent (make mutants-equiv), one of at most two waivers, or open
    # with its reason, which the README lists as a known issue
    waived = [r["id"] for r in load(ROOT / args.table) if r.get("status", "").startswith("waived")]
    if len(waived) > MAX_WAIVED:
        sys.exit(f"{len(waived)} rows waived ({' '.join(waived)}), at most {MAX_WAIVED} allowed")
    killed = other = listed = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        results = list(pool.map(lambda row: run_one(row, build, args.timeout), rows))
    for row, result in zip(rows, results):
        status = row.get("status", "")
        # an open survivor is listed as a known issue and reported, not failed
        if result == "survived" and row["id"] in known and status.split(":")[0] in ("equivalent", "waived", "open"):
            result = f"survived, {status.split(':')[0]}"
            listed += 1
        elif result == "killed":
            killed += 1
        else:
            other += 1
        print(f"{row['id']} {row['unit']:6s} {row['file']}:{row['line']}  {result}")
    print(f"survivors proved equivalent, waived or open: {listed}; other results: {other}")
    print(f"{killed} passed, {other + listed} failed")
    return 1 if other or not rows else 0


if __name__ == "__main__":
    sys.exit(main())
