#!/usr/bin/env python3
"""Applies each mutant of mutants.tsv to a copy of the tree and runs its test there."""
import argparse
import pathlib
import shutil
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parent.parent.parent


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
    number = int(row["line"]) - 1
    if number >= len(lines) or lines[number].strip() != row["old"]:
        return "line-gone"
    indent = lines[number][: len(lines[number]) - len(lines[number].lstrip())]
    lines[number] = indent + row["new"] + "\n"
    target.write_text("".join(lines))

    entry = test_entry(row["test"])
    if entry is None:
        return "no-test"
    flist, top, plusargs = entry[2], entry[3], entry[4:]
    obj = copy / "obj"
    build_cmd = ["verilator", "--binary", "--timing", "--assert", "-Wno-fatal", "-Wno-lint", "-Wno-style",
                 "-MAKEFLAGS", "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1",
                 "-f", flist, "--top-module", top, "-Mdir", str(obj), "-o", "sim"]
    if subprocess.run(build_cmd, cwd=copy, capture_output=True).returncode != 0:
        return "no-build"
    try:
        run = subprocess.run([str(obj / "sim")] + plusargs, cwd=copy, capture_output=True, text=True,
                             timeout=timeout)
    except subprocess.TimeoutExpired:
        return "time-out"
    out = [l.strip() for l in run.stdout.splitlines() if l.strip() and not l.startswith("- ")]
    survived = run.returncode == 0 and out and out[-1] == "TEST PASSED"
    return "survived" if survived else "killed"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    parser.add_argument("--units", default="", help="file listing the units whose rows run")
    parser.add_argument("--build", default="build/mutants")
    parser.add_argument("--timeout", type=int, default=900)
    args = parser.parse_args()
    rows = load(ROOT / args.table)
    if args.units:
        units = set((ROOT / args.units).read_text().split())
        rows = [r for r in rows if r["unit"] in units]
    build = ROOT / args.build
    build.mkdir(parents=True, exist_ok=True)
    killed = other = 0
    for row in rows:
        result = run_one(row, build, args.timeout)
        print(f"{row['id']} {row['unit']:6s} {result}")
        if result == "killed":
            killed += 1
        else:
            other += 1
    print(f"{killed} passed, {other} failed")
    return 1 if other or not rows else 0


if __name__ == "__main__":
    sys.exit(main())
