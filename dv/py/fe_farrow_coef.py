#!/usr/bin/env python3
"""Farrow branch filters of dln_fe, least squares over the passband and the delay.

Writes rtl/fe/dln_fe_farrow_coef.vh. The interpolation point is k0 + 0.5 + nu,
nu in [-0.5, 0.5), from the 16 samples x[k0-7] .. x[k0+8]. Branch p holds
h_p[m] for the sample pair (x[k0-m], x[k0+1+m]); even branches use the pair sum,
odd branches the difference x[k0+1+m] - x[k0-m]. The output is
sum_p nu^p * sum_m h_p[m] * pair_p[m].

The front end scales every input sample by GAIN_NUM / 2^GAIN_SHIFT (shifts and adds in
the RTL) and derotates it before it enters the delay line, so the branches see samples
of any rotation of a 12-bit input scaled by the gain (magnitude up to 2048 * sqrt(2) *
gain). The script bounds the interpolator's gain by the largest sum of tap magnitudes
over the delay and refuses a gain that lets such samples reach 2047.5 at the output. It
also checks that the delay line, the branch outputs and the first Horner term fit their
widths in dln_fe.
"""
import argparse
import numpy as np

PAIRS = 8
BRANCHES = 4
PASSBAND = 0.425  # cycles per sample
COEF_FRAC = 15
EDGE_WEIGHT = 10.0  # extra weight near nu = +-1/2 evens out the error across the delay
GAIN_NUM = 5  # front-end gain 5/16, 8x + 2x at 5 fractional bits in dln_fe
GAIN_SHIFT = 4
SAMPLE_W = 16  # derotated samples in the delay line
SAMPLE_FRAC = 5
BRANCH_W = 18  # branch outputs and Horner terms
BRANCH_FRAC = 4
INPUT_PEAK = 2048.0 * np.sqrt(2.0)
OUTPUT_LIMIT = 2047.5  # largest value that rounds into 12 bits
ROUNDING_MARGIN = 1.0  # branch, Horner, rotator and output rounding, in output units


def design():
    w = np.linspace(0.0, 2 * np.pi * PASSBAND, 400)
    nu = np.linspace(-0.5, 0.5, 101)
    ww, nn = np.meshgrid(w, nu, indexing="ij")
    ww = ww.ravel()
    nn = nn.ravel()
    weight = np.sqrt(1.0 + EDGE_WEIGHT * (2.0 * nn) ** 8)
    m = np.arange(PAIRS) + 0.5
    coef = np.zeros((BRANCHES, PAIRS))
    for parity, target in ((0, np.cos(ww * nn)), (1, np.sin(ww * nn))):
        cols = []
        for p in range(parity, BRANCHES, 2):
            for k in range(PAIRS):
                base = np.cos(ww * m[k]) if parity == 0 else np.sin(ww * m[k])
                cols.append(2.0 * base * nn**p)
        a = np.stack(cols, axis=1)
        sol, *_ = np.linalg.lstsq(a * weight[:, None], target * weight, rcond=None)
        for i, p in enumerate(range(parity, BRANCHES, 2)):
            coef[p] = sol[i * PAIRS:(i + 1) * PAIRS]
    return coef


def response_error(coef):
    w = np.linspace(0.0, 2 * np.pi * PASSBAND, 300)
    nu = np.linspace(-0.5, 0.5, 51)
    m = np.arange(PAIRS) + 0.5
    worst = 0.0
    mean = 0.0
    for v in nu:
        even = sum(v**p * (2 * np.cos(np.outer(w, m)) @ coef[p]) for p in (0, 2))
        odd = sum(v**p * (2 * np.sin(np.outer(w, m)) @ coef[p]) for p in (1, 3))
        err = np.abs(even + 1j * odd - np.exp(1j * w * v)) ** 2
        worst = max(worst, err.max())
        mean += err.mean() / len(nu)
    return 10 * np.log10(worst), 10 * np.log10(mean)


def peak_tap_sum(coef):
    """Largest sum of tap magnitudes of the interpolator over the delay nu."""
    worst = 0.0
    worst_nu = 0.0
    for v in np.linspace(-0.5, 0.5, 4001):
        even = coef[0] + v**2 * coef[2]
        odd = v * coef[1] + v**3 * coef[3]
        total = np.abs(even + odd).sum() + np.abs(even - odd).sum()
        if total > worst:
            worst = total
            worst_nu = v
    return worst, worst_nu


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", default="rtl/fe/dln_fe_farrow_coef.vh")
    args = parser.parse_args()
    coef = design()
    quant = np.round(coef * 2**COEF_FRAC).astype(int)
    # delay-line samples: the gained input in any rotation, plus the rotator's rounding
    sample_peak = GAIN_NUM / 2**GAIN_SHIFT * INPUT_PEAK + 1.0 / 2**SAMPLE_FRAC
    if sample_peak * 2**SAMPLE_FRAC >= 2 ** (SAMPLE_W - 1) - 1:
        raise SystemExit(f"delay-line samples can reach {sample_peak:.1f}, over {SAMPLE_W} bits")
    # dln_fe_farrow does not saturate its branch outputs, so the largest possible pair
    # must fit in every branch, and the first Horner term c3 * nu + c2 in the multiplier
    branch_sum = np.abs(quant).sum(axis=1) / 2**COEF_FRAC * 2 * sample_peak
    worst_branch = branch_sum.max() * 2**BRANCH_FRAC
    if worst_branch >= 2 ** (BRANCH_W - 1):
        raise SystemExit(f"branch output can reach {worst_branch:.0f}, over {BRANCH_W} bits")
    first_term = (0.5 * branch_sum[3] + branch_sum[2]) * 2**BRANCH_FRAC
    if first_term >= 2 ** (BRANCH_W - 1):
        raise SystemExit(f"first Horner term can reach {first_term:.0f}, over {BRANCH_W} bits")
    worst, mean = response_error(quant / 2**COEF_FRAC)
    tap_sum, tap_nu = peak_tap_sum(quant / 2**COEF_FRAC)
    gain = GAIN_NUM / 2**GAIN_SHIFT
    peak_out = gain * tap_sum * INPUT_PEAK
    if peak_out + ROUNDING_MARGIN > OUTPUT_LIMIT:
        raise SystemExit(f"gain {gain} lets the output reach {peak_out:.1f}")
    lines = [
        "// Farrow branch coefficients of dln_fe, generated by dv/py/fe_farrow_coef.py",
        f"// scale 2^{COEF_FRAC}; passband error {mean:.1f} dB mean, {worst:.1f} dB worst",
        f"// largest tap magnitude sum {tap_sum:.4f}, at nu {tap_nu:+.3f}",
        f"// gain {GAIN_NUM}/2^{GAIN_SHIFT}, so no 12-bit input in any rotation passes {peak_out:.1f}",
        "",
        f"localparam integer FE_COEF_FRAC = {COEF_FRAC};",
    ]
    for p in range(BRANCHES):
        for k in range(PAIRS):
            lines.append(f"localparam signed [17:0] FE_H{p}_{k} = {quant[p, k]};")
    with open(args.out, "w", encoding="ascii") as handle:
        handle.write("\n".join(lines) + "\n")
    print(f"mean {mean:.1f} dB, worst {worst:.1f} dB, max |h| {np.abs(coef).max():.3f}, "
          f"tap sum {tap_sum:.4f}, output peak {peak_out:.1f}")


if __name__ == "__main__":
    main()
