#!/usr/bin/env python3
"""Draws mutant lines once with shuf and appends rows to mutants.tsv (deliberate test bugs)."""
import pathlib
import re
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parent.parent.parent
TABLE = ROOT / "dv/mutants/mutants.tsv"
UNITS = ["fe", "pre", "sig", "gi", "sync", "fft", "pmap", "chest", "trk", "fdi", "csr"]
CONTROL = re.compile(r"state|valid|ready|count|cnt|done|busy|last|first|req|ack|ptr|flag|sel|owner|lock|phase_q|_en\b|enable|start|stop|abort|drop")

# fixed operator list, tried in this order on a drawn line
OPERATORS = [
    (r"==", "!="),
    (r"!=", "=="),
    (r"&&", "||"),
    (r"\|\|", "&&"),
    (r"(?<![<>=!])>=", ">"),
    (r"(?<![<>=!])>(?![>=])", ">="),
    (r"(?<=[\w\)\]] )<(?![<=])", "<="),
    (r"\+ 1'b1", "- 1'b1"),
    (r"1'b1", "1'b0"),
    (r"1'b0", "1'b1"),
    (r"(?<=\w) \+ (?=\w)", " - "),
    (r"(?<=\w) - (?=\w)", " + "),
    (r"(?<=[\w\)]) & (?=[\w\(~])", " | "),
    (r"(?<=[\w\)]) \| (?=[\w\(~])", " & "),
    (r"(?<=[\w\)]) \^ (?=[\w\(~])", " | "),
    (r"!(?=\w)", ""),
]


def candidates():
    rows = []
    for unit in UNITS:
        for path in sorted((ROOT / "rtl" / unit).glob("*.v")):
            in_block_comment = False
            for number, text in enumerate(path.read_text().splitlines(), 1):
                code = text.split("//", 1)[0]
                if "/*" in code:
                    in_block_comment = True
                if in_block_comment:
                    in_block_comment = "*/" not in code
                    continue
                stripped = code.strip()
                if not stripped or stripped.startswith(("input", "output", "localparam", "parameter", "`", "module", "wire [", "reg ")):
                    continue
                for pattern, new in OPERATORS:
                    if re.search(pattern, code):
                        kind = "control" if CONTROL.search(code) else "data"
                        rows.append((unit, path.relative_to(ROOT).as_posix(), number, kind))
                        break
    return rows


def mutate(text):
    for pattern, new in OPERATORS:
        match = re.search(pattern, text.split("//", 1)[0])
        if match:
            return text[:match.start()] + new + text[match.end():]
    return None


def shuf(lines, count, seed):
    # shuf with a fixed random source, so the draw is repeatable
    source = ROOT / "build" / "shuf-source"
    source.parent.mkdir(exist_ok=True)
    source.write_bytes((seed * 4096).encode())
    out = subprocess.run(["shuf", "-n", str(count), f"--random-source={source}"], input="\n".join(lines),
                         capture_output=True, text=True, check=True).stdout
    return [l for l in out.splitlines() if l]


def main():
    count = int(sys.argv[1]) if len(sys.argv) > 1 else 30
    seed = sys.argv[2] if len(sys.argv) > 2 else "dln-mutants"
    existing = TABLE.read_text().splitlines() if TABLE.exists() else []
    taken = {tuple(l.split("\t")[1:4]) for l in existing[1:]}
    pool = [r for r in candidates() if (r[0], r[1], str(r[2])) not in taken]
    picked = []
    for kind in ("control", "data"):
        keys = [f"{u}\t{p}\t{n}" for u, p, n, k in pool if k == kind]
        picked += [(kind, key) for key in shuf(keys, count // 2, seed + kind)]
    rows = existing or ["id\tunit\tfile\tline\tkind\told\tnew\ttest\tstatus"]
    next_id = max([int(r.split("\t")[0][1:]) for r in rows[1:]] + [0]) + 1
    for kind, key in picked:
        unit, path, number = key.split("\t")
        text = (ROOT / path).read_text().splitlines()[int(number) - 1]
        new = mutate(text)
        rows.append(f"M{next_id:02d}\t{unit}\t{path}\t{number}\t{kind}\t{text.strip()}\t{new.strip()}\tunit_{unit}\tnot run")
        next_id += 1
    TABLE.write_text("\n".join(rows) + "\n")
    print(f"{len(picked)} rows added to {TABLE.relative_to(ROOT)}")


if __name__ == "__main__":
    main()
