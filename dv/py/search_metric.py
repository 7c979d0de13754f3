#!/usr/bin/env python3
"""Counts wrong integer-search results on the twelve-tap channel, with the whole-band metric and the turned one."""
import argparse

import numpy as np

TAP_DELAY = np.array([0, 1, 3, 4, 5, 7, 8, 12, 17, 24, 29, 49])
TAP_POWER = np.array([0.2478, 0.1287, 0.3088, 0.4252, 0.49, 0.0365, 0.1197, 0.1948, 0.4187, 0.317, 0.2055,
                      0.1846])


def carriers(log2n):
    nominal = 853 if log2n == 10 else 1705 if log2n == 11 else (853 << (log2n - 10)) - 3
    return nominal - (nominal - 2) % 12


def advance_rounded(advance):
    # four significant bits, rounded to nearest, as the search holds it
    if advance < 16:
        return advance
    scale = advance.bit_length() - 4
    return int(round(advance / 2 ** scale)) << scale


def draw(rng, log2n, entries, advance, snr_db, search_range):
    n = 1 << log2n
    c = carriers(log2n)
    k0 = (n - c) // 2

    # CP list off the scattered grid, one entry on each grid residue
    used = np.zeros(c, bool)
    while used.sum() < entries:
        k = rng.integers(1, c - 1)
        used[k] = k % 3 != 0
    for residue in range(4):
        k = rng.integers(1, (c - 2) // 12) * 12 + 3 * residue
        used[k] = True
    cp = np.nonzero(used)[0]

    # 16-QAM data, pilots boosted by 1.2 to 2
    w = rng.integers(0, 2, c)
    cells = (rng.choice([-3, -1, 1, 3], c) + 1j * rng.choice([-3, -1, 1, 3], c)) / np.sqrt(10)
    grid = np.arange(c) % 12 == 3 * rng.integers(0, 4)
    cells[grid] = rng.uniform(1.2, 2.0) * (1 - 2 * w[grid])
    cells[cp] = rng.uniform(1.2, 2.0) * (1 - 2 * w[cp])

    # timing 0 to 6 samples after the first path, window advance before it
    taps = np.sqrt(TAP_POWER / TAP_POWER.sum()) * np.exp(2j * np.pi * rng.random(TAP_DELAY.size))
    delay = TAP_DELAY + advance - rng.uniform(0, 6)
    response = np.exp(-2j * np.pi * np.outer(np.arange(c), delay) / n) @ taps

    offset = rng.integers(-search_range, search_range + 1)
    spectrum = np.zeros(n, complex)
    spectrum[k0 + offset:k0 + offset + c] = response * cells
    spectrum += np.sqrt(0.5 / 10 ** (snr_db / 10)) * (rng.standard_normal(n) + 1j * rng.standard_normal(n))

    # every candidate's products of list neighbours, with their reference signs
    candidates = np.arange(-search_range, search_range + 1)
    z = (1 - 2 * w[cp]) * spectrum[k0 + cp[None, :] + candidates[:, None]]
    products = z[:, 1:] * np.conj(z[:, :-1])
    gap = np.diff(cp)
    turned = products * np.exp(2j * np.pi * gap * advance_rounded(advance) / n) * (gap <= n // 32)
    old = candidates[np.argmax(np.abs(products.sum(1)))] != offset
    new = candidates[np.argmax(np.abs(turned.sum(1)))] != offset
    return old, new


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--log2", type=int, default=10)
    parser.add_argument("--entries", type=int, default=0, help="CP entries off the grid, C/24 when 0")
    parser.add_argument("--advance", type=int, default=36, help="window advance plus backoff, samples")
    parser.add_argument("--snr", type=float, default=20.0)
    parser.add_argument("--draws", type=int, default=1000)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)
    entries = args.entries or carriers(args.log2) // 24
    wrong = np.array([draw(rng, args.log2, entries, args.advance, args.snr, 32) for _ in range(args.draws)])
    print(f"{1 << (args.log2 - 10)}K, {entries + 4} CP entries, advance {args.advance}, {args.snr:g} dB: "
          f"wrong in {wrong[:, 0].sum()} of {args.draws} draws with the whole-band sum, "
          f"{wrong[:, 1].sum()} with the turned sum of neighbours within N/32")


if __name__ == "__main__":
    main()
