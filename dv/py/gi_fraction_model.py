#!/usr/bin/env python3
"""NumPy model of the guard correlator's fractional offset at 32K with a guard of
256 samples, for the figures of DR-47 and the specification.

The symbols carry continual pilots in the same carriers every symbol and
scattered pilots in the Dx 6 Dy 4 pattern, as the testbench sends them, or no
pilots at all. The channel is flat or the long-echo profile with the tap
phases drawn for each run, and no clock offset. The correlator takes its
samples through the 32K filter and sums r[n] * conj(r[n-N]) over the window.
Three rules give each peak's vector: the largest magnitude, the best match
(largest |S| - E/2) with its whole window, and the best match with the newest
half of its window when its normalised correlation is above 0.85.
Run from the repository root: python3 dv/py/gi_fraction_model.py
"""
import argparse

import numpy as np

N = 32768
G = 256
ACTIVE = 27290
FIRST = (N - ACTIVE) // 2
CP_COUNT = 1141
LEVEL = 110.0  # RMS after the front end's gain
DELAYS = [0, 2, 17, 36, 75, 137]
POWERS = [1.0, 0.3162, 0.1995, 0.1296, 0.1, 0.1]
FILTER = np.array([1, 2, 3, 4, 3, 2, 1]) / 16.0
TIGHT = 0.85
SEARCH = (60, 200)  # window starts searched around the guard start
RULES = ("largest magnitude", "best match", "best match, newest half")


def received(rng, symbols, channel, snr_db, pilots):
    cp = np.sort(rng.choice(ACTIVE, CP_COUNT, replace=False))
    cp_values = rng.choice([-1, 1], CP_COUNT) * 4 / 3
    pieces = []
    for index in range(symbols):
        cells = np.zeros(N, dtype=complex)
        cells[FIRST:FIRST + ACTIVE] = (rng.choice([-3, -1, 1, 3], ACTIVE) +
                                       1j * rng.choice([-3, -1, 1, 3], ACTIVE)) / np.sqrt(10)
        if pilots:
            cells[FIRST + np.arange((index % 4) * 6, ACTIVE, 24)] = 4 / 3
            cells[FIRST + cp] = cp_values
        useful = np.fft.ifft(np.fft.ifftshift(cells)) * np.sqrt(N)
        pieces.append(np.concatenate([useful[N - G:], useful]))
    sent = np.concatenate(pieces)
    signal = np.zeros(len(sent), dtype=complex)
    for delay, amplitude in channel:
        signal[delay:] += amplitude * sent[:len(sent) - delay]
    signal *= LEVEL / np.sqrt(np.mean(np.abs(signal) ** 2))
    noise = LEVEL / 10 ** (snr_db / 20.0) / np.sqrt(2)
    signal += noise * (rng.standard_normal(len(signal)) + 1j * rng.standard_normal(len(signal)))
    return np.convolve(signal, FILTER)[:len(signal)]


def estimates(samples, symbols):
    """Fraction in carriers from each rule, summed over every symbol but the first and the last."""
    product = samples[N:] * np.conj(samples[:-N])
    corr = np.concatenate([[0], np.cumsum(product)])
    power = np.abs(samples) ** 2
    energy = np.concatenate([[0], np.cumsum(power)])
    sums = [0j, 0j, 0j]
    for index in range(1, symbols - 1):
        start = index * (N + G) + 3  # filter delay
        begin = np.arange(start - SEARCH[0], start + SEARCH[1])
        window = corr[begin + G] - corr[begin]
        both = (energy[begin + G] - energy[begin]) + (energy[begin + N + G] - energy[begin + N])
        largest = np.argmax(np.abs(window))
        match = np.argmax(np.abs(window) - both / 2)
        sums[0] += window[largest]
        sums[1] += window[match]
        end = begin[match] + G
        newest = corr[end] - corr[end - G // 2]
        tight = np.abs(window[match]) > TIGHT * both[match] / 2
        sums[2] += 2 * newest if tight else window[match]
    return [np.angle(total) / (2 * np.pi) for total in sums]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--draws", type=int, default=16)
    parser.add_argument("--symbols", type=int, default=10)
    args = parser.parse_args()

    print("bias over 40 symbols at 30 dB, long echo, one draw of the tap phases per row (carrier)")
    print("  draw   largest magnitude with pilots   without pilots")
    for draw in range(5):
        rng = np.random.default_rng(draw)
        turns = np.concatenate([[0.0], rng.uniform(0, 1, len(DELAYS) - 1)])
        channel = [(d, np.sqrt(p) * np.exp(2j * np.pi * t)) for d, p, t in zip(DELAYS, POWERS, turns)]
        with_pilots = estimates(received(np.random.default_rng(100 + draw), 42, channel, 30.0, True), 42)[0]
        without = estimates(received(np.random.default_rng(100 + draw), 42, channel, 30.0, False), 42)[0]
        print(f"  {draw:4d}   {with_pilots:+.5f}                        {without:+.5f}")

    print(f"\nRMS error over {args.draws} runs of {args.symbols} peaks (carrier)")
    print("  channel      SNR   " + "   ".join(RULES))
    for name in ("flat", "long echo"):
        for snr_db in (30.0, 20.0, 10.0):
            errors = []
            for draw in range(args.draws):
                rng = np.random.default_rng(1000 + draw)
                channel = [(0, 1.0)]
                if name == "long echo":
                    turns = np.concatenate([[0.0], rng.uniform(0, 1, len(DELAYS) - 1)])
                    channel = [(d, np.sqrt(p) * np.exp(2j * np.pi * t)) for d, p, t in zip(DELAYS, POWERS, turns)]
                errors.append(estimates(received(rng, args.symbols + 2, channel, snr_db, True), args.symbols + 2))
            rms = np.sqrt(np.mean(np.square(errors), axis=0))
            print(f"  {name:10s} {snr_db:4.0f}   " + "   ".join(f"{value:.5f}" for value in rms))


if __name__ == "__main__":
    main()
