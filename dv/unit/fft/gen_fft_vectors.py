#!/usr/bin/env python3
"""Write the FFT unit test's transforms and numpy references.

Each test is a schedule of transforms on the forward and inverse ports. The
folder gets manifest.txt with one line per transform, then in_<tag>.txt
(input points, natural order) and ref_<tag>.txt (expected output in output
LSB, natural bin order) for each.
"""

import argparse
import sys
from pathlib import Path

import numpy as np

DATA_BITS = 18
FULL = (1 << (DATA_BITS - 1)) - 1
ACTIVE = {11: 1705, 13: 6817}
FORWARD, INVERSE = 0, 1

# SQNR floor in dB and bin bound (absolute LSB plus a fraction of |ref|)
SQNR_MIN = {"random": 50.0, "corners": 50.0, "ofdm": 50.0, "ofdm_half": 43.0, "tone": 50.0, "constant": 50.0,
            "impulse": 20.0}
BOUND_LSB = 4.0
BOUND_REL = 1.0 / 4096


def ofdm(rng, log2n, peak_level=1.0):
    """Random-phase carriers over the active band, peak scaled to peak_level of full range."""
    n = 1 << log2n
    carriers = np.zeros(n, complex)
    active = ACTIVE[log2n]
    bins = (np.arange(active) - active // 2) % n
    carriers[bins] = np.exp(2j * np.pi * rng.random(active))
    time = np.fft.ifft(carriers)
    peak = max(np.abs(time.real).max(), np.abs(time.imag).max())
    return time * (peak_level * FULL / peak)


def make_input(kind, log2n, rng):
    n = 1 << log2n
    if kind == "random":
        return rng.integers(-FULL - 1, FULL + 1, n) + 1j * rng.integers(-FULL - 1, FULL + 1, n)
    if kind == "ofdm":
        return ofdm(rng, log2n)
    if kind == "ofdm_half":
        # The symbol buffer scales by powers of two, so its peak can sit just over half range
        return ofdm(rng, log2n, 0.51)
    if kind == "corners":
        # Both parts at full scale, the largest magnitude an 18-bit input can have
        signs = rng.integers(0, 2, (2, n))
        return np.where(signs[0], FULL, -FULL - 1) + 1j * np.where(signs[1], FULL, -FULL - 1)
    if kind == "tone":
        k = int(rng.integers(1, n))
        return FULL * np.exp(2j * np.pi * k * np.arange(n) / n)
    if kind == "constant":
        return np.full(n, FULL - 1j * (FULL + 1))
    if kind == "impulse":
        x = np.zeros(n, complex)
        x[int(rng.integers(0, n))] = FULL + 1j * (FULL // 3)
        return x
    raise ValueError(kind)


def quantize(x):
    re = np.clip(np.round(x.real), -FULL - 1, FULL).astype(np.int64)
    im = np.clip(np.round(x.imag), -FULL - 1, FULL).astype(np.int64)
    return re, im


# Schedules: (port, kind, log2n, exp, gap, abort)
SCHEDULES = {
    "fft_mixed": [
        (FORWARD, "ofdm", 13, -3, 0, 0),
        (INVERSE, "ofdm", 11, 2, 0, 0),
        (FORWARD, "ofdm", 13, -3, 0, 0),
        (FORWARD, "ofdm", 11, -1, 0, 0),
        (FORWARD, "random", 11, 0, 0, 0),
        (INVERSE, "ofdm", 13, 0, 0, 0),
        (FORWARD, "tone", 13, -5, 0, 0),
        (INVERSE, "impulse", 11, 1, 0, 0),
        (FORWARD, "constant", 11, -2, 0, 0),
        (FORWARD, "impulse", 13, 0, 300, 0),
        (INVERSE, "constant", 13, 3, 0, 0),
        (FORWARD, "random", 13, 0, 0, 0),
        (INVERSE, "tone", 11, 0, 0, 0),
        (FORWARD, "tone", 11, 0, 0, 0),
        (FORWARD, "ofdm", 11, 0, 0, 0),
        (FORWARD, "ofdm_half", 13, 0, 0, 0),
        (FORWARD, "ofdm_half", 11, 0, 0, 0),
        (FORWARD, "corners", 13, 0, 0, 0),
        (INVERSE, "corners", 11, 0, 0, 0),
    ],
    "fft_reset": [
        (FORWARD, "ofdm", 13, 0, 0, 3000),
        (INVERSE, "ofdm", 11, 0, 20, 0),
        (FORWARD, "ofdm", 11, -2, 0, 0),
        (FORWARD, "ofdm", 13, 0, 0, 0),
        (INVERSE, "random", 13, 0, 0, 0),
    ],
    "fft_small": [
        (FORWARD, "ofdm", 11, 0, 0, 0),
        (INVERSE, "ofdm", 11, 0, 10, 0),
        (FORWARD, "random", 11, 0, 0, 0),
        (FORWARD, "tone", 11, 0, 0, 0),
        (INVERSE, "impulse", 11, 0, 0, 0),
        (FORWARD, "constant", 11, 0, 0, 0),
        (INVERSE, "constant", 11, 0, 0, 0),
        (FORWARD, "impulse", 11, 0, 200, 0),
    ],
}


def random_schedule(rng, count, log2n_choices):
    """Random kinds, sizes, ports and short gaps, so the two sources compete."""
    kinds = ["ofdm", "random", "corners", "tone", "constant", "impulse"]
    schedule = []
    for _ in range(count):
        port = int(rng.integers(0, 2))
        kind = kinds[int(rng.integers(0, len(kinds)))]
        log2n = log2n_choices[int(rng.integers(0, len(log2n_choices)))]
        gap = int(rng.choice([0, 0, 0, 1, 3, 50, 2500]))
        exp = int(rng.integers(-12, 8))
        schedule.append((port, kind, log2n, exp, gap, 0))
    return schedule


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--test", required=True, choices=sorted(SCHEDULES) + ["fft_random"])
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--out", type=Path, required=True)
    args = parser.parse_args()

    rng = np.random.default_rng(args.seed)
    args.out.mkdir(parents=True, exist_ok=True)
    if args.test == "fft_random":
        schedule = random_schedule(rng, 16, [11, 13])
    else:
        schedule = SCHEDULES[args.test]
    lines = []
    for tag, (port, kind, log2n, exp, gap, abort) in enumerate(schedule):
        n = 1 << log2n
        re, im = quantize(make_input(kind, log2n, rng))
        x = re + 1j * im
        # The engine scales by 2^-(log2n + 1) and the inverse has no 1/N
        ref = (np.fft.fft(x) if port == FORWARD else np.fft.ifft(x) * n) / (2 * n)
        np.savetxt(args.out / f"in_{tag}.txt", np.column_stack([re, im]), fmt="%d")
        np.savetxt(args.out / f"ref_{tag}.txt", np.column_stack([ref.real, ref.imag]),
                   fmt="%.6f")
        name = f"{kind}_{'2k' if log2n == 11 else '8k'}_{'inv' if port else 'fwd'}"
        lines.append(f"{tag} {port} {log2n} {exp} {gap} {abort} {SQNR_MIN[kind]:.1f} "
                     f"{BOUND_LSB:.1f} {BOUND_REL:.8f} {name}")
        print(f"vector {tag}: {name}, exp {exp}, gap {gap}"
              + (f", reset after {abort} points" if abort else ""))
    (args.out / "manifest.txt").write_text(f"{len(lines)}\n" + "\n".join(lines) + "\n")
    print(f"wrote {len(lines)} transforms to {args.out}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
