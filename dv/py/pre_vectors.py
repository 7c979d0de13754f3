#!/usr/bin/env python3
"""Preamble test vectors for the dln_pre unit testbench.

The preamble follows the interface specification (Preamble): part A is the inverse DFT
of 384 cells of +-1 on a random carrier map, framed as C-A-B with Lc and Lb. Each
preamble gets a random fractional offset in [-0.5, 0.5) and an integer offset within
+-32 carriers of a 1K symbol, and sits between stretches of noise-like data of the same
power, or of silence with --silent-gaps. An optional echo passes the whole stream
through a two-tap channel, and white noise then sets the SNR over the full sampled band.

Writes OUT.samples (one sample per line, hex {Q[11:0], I[11:0]}) and OUT.events (one
preamble per line: start index, fractional offset in frequency-word units, integer
offset, echo delay).

With --cases DIR it writes the six cases of the unit test into DIR, with the
options in CASES; tb_pre runs it so at start-up into the build folder.

With --lc the preamble is split as Lc and 1024 - Lc instead of the PRE_LEN reset value,
and --silence puts that many samples of silence, without noise, before everything else.
With --guard the data are 1K symbols, each led by a cyclic prefix of that many samples, so
that the correlator's branches see the prefix as OFDM symbols show it.

With --bursts each gap also holds a short excursion of the metric: for 2 x BURST_LEN
samples both branches see correlated products, the first half in phase and the second
half in antiphase, so the metric climbs for BURST_LEN samples and falls back at once.
It is placed after the detector's hold-off from the preamble before it.

With --blank K the first K preambles are sent as silence of the same length, as a frame
sent with zeros in place of its preamble shows it, and are not listed as events. With
--quiet-before Q the last Q samples before every preamble sent are silence.
"""
import argparse
import os
import numpy as np

CASES = {
    "pre_flat_10db": "--count 12 --seed 1",
    "pre_echo_plateau": "--count 3 --snr 20 --echo-delay 24 --echo-gain 0.9 --seed 2",
    "pre_echo_far": "--count 3 --snr 20 --echo-delay 1100 --echo-gain 1.0 --seed 3",
    "pre_silence_quiet": "--count 4 --snr inf --silent-gaps --gap-min 12000 --gap-max 13000 --seed 4",
    "pre_silence_10db": "--count 6 --snr 10 --silent-gaps --gap-min 12000 --gap-max 13000 --seed 5",
    "pre_bursts": "--count 4 --snr 20 --gap-min 5000 --gap-max 5500 --bursts --seed 6",
}
# uneven splits of the preamble after 4,500 samples of data and frames apart, and data
# after silence
SPLITS = [64, 97, 155, 159, 208, 209, 277, 306, 433, 524, 652, 659, 913, 960]
for _lc in SPLITS:
    CASES[f"pre_split_{_lc}"] = (f"--count 3 --snr 30 --lc {_lc} --lead 4500 --gap-min 12000 "
                                 f"--gap-max 14000 --seed {_lc}")
for _lc in (97, 913):
    CASES[f"pre_frames_{_lc}"] = (f"--count 12 --snr 30 --lc {_lc} --lead 4608 --gap-min 5760 "
                                  f"--gap-max 5761 --guard 128 --seed {_lc + 2}")
for _lc in (64, 542, 960):
    CASES[f"pre_silence_data_{_lc}"] = (f"--count 0 --snr 30 --lc {_lc} --silence 12000 "
                                        f"--lead 20000 --seed {_lc + 1}")
# frames of 1K symbols at GI 1/128 with the first preambles sent as silence, then two
# preambles that follow a silence
for _lc in (542, 112, 97, 913, 64):
    CASES[f"pre_blank_{_lc}"] = (f"--count 14 --blank 12 --quiet-before 2048 --snr 30 --lc {_lc} "
                                 f"--lead 6192 --gap-min 4128 --gap-max 10320 --guard 8 "
                                 f"--seed {_lc + 7}")

N = 1024
ACTIVE = 384
LC = 542
RMS = 125.0  # the front end's output for an input of 400 rms
BURST_LEN = 24
BURST_GAIN = 3.0
BURST_AFTER = 4000  # gap samples before the burst, past the hold-off and the raised threshold


def add_burst(signal, start, rng, lb):
    """Overwrites the samples that the two correlator branches pair at start .. start+2w-1."""
    width = 2 * BURST_LEN
    sign = np.where(np.arange(width) < BURST_LEN, 1.0, -1.0)
    n = start + np.arange(width)
    for a_pos, c_pos in ((n - lb, n), (n - 2 * lb, n - N - lb)):
        chunk = BURST_GAIN * data(rng, width)
        signal[a_pos] = chunk
        signal[c_pos] = sign * chunk * np.exp(2j * np.pi * c_pos / N)


def preamble(rng, lc):
    bins = np.sort(rng.choice(np.arange(512 - 400, 512 + 401), ACTIVE, replace=False))
    cells = np.zeros(N, dtype=complex)
    cells[bins] = rng.choice([-1.0, 1.0], ACTIVE)
    m = np.arange(N)
    freq = (np.arange(N) - 512) / N
    part_a = np.exp(2j * np.pi * np.outer(m, freq)) @ cells
    part_a *= RMS / np.sqrt(np.mean(np.abs(part_a) ** 2))
    n_c = np.arange(lc)
    n_b = lc + np.arange(N - lc)
    return np.concatenate([
        part_a[:lc] * np.exp(2j * np.pi * n_c / N),
        part_a,
        part_a[lc:] * np.exp(2j * np.pi * n_b / N),
    ])


def data(rng, length):
    return RMS * (rng.standard_normal(length) + 1j * rng.standard_normal(length)) / np.sqrt(2)


def symbols(rng, length, guard):
    """Data as 1K symbols, each led by a copy of its last guard samples."""
    count = -(-length // (N + guard))
    blocks = [data(rng, N) for _ in range(count)]
    return np.concatenate([np.concatenate([b[N - guard:], b]) for b in blocks])[:length]


def write(path, text):
    # Both simulators may run the bench at once, so a reader sees the old file or the new one, never half of one.
    part = f"{path}.{os.getpid()}"
    with open(part, "w", encoding="ascii") as handle:
        handle.write(text)
    os.replace(part, path)


def main(argv=None):
    parser = argparse.ArgumentParser()
    parser.add_argument("--cases", help="folder for the unit test's cases")
    parser.add_argument("--out", help="output path without extension")
    parser.add_argument("--count", type=int, default=12)
    parser.add_argument("--snr", type=float, default=10.0, help="dB, inf for no noise")
    parser.add_argument("--silent-gaps", action="store_true",
                        help="zeros instead of data before and between the preambles")
    parser.add_argument("--echo-delay", type=int, default=0)
    parser.add_argument("--echo-gain", type=float, default=0.0)
    parser.add_argument("--gap-min", type=int, default=2200, help="samples after a preamble")
    parser.add_argument("--gap-max", type=int, default=3200)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--lc", type=int, default=LC, help="Lc, with Lb = 1024 - Lc")
    parser.add_argument("--lead", type=int, default=3000, help="samples before the first preamble")
    parser.add_argument("--silence", type=int, default=0,
                        help="samples of silence without noise before the lead")
    parser.add_argument("--guard", type=int, default=0,
                        help="data as 1K symbols with a cyclic prefix of this length")
    parser.add_argument("--blank", type=int, default=0,
                        help="the first preambles sent as silence, with no event")
    parser.add_argument("--quiet-before", type=int, default=0,
                        help="samples of silence before every preamble sent")
    parser.add_argument("--bursts", action="store_true",
                        help="a short metric excursion in every gap after a preamble")
    args = parser.parse_args(argv)
    if args.cases:
        for name, options in CASES.items():
            main(["--out", os.path.join(args.cases, name)] + options.split())
        return
    if not args.out:
        parser.error("--out or --cases is needed")

    rng = np.random.default_rng(args.seed)
    gap_gain = 0.0 if args.silent_gaps else 1.0

    def filler(length):
        return symbols(rng, length, args.guard) if args.guard else data(rng, length)

    pieces = [gap_gain * filler(args.lead)]
    position = args.silence + args.lead
    events = []
    bursts = []
    for number in range(args.count):
        frac = rng.uniform(-0.5, 0.5)
        integer = int(rng.integers(-32, 33))
        pre = preamble(rng, args.lc)
        n = position + np.arange(len(pre))
        if number < args.blank:
            pieces.append(np.zeros(len(pre), dtype=complex))
        else:
            if args.quiet_before:
                pieces[-1][-args.quiet_before:] = 0.0
            pieces.append(pre * np.exp(2j * np.pi * (integer + frac) * n / N))
            events.append((position, int(round(frac * 2**22)), integer, args.echo_delay))
        gap = int(rng.integers(args.gap_min, args.gap_max))
        bursts.append(position + len(pre) + BURST_AFTER)
        pieces.append(gap_gain * filler(gap))
        position += len(pre) + gap
    signal = np.concatenate(pieces)
    if args.bursts:
        burst_rng = np.random.default_rng(args.seed + 1000)
        for start in bursts:
            add_burst(signal, start - args.silence, burst_rng, N - args.lc)
    if args.echo_delay:
        phase = np.exp(2j * np.pi * rng.uniform())
        signal[args.echo_delay:] += args.echo_gain * phase * signal[:-args.echo_delay].copy()
    noise_power = RMS**2 / 10 ** (args.snr / 10)
    signal = signal + np.sqrt(noise_power / 2) * (
        rng.standard_normal(len(signal)) + 1j * rng.standard_normal(len(signal)))
    signal = np.concatenate([np.zeros(args.silence, dtype=complex), signal])
    i_part = np.clip(np.round(signal.real), -2048, 2047).astype(int) & 0xFFF
    q_part = np.clip(np.round(signal.imag), -2048, 2047).astype(int) & 0xFFF

    os.makedirs(os.path.dirname(os.path.abspath(args.out)), exist_ok=True)
    write(args.out + ".samples", "".join(f"{(q_val << 12) | i_val:06x}\n" for i_val, q_val in zip(i_part, q_part)))
    write(args.out + ".events", "".join(f"{start} {frac_word} {integer} {delay}\n"
                                        for start, frac_word, integer, delay in events))
    print(f"{len(signal)} samples, {len(events)} preambles")


if __name__ == "__main__":
    main()
