#!/usr/bin/env python3
"""Proves mutant rows equivalent to the product: a miter of the unit module and its mutated copy."""
import argparse
import concurrent.futures
import json
import pathlib
import re
import shutil
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parent.parent.parent
HERE = pathlib.Path(__file__).resolve().parent
FF_TYPES = ("$dff", "$dffe", "$adff", "$adffe", "$sdff", "$sdffe", "$sdffce", "$aldff", "$aldffe",
            "$dffsr", "$dffsre")


# the model of the miter, as the formal flow builds it, with every undefined bit free
MODEL_SCRIPT = """{read}
prep -top miter
async2sync
setundef -anyseq
hierarchy -smtcheck
memory_nordff
chformal -assume -early
opt_clean
formalff -setundef -clk2ff -ff2anyinit -hierarchy
chformal -live -fair -cover -remove
opt_clean
flatten
setundef -undriven -anyseq
setattr -unset keep
delete -output
opt -full
techmap
opt -fast
memory_map -formal
formalff -clk2ff -ff2anyinit
simplemap
dffunmap
setundef -anyseq
aigmap
opt_clean
write_aiger -I -B -zinit {aig}
"""


def load_table(path):
    lines = path.read_text().splitlines()
    head = lines[0].split("\t")
    return {row["id"]: row for row in (dict(zip(head, l.split("\t"))) for l in lines[1:] if l.strip())}


def load_jobs(path):
    jobs = []
    for line in path.read_text().splitlines():
        line = line.split("#", 1)[0].strip()
        if line:
            fields = line.split()
            jobs.append({"id": fields[0], "expect": fields[1], "module": fields[2], "flist": fields[3],
                         "assume": fields[4:]})
    return jobs


def read_flist(files):
    return ["rtl/include"], files.split(",")


# A cut RAM keeps its ports and leaves its read data free. The miter gives both copies the
# same read data and asserts that both copies drive the same requests into it, so that a
# proof with the cut also holds with the RAM.
CUT_RAM = """module {name} #(
    parameter integer WIDTH = 24,
    parameter integer DEPTH = 256
) (
    input  wire                     clk,
    input  wire                     en,
    input  wire                     we,
    input  wire [$clog2(DEPTH)-1:0] addr,
    input  wire [        WIDTH-1:0] wmask,
    input  wire [        WIDTH-1:0] wdata,
    output wire [        WIDTH-1:0] rdata
);
endmodule
"""


def stub_of(work, incdirs, paths, module, name):
    """A module with the header of another and nothing inside, so that its outputs are free."""
    out = work / f"{module}.json"
    yosys(f"{slang_read(incdirs, [ROOT / p for p in paths], module)}; write_json {out}", work / f"{module}.log")
    ports = json.loads(out.read_text())["modules"][module]["ports"]
    # The header keeps the parameters, so that every instance keeps its own port widths. An
    # output declared reg would be a variable that nothing writes, so it becomes a wire.
    source = next((ROOT / p).read_text() for p in paths if re.search(rf"^\s*module\s+{module}\b",
                                                                   (ROOT / p).read_text(), re.M))
    start = re.search(rf"^\s*module\s+{module}\b", source, re.M)
    header = source[start.start():source.index(");", start.end()) + 2]
    header = re.sub(r"\boutput\s+reg\b", "output wire", header)
    return re.sub(rf"\bmodule\s+{module}\b", f"module {name}", header, count=1) + "\nendmodule\n", ports


def mutate(text, row):
    lines = text.splitlines(keepends=True)
    drawn = int(row["line"]) - 1
    matches = [i for i, line in enumerate(lines) if line.strip() == row["old"]]
    if not matches:
        sys.exit(f"{row['id']}: line gone")
    number = min(matches, key=lambda i: abs(i - drawn))
    indent = lines[number][: len(lines[number]) - len(lines[number].lstrip())]
    lines[number] = indent + row["new"] + "\n"
    return "".join(lines)


def yosys(script, log):
    proc = subprocess.run(["yosys", "-q", "-l", str(log), "-p", script], capture_output=True, text=True)
    if proc.returncode != 0:
        sys.exit(f"yosys failed, see {log}")


def slang_read(incdirs, files, top):
    inc = " ".join(f"-I {ROOT / d}" for d in incdirs)
    return f"read_slang {inc} --top {top} " + " ".join(str(f) for f in files)


def state_of(work, incdirs, files, module):
    """Ports of the module and the names of its registers and memories, flattened."""
    out = work / "gold.json"
    yosys(f"{slang_read(incdirs, files, module)}; proc; flatten; memory_collect; opt_clean; "
          f"write_json {out}", work / "state.log")
    design = json.loads(out.read_text())["modules"][module]
    ports = {name: (p["direction"], len(p["bits"])) for name, p in design["ports"].items()}
    bit_names = {}
    for name, net in design["netnames"].items():
        if net.get("hide_name"):
            continue
        for bit in net["bits"]:
            bit_names.setdefault(bit, set()).add(name)
    regs, aliases, mems = set(), {}, {}
    for cell in design["cells"].values():
        if cell["type"] in FF_TYPES:
            for bit in cell["connections"]["Q"]:
                names = bit_names.get(bit, set())
                if not names:
                    sys.exit(f"a register bit of {module} has no name")
                name = min(names, key=lambda n: (n.count("."), len(n), n))
                regs.add(name)
                aliases.setdefault(name, set()).update(names)
        elif cell["type"] == "$mem_v2":
            mems[cell["parameters"]["MEMID"].lstrip("\\")] = int(cell["parameters"]["SIZE"], 2)
    return ports, sorted(regs), aliases, mems


def hier(name):
    # flattened names keep the instance path with dots; escape the leaf when needed
    parts = name.split(".")
    return ".".join(p if re.fullmatch(r"[A-Za-z_][A-Za-z0-9_$]*(\[\d+\])*", p) else f"\\{p} "
                    for p in parts)


def write_miter(work, module, ports, regs, started, mems, environment, cut_ports):
    """Both copies share every input; an environment file may drive an input as <port>_env."""
    inputs = [(n, w) for n, (d, w) in ports.items() if d == "input"]
    outputs = [(n, w) for n, (d, w) in ports.items() if d == "output"]
    lines = ["module miter ("]
    lines += [f"    input wire [{w - 1}:0] {n}," for n, w in inputs[:-1]]
    lines += [f"    input wire [{inputs[-1][1] - 1}:0] {inputs[-1][0]}", ");", ""]
    lines += ["  // both copies start in reset", "  reg init = 1'b1;",
              "  always @(posedge clk) init <= 1'b0;", "  wire rst_n_env = rst_n && !init;"]
    text, lemmas = "", []
    for name in environment:
        if name.startswith("cut=") and ":" in name:
            path, cut_module = name[4:].split(":")
            lines += ["", f"  // cut {cut_module} {path}", "  always @* begin"]
            for port, info in cut_ports[cut_module].items():
                kind = "assume" if info["direction"] == "output" else "assert"
                lines.append(f"    {kind} (gold.{path}.{port} == gate.{path}.{port});")
            lines.append("  end")
            continue
        if name.startswith("cut="):
            path = name[4:]
            lines += ["", f"  // cut RAM {path}", "  always @* begin",
                      f"    assume (gold.{path}.rdata == gate.{path}.rdata);",
                      f"    assert (gold.{path}.en == gate.{path}.en);",
                      f"    if (gold.{path}.en) begin",
                      f"      assert (gold.{path}.we == gate.{path}.we);",
                      f"      assert (gold.{path}.addr == gate.{path}.addr);",
                      "    end",
                      f"    if (gold.{path}.en && gold.{path}.we) begin",
                      f"      assert (gold.{path}.wdata == gate.{path}.wdata);",
                      f"      assert (gold.{path}.wmask == gate.{path}.wmask);",
                      "    end", "  end"]
            continue
        if name.startswith("read-with="):
            continue
        if name.startswith("equal-except="):
            # lemma, proved with the rest: the copies differ at most in the named registers
            skip = set(name.split("=", 1)[1].split(","))
            lines += ["", "  always @* begin", "    if (!init) begin"]
            lines += [f"      assert (gold.{hier(r)} == gate.{hier(r)});" for r in regs if r not in skip]
            lines += ["    end", "  end"]
            for number, (mem, size) in enumerate(mems.items()):
                lines += [f"  integer lemma_{number};", "  always @* begin", "    if (!init) begin",
                          f"      for (lemma_{number} = 0; lemma_{number} < {size}; lemma_{number} = lemma_{number} + 1)",
                          f"        assert (gold.{hier(mem)}[lemma_{number}] == gate.{hier(mem)}[lemma_{number}]);",
                          "    end", "  end"]
            continue
        snippet = (HERE / "equiv" / f"{name}.svh").read_text().rstrip()
        text += snippet
        lines += ["", snippet]
        # A lemma is asserted in every cycle and assumed only for the cycles before, so the
        # first cycle in which it fails is never cut from a trace. The induction then takes
        # it as a constraint on the state that it starts from.
        for lemma in re.findall(r"^\s*wire\s+(lemma_\w+)\s*=", snippet, re.M):
            lemmas.append(lemma)
            lines += [f"  reg {lemma}_held = 1'b1;",
                      f"  always @(posedge clk) {lemma}_held <= init || {lemma};",
                      "  always @* begin",
                      f"    if (!init) assert ({lemma});",
                      f"    assume ({lemma}_held);",
                      "  end"]
    driven = {n: (f"{n}_env" if n == "rst_n" or f"{n}_env" in text else n) for n, _ in inputs}
    lines.append("")
    for inst in ("gold", "gate"):
        for n, w in outputs:
            lines.append(f"  wire [{w - 1}:0] {inst}_{n};")
    for inst, name in (("gold", module), ("gate", module + "_gate")):
        conns = [f"      .{n}({driven[n]})" for n, _ in inputs] + [f"      .{n}({inst}_{n})" for n, _ in outputs]
        lines += [f"  {name} {inst} (", ",\n".join(conns), "  );"]
    lines += ["", "  // the state that reset leaves alone starts equal in both copies", "  always @* begin",
              "    if (init) begin"]
    lines += [f"      assume (gold.{hier(r)} == gate.{hier(r)});" for r in started]
    lines += ["    end", "  end"]
    for number, (mem, size) in enumerate(mems.items()):
        lines += [f"  integer word_{number};", "  always @* begin", "    if (init) begin",
                  f"      for (word_{number} = 0; word_{number} < {size}; word_{number} = word_{number} + 1)",
                  f"        assume (gold.{hier(mem)}[word_{number}] == gate.{hier(mem)}[word_{number}]);",
                  "    end", "  end"]
    # an output that its reader takes only with a strobe is compared only then
    strobes = dict(name.split("=", 1)[1].split(":") for name in environment if name.startswith("read-with="))
    unknown = (set(strobes) | set(strobes.values())) - {n for n, _ in outputs}
    if unknown:
        sys.exit(f"read-with names no output: {' '.join(sorted(unknown))}")
    lines += ["", "  always @* begin"]
    for n, _ in outputs:
        if n in strobes:
            lines.append(f"    if (gold_{strobes[n]}) assert (gold_{n} == gate_{n});")
        else:
            lines.append(f"    assert (gold_{n} == gate_{n});")
    lines += ["  end", "", "endmodule", ""]
    (work / "miter.sv").write_text("\n".join(lines))
    return lemmas


def prove(row, job, work, timeout):
    if work.exists():
        shutil.rmtree(work)
    (work / "gate").mkdir(parents=True)
    incdirs, files = read_flist(job["flist"])
    cut = any(name.startswith("cut=") and ":" not in name for name in job["assume"])
    if cut:
        files = [f for f in files if pathlib.Path(f).name not in ("dln_ram_sp.v", "dln_ram_flops.v")]
        (work / "cut.v").write_text(CUT_RAM.format(name="dln_ram_sp"))
        (work / "gate" / "cut.v").write_text(CUT_RAM.format(name="dln_ram_sp_gate"))
    names = {"dln_ram_sp"} if cut else set()
    # a cut module keeps its ports; its outputs are shared and its inputs compared
    cut_ports, stubs = {}, []
    for name in job["assume"]:
        if name.startswith("cut=") and ":" in name:
            module = name.split(":")[1]
            if module in stubs:
                continue
            source = next(f for f in files if re.search(rf"^\s*module\s+{module}\b", (ROOT / f).read_text(), re.M))
            for suffix in ("", "_gate"):
                text, cut_ports[module] = stub_of(work, incdirs, files, module, module + suffix)
                (work / (("gate/" if suffix else "") + f"{module}.v")).write_text(text)
            files.remove(source)
            stubs.append(module)
            names.add(module)
    for f in files:
        names.update(re.findall(r"^\s*module\s+(\w+)", (ROOT / f).read_text(), re.M))
    gate_files = []
    for f in files:
        text = (ROOT / f).read_text()
        if f == row["file"]:
            text = mutate(text, row)
        for name in names:
            text = re.sub(rf"\b{name}\b", name + "_gate", text)
        target = work / "gate" / pathlib.Path(f).name
        target.write_text(text)
        gate_files.append(target)
    gold_files = [ROOT / f for f in files] + [work / f"{m}.v" for m in stubs]
    gate_files += [work / "gate" / f"{m}.v" for m in stubs]
    if cut:
        gold_files.append(work / "cut.v")
        gate_files.append(work / "gate" / "cut.v")
    # the state list reads the cuts as black boxes, so that what drives them stays
    boxes = []
    for stub in [f for f in gold_files if f.parent == work]:
        box = work / f"box_{stub.name}"
        box.write_text("(* blackbox *)\n" + stub.read_text())
        boxes.append(box)
    plain = [f for f in gold_files if f.parent != work]
    ports, regs, aliases, mems = state_of(work, incdirs, plain + boxes, job["module"])
    # The register that the mutated line writes is left out of the equal start. Where the line
    # is its reset value, both copies show their own reset values in the first cycle, so
    # assuming them equal would be false and the proof would hold for no input at all.
    target = re.match(r"\s*(\w+)\s*(\[[^]]*\])?\s*<?=", row["new"])
    mutated = {r for r in regs if target and any(a.split(".")[-1] == target.group(1) for a in aliases[r])}
    started = [r for r in regs if r not in mutated]
    lemmas = write_miter(work, job["module"], ports, regs, started, mems, job["assume"], cut_ports)
    aig = work / "miter.aig"
    read = slang_read(incdirs, gold_files + gate_files + [work / "miter.sv"], "miter")
    (work / "miter.ys").write_text(MODEL_SCRIPT.format(read=read, aig=aig))
    yosys(f"script {work / 'miter.ys'}", work / "model.log")
    # dprove merges the registers that it proves equal by induction, then proves the rest
    try:
        # with a lemma, signal correspondence first merges under the constraints, so that
        # the lemma's implication is known in the induction step
        merge = "strash; scorr -c; " if lemmas else ""
        proc = subprocess.run(["yosys-abc", "-c", f"read_aiger {aig}; {merge}fold; strash; print_stats; "
                               f"dprove -T {timeout}"],
                              capture_output=True, text=True, timeout=timeout)
        out = proc.stdout + proc.stderr
    except subprocess.TimeoutExpired as error:
        out = (error.stdout or b"").decode() + "\nwall-clock time-out\n"
    (work / "prove.log").write_text(out)
    # a miter that signal correspondence leaves with no register is proved by a combinational check
    combinational = re.search(r"no latches\. Running CEC\.\s*(\w+)", out)
    if "Networks are equivalent" in out or (combinational and combinational.group(1) == "UNSATISFIABLE"):
        status = "proved equivalent"
    elif "networks are not equivalent" in out.lower() or (combinational and combinational.group(1) == "SATISFIABLE"):
        status = "not equivalent"
    else:
        status = "undecided"
    return status, len(regs), len(mems)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", default=str(HERE / "mutants.tsv"))
    parser.add_argument("--jobs-file", default=str(HERE / "equiv.list"))
    parser.add_argument("--build", default="build/mutants-equiv")
    parser.add_argument("--timeout", type=int, default=2400, help="seconds per proof")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("only", nargs="*")
    args = parser.parse_args()
    table = load_table(pathlib.Path(args.table))
    jobs = load_jobs(pathlib.Path(args.jobs_file))
    build = ROOT / args.build
    build.mkdir(parents=True, exist_ok=True)
    chosen = [(number, job) for number, job in enumerate(jobs) if not args.only or job["id"] in args.only]

    def run(item):
        number, job = item
        return prove(table[job["id"]], job, build / f"{number:02d}-{job['id']}", args.timeout)

    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        results = list(pool.map(run, chosen))
    failed = 0
    for (number, job), (status, nregs, nmems) in zip(chosen, results):
        wanted = "proved equivalent" if job["expect"] == "equivalent" else "not equivalent"
        failed += status != wanted
        print(f"{job['id']} {job['module']:15s} {nregs:4d} registers {nmems:3d} memories  {status}"
              f"{'' if status == wanted else ', expected ' + wanted}")
    print(f"{len(chosen) - failed} as expected, {failed} not")
    return 1 if failed or not chosen else 0


if __name__ == "__main__":
    sys.exit(main())
