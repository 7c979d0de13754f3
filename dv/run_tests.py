#!/usr/bin/env python3
"""Runs the test list in Verilator and in the simulator and prints one line per run."""
import argparse
import concurrent.futures
import os
import pathlib
import shlex
import subprocess
import sys
import time

ROOT = pathlib.Path(__file__).resolve().parent.parent
PASS_LINE = "TEST PASSED"


def read_list(path):
    tests = []
    for number, line in enumerate(path.read_text().splitlines(), 1):
        line = line.split("#", 1)[0].strip()
        if not line:
            continue
        fields = line.split()
        if len(fields) < 4:
            sys.exit(f"{path}:{number}: expected: name simulators flist top [plusargs]")
        tests.append({"name": fields[0], "sims": fields[1].split(","), "flist": fields[2],
                      "top": fields[3], "plusargs": fields[4:]})
    return tests


def read_known(path):
    known = {}
    if path.exists():
        for line in path.read_text().splitlines():
            line = line.strip()
            if line and not line.startswith("#"):
                name, _, reason = line.partition(" ")
                known[name] = reason.strip()
    return known


def run(cmd, log, timeout):
    start = time.time()
    with open(log, "w") as out:
        try:
            proc = subprocess.run(cmd, cwd=ROOT, stdout=out, stderr=subprocess.STDOUT, timeout=timeout,
                                  shell=isinstance(cmd, str))
            code = proc.returncode
        except subprocess.TimeoutExpired:
            out.write("\nwall-clock time-out\n")
            code = -1
    return code, time.time() - start


def passed(code, log):
    lines = [l.strip() for l in pathlib.Path(log).read_text(errors="replace").splitlines() if l.strip()]
    tail = [l for l in lines if not l.startswith("- ")]
    return code == 0 and bool(tail) and tail[-1] == PASS_LINE


def verilator_build(flist, top, build, timeout, coverage=False):
    key = f"{pathlib.Path(flist).with_suffix('').as_posix().replace('/', '_')}_{top}"
    obj = build / f"{key}.vobj"
    log = build / f"{key}.build.log"
    cmd = ["verilator", "--binary", "--timing", "--assert", "-Wno-fatal", "-Wno-lint", "-Wno-style",
           "-j", "4", "-MAKEFLAGS", "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1", "-f", flist, "--top-module", top, "-Mdir", str(obj), "-o", "sim"]
    if coverage:
        cmd += ["--coverage-line", "--coverage-user"]
    code, secs = run(cmd, log, timeout)
    return code == 0, secs, obj, log


def verilator_run(test, build, seed, timeout, built, coverage=None):
    ok, secs, obj, log = built.result()
    if not ok:
        return False, secs, log
    run_log = build / f"{test['name']}.verilator.log"
    plus = [f"+verilator+seed+{seed}"] + test["plusargs"]
    if coverage:
        plus.append(f"+verilator+coverage+file+{coverage / (test['name'] + '.dat')}")
    code, more = run([str(obj / "sim")] + plus, run_log, timeout)
    return passed(code, run_log), more, run_log


def simulator_run(test, build, seed, timeout, built=None, coverage=None):
    log = build / f"{test['name']}.sim.log"
    template = os.environ.get("SIM_CMD")
    if not template:
        pathlib.Path(log).write_text("SIM_CMD is not set\n")
        return False, 0.0, log
    cmd = template.format(flist=test["flist"], top=test["top"], seed=seed,
                          plusargs=" ".join(shlex.quote(p) for p in test["plusargs"]))
    code, secs = run(cmd, log, timeout)
    return passed(code, log), secs, log


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--list", default="dv/tests.list")
    parser.add_argument("--known", default="dv/known_failing.list")
    parser.add_argument("--build", default="build/test")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--timeout", type=int, default=1200)
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--coverage", action="store_true",
                        help="run every test in Verilator with line, branch and cover-point counts")
    parser.add_argument("only", nargs="*")
    args = parser.parse_args()

    build = ROOT / args.build
    build.mkdir(parents=True, exist_ok=True)
    tests = read_list(ROOT / args.list)
    if args.only:
        tests = [t for t in tests if t["name"] in args.only]
    known = read_known(ROOT / args.known)
    coverage = None
    if args.coverage:
        coverage = build / "coverage"
        coverage.mkdir(exist_ok=True)
        for test in tests:
            test["sims"] = ["verilator"]
    runners = {"verilator": verilator_run, "sim": simulator_run}

    jobs = []
    builds = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        vdir = build / "verilator"
        vdir.mkdir(exist_ok=True)
        for test in tests:
            key = (test["flist"], test["top"])
            if "verilator" in test["sims"] and key not in builds:
                builds[key] = pool.submit(verilator_build, test["flist"], test["top"], vdir, args.timeout,
                                          args.coverage)
        for test in tests:
            for sim in test["sims"]:
                if sim not in runners:
                    sys.exit(f"unknown simulator {sim} in {test['name']}")
                sub = build / sim
                sub.mkdir(exist_ok=True)
                built = builds.get((test["flist"], test["top"]))
                jobs.append((test, sim, pool.submit(runners[sim], test, sub, args.seed, args.timeout, built,
                                                     coverage)))

    good = bad = known_bad = 0
    for test, sim, future in jobs:
        ok, secs, log = future.result()
        name = f"{test['name']}[{sim}]"
        if ok:
            good += 1
            state = "PASS"
        elif test["name"] in known:
            known_bad += 1
            state = "KNOWN-FAIL"
        else:
            bad += 1
            state = "FAIL"
        print(f"{state:10s} {name:40s} {secs:7.1f} s  {log.relative_to(ROOT)}")
    print(f"failures listed as known issues in the README: {known_bad}; new failures: {bad}")
    print(f"{good} passed, {bad + known_bad} failed")
    return 1 if bad or not jobs else 0


if __name__ == "__main__":
    sys.exit(main())
