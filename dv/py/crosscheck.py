#!/usr/bin/env python3
"""Check the reference model's exported transforms and de-interleaver sequences with NumPy.

Usage: crosscheck.py EXPORT_DIR [EXPORT_DIR ...]
"""
import sys

import numpy as np

TOLERANCE = 1e-9


class ExportError(Exception):
    pass


def read_lines(path):
    try:
        with open(path) as handle:
            lines = [line.strip() for line in handle if line.strip()]
    except OSError as error:
        raise ExportError(f"{path}: {error.strerror}") from error
    if not lines:
        raise ExportError(f"{path}: empty")
    return lines


def read_complex(path):
    values = []
    for number, line in enumerate(read_lines(path), 1):
        fields = line.split()
        if len(fields) != 2:
            raise ExportError(f"{path}:{number}: expected 're im', got '{line}'")
        try:
            values.append(complex(float(fields[0]), float(fields[1])))
        except ValueError as error:
            raise ExportError(f"{path}:{number}: {error}") from error
    return np.array(values)


def read_indices(path):
    try:
        return np.array([int(line) for line in read_lines(path)], dtype=np.int64)
    except ValueError as error:
        raise ExportError(f"{path}: {error}") from error


def read_params(path):
    params = {}
    for number, line in enumerate(read_lines(path), 1):
        fields = line.split()
        if len(fields) < 2:
            raise ExportError(f"{path}:{number}: expected 'key value', got '{line}'")
        try:
            values = [int(field) for field in fields[1:]]
        except ValueError as error:
            raise ExportError(f"{path}:{number}: {error}") from error
        params[fields[0]] = values if fields[0].endswith("perm") else values[0]
    return params


def parity(value):
    return bin(value).count("1") & 1


def sequence(nr, taps, perm, cells):
    """H(q) from the generator in the specification's Frequency interleaving section."""
    if len(perm) != nr - 1 or sorted(perm) != list(range(nr - 1)):
        raise ExportError(f"permutation {perm} is not a permutation of 0..{nr - 2}")
    kept = []
    state = 0
    i = 0
    while len(kept) < cells:
        if i > 4 * (1 << nr):
            raise ExportError(f"generator gave only {len(kept)} of {cells} cells")
        if i < 2:
            state = 0
        elif i == 2:
            state = 1
        else:
            state = (state >> 1) | (parity(state & taps) << (nr - 2))
        permuted = 0
        for j in range(nr - 1):
            permuted |= ((state >> j) & 1) << perm[j]
        candidate = (i % 2) * (1 << (nr - 1)) + permuted
        if candidate < cells:
            kept.append(candidate)
        i += 1
    return np.array(kept, dtype=np.int64)


def compare_transform(name, observed, expected):
    if observed.shape != expected.shape:
        return f"{name}: {observed.size} values, expected {expected.size}"
    scale = max(np.max(np.abs(expected)), np.max(np.abs(observed)), 1e-300)
    error = np.max(np.abs(observed - expected))
    if error > TOLERANCE * scale:
        worst = int(np.argmax(np.abs(observed - expected)))
        return (f"{name}: largest error {error:.3e} at bin {worst} "
                f"(tolerance {TOLERANCE * scale:.3e})")
    return None


def window_offset(n, guard, backoff):
    """W = A + B limited to G, from the specification's FFT window section."""
    advance = min(guard // 4, 32)
    return min(advance + backoff, guard)


def turned(bins, n, first, carriers, offset):
    """The active bins turned back by +2 pi (b - N/2) W / N, the others as they are."""
    result = bins.copy()
    b = np.arange(first, first + carriers)
    result[b] = bins[b] * np.exp(2j * np.pi * (b - n / 2) * offset / n)
    return result


def compare_indices(name, observed, expected):
    if observed.shape != expected.shape:
        return f"{name}: {observed.size} indices, expected {expected.size}"
    wrong = np.nonzero(observed != expected)[0]
    if wrong.size:
        q = int(wrong[0])
        return (f"{name}: {wrong.size} indices differ, first at q={q}: "
                f"{observed[q]}, expected {expected[q]}")
    return None


def check_directory(directory):
    """Returns a list of (vector name, failure text or None)."""
    results = []

    def run(name, check):
        try:
            results.append((name, check()))
        except ExportError as error:
            results.append((name, str(error)))

    def transform(prefix, inverse):
        def check():
            data_in = read_complex(f"{directory}/{prefix}_in.txt")
            data_out = read_complex(f"{directory}/{prefix}_out.txt")
            if inverse:
                expected = data_in.size * np.fft.ifft(np.fft.ifftshift(data_in))
            else:
                expected = np.fft.fftshift(np.fft.fft(data_in))
            return compare_transform(prefix, data_out, expected)
        return check

    try:
        params = read_params(f"{directory}/params.txt")
    except ExportError as error:
        return [("params", str(error))]

    def size_check():
        size = read_complex(f"{directory}/ifft_in.txt").size
        if "n" in params and size != params["n"]:
            return f"ifft_in.txt has {size} values, params n is {params['n']}"
        if "fft_log2" in params and size != 1 << params["fft_log2"]:
            return f"ifft_in.txt has {size} values, params fft_log2 is {params['fft_log2']}"
        return None

    run("size", size_check)
    run("ifft", transform("ifft", True))
    run("fft", transform("fft", False))
    run("pre_ifft", transform("pre_ifft", True))

    def turn_check():
        try:
            n, guard, backoff = params["n"], params["g"], params["backoff"]
            first, carriers = params["k0"], params["c"]
        except KeyError as error:
            raise ExportError(f"params.txt: missing {error}") from error
        bins = read_complex(f"{directory}/fft_out.txt")
        if bins.size != n or first < 0 or first + carriers > n:
            return f"carriers {first} to {first + carriers - 1} do not fit the {bins.size} bins of fft_out.txt"
        expected = turned(bins, n, first, carriers, window_offset(n, guard, backoff))
        return compare_transform("turn", read_complex(f"{directory}/turn_out.txt"), expected)

    run("turn", turn_check)

    def pre_size_check():
        size = read_complex(f"{directory}/pre_ifft_in.txt").size
        return None if size == 1024 else f"pre_ifft_in.txt has {size} values, expected 1024"

    run("pre_size", pre_size_check)

    for kind in ("data", "p2"):
        def deinterleaver(kind=kind):
            try:
                nr = params["nr"]
                cells = params[f"cd_{kind}"]
                independent = params["independent"]
                even_taps, odd_taps = params["even_taps"], params["odd_taps"]
                even_perm = params["even_perm"]
            except KeyError as error:
                raise ExportError(f"params.txt: missing {error}") from error
            even_file = read_indices(f"{directory}/deint_even_{kind}.txt")
            odd_file = read_indices(f"{directory}/deint_odd_{kind}.txt")
            failures = []
            even = sequence(nr, even_taps, even_perm, cells)
            if not np.array_equal(np.sort(even), np.arange(cells)):
                failures.append(f"even {kind}: NumPy sequence is not a permutation of 0..{cells - 1}")
            text = compare_indices(f"even {kind}", even_file, even)
            if text:
                failures.append(text)
            if independent:
                if "odd_perm" not in params:
                    raise ExportError("params.txt: missing 'odd_perm'")
                odd = sequence(nr, odd_taps, params["odd_perm"], cells)
            else:
                odd = np.empty(cells, dtype=np.int64)
                odd[even] = np.arange(cells)
            text = compare_indices(f"odd {kind}", odd_file, odd)
            if text:
                failures.append(text)
            return "; ".join(failures) if failures else None
        run(f"deint_{kind}", deinterleaver)
    return results


def main(argv):
    if len(argv) < 2:
        print(__doc__.strip(), file=sys.stderr)
        print("0 passed, 1 failed")
        return 2
    passed = failed = 0
    for directory in argv[1:]:
        for name, failure in check_directory(directory):
            if failure is None:
                passed += 1
                print(f"PASS {directory} {name}")
            else:
                failed += 1
                print(f"FAIL {directory} {name}: {failure}")
    print(f"{passed} passed, {failed} failed")
    return 0 if passed and not failed else 1


if __name__ == "__main__":
    sys.exit(main(sys.argv))
