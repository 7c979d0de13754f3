#!/usr/bin/env python3
"""Decode a preamble written by tb_regs (+preamble_dump=FILE) as the specification defines it.

Usage: preamble_decode.py DUMP_FILE [SEARCH_RANGE]

Checks that the clean preamble follows the Preamble section's formula, then takes part A at its
sent position, searches the integer offset by energy on the shifted carrier map, decodes the
differential bits and prints the decoded signatures, their distances and the fractional offset
from the part C and part B correlations.
"""
import sys

import numpy as np

N_A = 1024
N_PRE = 2048
N_CELLS = 384


def read_dump(path):
    dump = {"bins": [], "sig1": {}, "sig2": {}, "samples": []}
    with open(path) as handle:
        for line in handle:
            fields = line.split()
            if not fields:
                continue
            key = fields[0]
            if key in ("build", "lc", "start", "first", "s1", "s2"):
                dump[key] = int(fields[1])
            elif key == "bin":
                dump["bins"].append(int(fields[1]))
            elif key == "sig1":
                dump["sig1"][int(fields[1])] = int(fields[2], 16)
            elif key == "sig2":
                dump["sig2"][int(fields[1])] = int(fields[2], 16)
            elif key == "sample":
                dump["samples"].append(complex(int(fields[1]), int(fields[2])))
    # Sample positions are counted from ENABLE; the file starts at sample "first".
    first = dump.get("first", 0)
    dump["samples"] = np.array(dump["samples"])
    dump["start"] -= first
    dump["first"] = first
    return dump


def bits_of(value, count):
    return np.array([(value >> k) & 1 for k in range(count)], dtype=int)


def sent_bits(dump):
    s1 = bits_of(dump["sig1"][dump["s1"]], 64)
    s2 = bits_of(dump["sig2"][dump["s2"]], 256)
    return np.concatenate([s1, s2, s1])


def spec_preamble(dump):
    """p[n] from the Preamble section, unit power per sample is not applied."""
    bins = np.array(dump["bins"])
    cells = np.cumprod(1 - 2 * sent_bits(dump)).astype(complex)
    spectrum = np.zeros(N_A, dtype=complex)
    spectrum[(bins - 512) % N_A] = cells
    part_a = np.fft.ifft(spectrum) * N_A
    lc = dump["lc"]
    lb = N_A - lc
    n = np.arange(N_A)
    shifted = part_a * np.exp(2j * np.pi * n / N_A)
    return np.concatenate([shifted[:lc], part_a, shifted[lc:lc + lb]])


def decode(dump, search_range):
    start = dump["start"]
    lc = dump["lc"]
    samples = dump["samples"]
    bins = np.array(dump["bins"])
    part_a = samples[start + lc:start + lc + N_A]
    spectrum = np.fft.fft(part_a)
    energy = {}
    for offset in range(-search_range, search_range + 1):
        energy[offset] = float(np.sum(np.abs(spectrum[(bins + offset - 512) % N_A]) ** 2))
    best = max(energy, key=lambda o: (energy[o], -abs(o)))
    cells = spectrum[(bins + best - 512) % N_A]
    bits = np.zeros(N_CELLS, dtype=int)
    bits[0] = int(cells[0].real < 0)
    bits[1:] = (np.real(cells[1:] * np.conj(cells[:-1])) < 0).astype(int)
    d1 = [int(np.sum(bits[:64] != bits_of(dump["sig1"][i], 64)) +
              np.sum(bits[320:] != bits_of(dump["sig1"][i], 64))) for i in range(8)]
    d2 = [int(np.sum(bits[64:320] != bits_of(dump["sig2"][j], 256))) for j in range(16)]
    # Part C is part A's start shifted by one bin, part B its end; a carrier offset of f bins
    # turns each correlation by 2*pi*f*1024/1024 plus the known one-bin turn.
    n = np.arange(N_A)
    ramp = np.exp(2j * np.pi * n / N_A)
    part_c = samples[start:start + lc]
    part_b = samples[start + lc + N_A:start + N_PRE]
    corr = (np.sum(part_c * np.conj(part_a[:lc] * ramp[:lc])) +
            np.sum(part_b * np.conj(part_a[lc:] * ramp[lc:])))
    frac = -np.angle(corr) / (2 * np.pi)
    return energy, best, bits, d1, d2, frac


def main():
    if len(sys.argv) not in (2, 3):
        print(__doc__)
        return 2
    dump = read_dump(sys.argv[1])
    search_range = int(sys.argv[2]) if len(sys.argv) == 3 else 32
    start = dump["start"]
    shown = start + dump["first"]

    # Stimulus against the formula, after scaling, away from the clipping limits.
    reference = spec_preamble(dump)
    sent = dump["samples"][start:start + N_PRE]
    scale = np.vdot(reference, sent).real / np.vdot(reference, reference).real
    residual = sent - scale * reference
    ratio = np.sum(np.abs(scale * reference) ** 2) / np.sum(np.abs(residual) ** 2)
    print(f"preamble at samples {shown} to {shown + N_PRE - 1} after ENABLE, Lc {dump['lc']}, "
          f"signal to residual {10 * np.log10(ratio):.1f} dB")

    energy, best, bits, d1, d2, frac = decode(dump, search_range)
    ranked = sorted(energy, key=lambda o: -energy[o])[:3]
    print("offset energy, best three: " +
          ", ".join(f"{o:+d}: {energy[o] / energy[best]:.3f}" for o in ranked))
    s1 = int(np.argmin(d1))
    s2 = int(np.argmin(d2))
    print(f"decoded offset {best:+d}, S1 {s1} (d1 {d1[s1]}), S2 {s2} (d2 {d2[s2]}), "
          f"sent S1 {dump['s1']} S2 {dump['s2']}")
    print(f"fractional offset from parts C and B: {frac:+.4f} preamble carriers")
    sent_ok = (best == 0 and s1 == dump["s1"] and s2 == dump["s2"] and d1[s1] == 0 and d2[s2] == 0)
    print("spec decode matches the sent preamble" if sent_ok else "spec decode DIFFERS from the sent preamble")
    return 0 if sent_ok else 1


if __name__ == "__main__":
    sys.exit(main())
