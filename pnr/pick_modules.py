"""Copy the named modules of a Verilog netlist, each exactly once, to standard output."""

import re
import sys
from pathlib import Path


def main():
    if len(sys.argv) < 3:
        raise SystemExit("usage: pick_modules.py NETLIST MODULE...")
    wanted = set(sys.argv[2:])
    found = set()
    keep = False
    out = []
    for line in Path(sys.argv[1]).read_text().splitlines():
        start = re.match(r"\s*module\s+(\\\S+|[A-Za-z_][\w$]*)", line)
        if start:
            name = start.group(1)
            keep = name in wanted
            if keep:
                if name in found:
                    raise SystemExit(f"FAIL: module {name} is written twice")
                found.add(name)
        if keep:
            out.append(line)
        if re.match(r"\s*endmodule\b", line):
            keep = False
    missing = wanted - found
    if missing:
        raise SystemExit(f"FAIL: no module {' '.join(sorted(missing))} in {sys.argv[1]}")
    print("\n".join(out))


if __name__ == "__main__":
    main()
