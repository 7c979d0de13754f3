#!/usr/bin/env python3
"""Counts SRAM macro bits and hardware multipliers of one build with Yosys and checks the limits."""
import json
import pathlib
import re
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parent.parent
LIMITS = {"large": (3_300_000, 32), "small": (850_000, 32)}
MULT_MAX_W = 18
MACRO_FILES = "rtl/common/dln_ram_tiles.v rtl/common/dln_sram_macro.v"
MACRO = re.compile(r"RM_IHPSG13_1P_(\d+)x(\d+)_c\d(_bm_bist)?$")
SHAPES = [(4096, 16, 3), (4096, 8, 3), (1024, 16, 2), (1024, 8, 2), (512, 16, 2), (512, 8, 3),
          (256, 16, 2), (256, 8, 3)]


def stubs(path):
    # port-only models of the macros, so that the count sees each instance
    text = []
    for depth, width, column in SHAPES:
        aw = depth.bit_length() - 1
        text.append(f"(* blackbox *) module RM_IHPSG13_1P_{depth}x{width}_c{column}_bm_bist (\n"
                    f"  input A_CLK, input A_MEN, input A_WEN, input A_REN, input [{aw-1}:0] A_ADDR,\n"
                    f"  input [{width-1}:0] A_DIN, input A_DLY, output [{width-1}:0] A_DOUT,\n"
                    f"  input [{width-1}:0] A_BM, input A_BIST_CLK, input A_BIST_EN, input A_BIST_MEN,\n"
                    f"  input A_BIST_WEN, input A_BIST_REN, input [{aw-1}:0] A_BIST_ADDR,\n"
                    f"  input [{width-1}:0] A_BIST_DIN, input [{width-1}:0] A_BIST_BM);\nendmodule\n")
    path.write_text("".join(text))


def is_const(bits):
    return all(isinstance(b, str) for b in bits)


def count(build, out_dir):
    out_dir.mkdir(parents=True, exist_ok=True)
    stub = out_dir / "macro_stubs.v"
    stubs(stub)
    netlist = out_dir / f"{build}.json"
    script = (f"read_slang -D DLN_SRAM_MACROS -f rtl/dln_{build}.f {MACRO_FILES} {stub} --top dln_top; "
              "hierarchy -top dln_top; proc; flatten; opt -fast; wreduce; opt_clean; "
              f"write_json {netlist}")
    log = out_dir / f"{build}.yosys.log"
    with open(log, "w") as handle:
        code = subprocess.run(["yosys", "-q", "-p", script], cwd=ROOT, stdout=handle,
                              stderr=subprocess.STDOUT).returncode
    if code != 0:
        sys.exit(f"{build}: yosys failed, see {log}")
    design = json.loads(netlist.read_text())
    top = design["modules"]["dln_top"]
    sram_bits = 0
    macros = {}
    multipliers = []
    for name, cell in top["cells"].items():
        match = MACRO.match(cell["type"])
        if match:
            bits = int(match.group(1)) * int(match.group(2))
            sram_bits += bits
            macros[cell["type"]] = macros.get(cell["type"], 0) + 1
        elif cell["type"] == "$mul":
            a = cell["connections"]["A"]
            b = cell["connections"]["B"]
            if not is_const(a) and not is_const(b):
                multipliers.append((name, len(a), len(b)))
    return sram_bits, macros, multipliers


def main():
    builds = sys.argv[1:] or ["large", "small"]
    failed = False
    for build in builds:
        bits, macros, mults = count(build, ROOT / "build" / "syn" / build)
        bit_limit, mult_limit = LIMITS[build]
        wide = [m for m in mults if max(m[1], m[2]) > MULT_MAX_W]
        print(f"{build}: SRAM macro bits {bits:,} (limit {bit_limit:,}), "
              f"multipliers {len(mults)} (limit {mult_limit}), over {MULT_MAX_W} bits: {len(wide)}")
        for kind, number in sorted(macros.items()):
            print(f"  {number:4d} x {kind}")
        for name, aw, bw in mults:
            print(f"  multiplier {aw} x {bw}  {name}")
        if bits > bit_limit or len(mults) > mult_limit or wide or bits == 0:
            failed = True
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
