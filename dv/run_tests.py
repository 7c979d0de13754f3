#!/usr/bin/env python3
"""Runs the test list in Verilator and in the simulator and prints one line per run."""
import argparse
import concurrent.futures
import os
import pathlib
import re
import shlex
import subprocess
import sys
import time

ROOT = pathlib.Path(__file__).resolve().parent.parent
PASS_LINE = "TEST PASSED"
FAIL_LINE = "TEST FAILED"
SIMULATORS = ("verilator", "sim")
# the top-level bench's last report names the checks that failed, or none
CHECKS_LINE = re.compile(r"^failed checks: (.*)$", re.M)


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


def read_names(path):
    names = []
    for line in path.read_text().splitlines():
        line = line.split("#", 1)[0].strip()
        if line:
            names.append(line.split()[0])
    return names


def read_known(path):
    """The checks that each listed test may fail in each simulator."""
    known = {}
    if not path.exists():
        return known
    for number, line in enumerate(path.read_text().splitlines(), 1):
        line = line.strip()
        if not line or line.startswith("#"):
            continue
        fields = line.split(None, 3)
        if len(fields) < 4:
            sys.exit(f"{path}:{number}: expected: name simulators checks reason")
        name, sims, checks, _ = fields
        checks = checks.split(",")
        for sim in sims.split(","):
            if sim not in SIMULATORS:
                sys.exit(f"{path}:{number}: unknown simulator {sim}")
            for check in checks:
                if not re.fullmatch(r"[a-z_]+", check):
                    sys.exit(f"{path}:{number}: bad check name {check}")
            known.setdefault((name, sim), set()).update(checks)
    return known


# processor seconds of each command and the processes it waited for, by log file
CPU = {}


def run(cmd, log, timeout):
    start = time.time()
    with open(log, "w") as out:
        # exec, so that a time-out ends the simulator and not only its shell
        shell = isinstance(cmd, str)
        proc = subprocess.Popen("exec " + cmd if shell else cmd, cwd=ROOT, stdout=out, stderr=subprocess.STDOUT,
                                shell=shell)
        # wait4 gives the child's own processor time, which the other threads' children do not disturb
        while True:
            pid, status, usage = os.wait4(proc.pid, os.WNOHANG)
            if pid:
                code = os.waitstatus_to_exitcode(status)
                proc.returncode = code
                break
            if time.time() - start > timeout:
                proc.kill()
                pid, status, usage = os.wait4(proc.pid, 0)
                proc.returncode = -1
                out.write("\nwall-clock time-out\n")
                code = -1
                break
            time.sleep(0.2)
    CPU[pathlib.Path(log)] = usage.ru_utime + usage.ru_stime
    return code, time.time() - start


def passed(code, log):
    lines = [l.strip() for l in pathlib.Path(log).read_text(errors="replace").splitlines() if l.strip()]
    tail = [l for l in lines if not l.startswith("- ")]
    return code == 0 and bool(tail) and tail[-1] == PASS_LINE


def failed_checks(code, log, sim):
    """The checks a failed run names in its report, or why the run cannot be excused."""
    if code is None:
        return None, "not run"
    if code < 0:
        return None, "time-out or crash"
    text = pathlib.Path(log).read_text(errors="replace")
    reports = list(CHECKS_LINE.finditer(text))
    if len(reports) != 1 or code == 0 or FAIL_LINE not in text[reports[0].end():]:
        return None, "did not end at its report"
    checks = set(reports[0].group(1).split()) - {"none"}
    # A bound checker's assertion stops a Verilator run before the report. The simulator runs on, and
    # its message is the only trace of the failure.
    if sim == "sim":
        pattern = os.environ.get("SIM_ERROR_LINE")
        if not pattern:
            return None, "SIM_ERROR_LINE is not set"
        for line in text.splitlines():
            match = re.match(pattern, line)
            if match and line[match.end():].strip() != FAIL_LINE:
                checks.add("assertion")
    if not checks:
        return None, "failed with no failed check"
    return checks, ""


def list_files(flist):
    files = []
    for line in (ROOT / flist).read_text().splitlines():
        line = line.split("//", 1)[0].strip()
        if line.startswith(("-f ", "-F ")):
            files += list_files(line.split()[1])
        elif line and not line.startswith(("+", "-")):
            files.append(line)
    return files


def design_modules(flist, top):
    """The RTL modules that the bench's top instantiates, which start from random register values."""
    files = list_files(flist)
    defined = set()
    for name in files:
        if name.startswith("rtl/"):
            defined.update(re.findall(r"^\s*module\s+(\w+)", (ROOT / name).read_text(), re.M))
    for name in files:
        if name.startswith("rtl/"):
            continue
        text = re.sub(r"//.*", "", (ROOT / name).read_text())
        bench = re.search(rf"^\s*module\s+{top}\b(.*?)^\s*endmodule", text, re.M | re.S)
        if bench:
            return sorted(m for m in defined if re.search(rf"^\s*{m}\s*(#\s*\(|\w+\s*\()", bench.group(1), re.M))
    sys.exit(f"{flist}: no module {top}")


def verilator_build(flist, top, build, timeout, jobs, coverage=False):
    key = f"{pathlib.Path(flist).with_suffix('').as_posix().replace('/', '_')}_{top}"
    obj = build / f"{key}.vobj"
    log = build / f"{key}.build.log"
    cmd = ["verilator", "--binary", "--timing", "--assert", "--x-initial", "unique", "-Wno-fatal", "-Wno-lint", "-Wno-style",
           "-j", str(jobs), "-MAKEFLAGS", "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1", "-f", flist, "--top-module", top, "-Mdir", str(obj), "-o", "sim"]
    if coverage:
        cmd += ["--coverage-line", "--coverage-user"]
    code, secs = run(cmd, log, timeout)
    return code == 0, secs, obj, log


def verilator_run(test, build, seed, timeout, built, coverage=None):
    ok, secs, obj, log = built.result()
    if not ok:
        return False, secs, log, None
    run_log = build / f"{test['name']}.verilator.log"
    # every variable without an initial value starts from a value drawn from the seed
    plus = [f"+verilator+seed+{seed}", "+verilator+rand+reset+2"] + test["plusargs"]
    counts = None
    if coverage:
        counts = coverage / (test["name"] + ".dat")
        counts.unlink(missing_ok=True)
        plus.append(f"+verilator+coverage+file+{counts}")
    code, more = run([str(obj / "sim")] + plus, run_log, timeout)
    ok = passed(code, run_log)
    if ok and counts and not counts.exists():
        with open(run_log, "a") as out:
            out.write(f"\nno coverage file {counts.name}\n")
        ok = False
    return ok, more, run_log, code


def simulator_run(test, build, seed, timeout, built=None, coverage=None):
    log = build / f"{test['name']}.sim.log"
    template = os.environ.get("SIM_CMD")
    if not template:
        pathlib.Path(log).write_text("SIM_CMD is not set\n")
        return False, 0.0, log, None
    cmd = template.format(flist=test["flist"], top=test["top"], seed=seed,
                          plusargs=" ".join(shlex.quote(p) for p in test["plusargs"]))
    # the design alone starts from random register values; the bench keeps its own start
    design = design_modules(test["flist"], test["top"])
    if design:
        start = os.environ.get("SIM_RANDOM_START")
        if not start:
            pathlib.Path(log).write_text("SIM_RANDOM_START is not set\n")
            return False, 0.0, log, None
        cmd += "".join(" " + start.format(dut=module, seed=seed) for module in design)
    code, secs = run(cmd, log, timeout)
    return passed(code, log), secs, log, code


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--list", default="dv/tests.list")
    parser.add_argument("--known", default="dv/known_failing.list")
    parser.add_argument("--build", default="build/test")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--timeout", type=int, default=1200, help="seconds a run may take")
    parser.add_argument("--build-timeout", type=int, default=3600, help="seconds a Verilator build may take")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--build-jobs", type=int, help="compiler jobs of each Verilator build; --jobs unless given")
    parser.add_argument("--coverage", action="store_true",
                        help="run every test in Verilator with line, branch and cover-point counts; "
                             "any failure fails, known or not, since its counts are missing")
    parser.add_argument("--select", help="file naming the tests of the list to run, one a line")
    parser.add_argument("only", nargs="*")
    args = parser.parse_args()

    build = ROOT / args.build
    build.mkdir(parents=True, exist_ok=True)
    tests = read_list(ROOT / args.list)
    if args.select:
        names = read_names(ROOT / args.select)
        known_names = {t["name"] for t in tests}
        unknown = [n for n in names if n not in known_names]
        if unknown:
            sys.exit(f"{args.select}: not in {args.list}: {' '.join(unknown)}")
        order = {n: i for i, n in enumerate(names)}
        tests = sorted((t for t in tests if t["name"] in order), key=lambda t: order[t["name"]])
    if args.only:
        tests = [t for t in tests if t["name"] in args.only]
    known = {} if args.coverage else read_known(ROOT / args.known)
    coverage = None
    if args.coverage:
        coverage = build / "coverage"
        coverage.mkdir(exist_ok=True)
        for test in tests:
            test["sims"] = ["verilator"]
    runners = {"verilator": verilator_run, "sim": simulator_run}

    # A Verilator run is queued only once its build is done, so no worker waits on a build.
    jobs = []
    builds = {}
    waiting = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        vdir = build / "verilator"
        vdir.mkdir(exist_ok=True)
        for test in tests:
            key = (test["flist"], test["top"])
            if "verilator" in test["sims"] and key not in builds:
                builds[key] = pool.submit(verilator_build, test["flist"], test["top"], vdir, args.build_timeout,
                                          args.build_jobs or args.jobs, args.coverage)
        for order, test in enumerate(tests):
            for sim in test["sims"]:
                if sim not in runners:
                    sys.exit(f"unknown simulator {sim} in {test['name']}")
                sub = build / sim
                sub.mkdir(exist_ok=True)
                if sim == "verilator":
                    waiting.setdefault((test["flist"], test["top"]), []).append((order, test, sub))
                else:
                    jobs.append((order, test, sim, pool.submit(runners[sim], test, sub, args.seed, args.timeout,
                                                                None, coverage)))
        keys = {future: key for key, future in builds.items()}
        for built in concurrent.futures.as_completed(keys):
            for order, test, sub in waiting.get(keys[built], []):
                jobs.append((order, test, "verilator", pool.submit(verilator_run, test, sub, args.seed, args.timeout,
                                                                   built, coverage)))
    jobs = [job[1:] for job in sorted(jobs, key=lambda job: (job[0], job[2] != "verilator"))]

    for (flist, top), future in builds.items():
        ok, secs, obj, log = future.result()
        print(f"{'BUILT' if ok else 'NO BUILD':10s} {flist + ' ' + top:40s} {secs:7.1f} s {CPU.get(log, 0):7.1f} s cpu"
              f"  {log.relative_to(ROOT)}")
    good = bad = known_bad = 0
    for test, sim, future in jobs:
        ok, secs, log, code = future.result()
        name = f"{test['name']}[{sim}]"
        excused = known.get((test["name"], sim))
        note = ""
        if ok:
            good += 1
            state = "PASS"
        elif excused is None:
            bad += 1
            state = "FAIL"
        else:
            # a listed run is excused only for the checks its entry names
            checks, why = failed_checks(code, log, sim)
            if checks is not None and checks <= excused:
                known_bad += 1
                state = "KNOWN-FAIL"
                note = f"  ({' '.join(sorted(checks))})"
            else:
                bad += 1
                state = "FAIL"
                note = f"  (listed; {why or 'not excused: ' + ' '.join(sorted(checks - excused))})"
        print(f"{state:10s} {name:40s} {secs:7.1f} s {CPU.get(pathlib.Path(log), 0):7.1f} s cpu  {log.relative_to(ROOT)}"
              f"{note}")
    print(f"failures listed as known issues in the README: {known_bad}; new failures: {bad}")
    print(f"{good} passed, {bad + known_bad} failed")
    return 1 if bad or not jobs else 0


if __name__ == "__main__":
    sys.exit(main())
