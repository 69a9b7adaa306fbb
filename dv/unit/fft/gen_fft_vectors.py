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
GROW_STAGES = 3

# Level sweep: the AGC target (360 ADC LSB RMS per part) down to 12 dB below it
AGC_RMS = 360.0
SWEEP_DB = range(0, 13)
SHIFT_MAX = 17
SWEEP_SQNR_MIN = 50.0

# SQNR floor in dB and bin bound (absolute LSB plus a fraction of |ref|)
SQNR_MIN = {"random": 50.0, "corners": 50.0, "ofdm": 50.0, "ofdm_half": 43.0, "tone": 50.0, "constant": 50.0,
            "impulse": 20.0}
# Bound in LSB at the scale 2^-(log2n + 1), the inverse transform's output LSB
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


def buffer_scale(x):
    """Power-of-two scaling of the symbol buffer: s12 samples, peak moved into the top octave of s18."""
    re = np.clip(np.round(x.real), -2048, 2047).astype(np.int64)
    im = np.clip(np.round(x.imag), -2048, 2047).astype(np.int64)
    redundant = np.bitwise_or.reduce(np.concatenate([re ^ (re >> 63), im ^ (im >> 63)]))
    top = int(redundant).bit_length() - 1
    shift = SHIFT_MAX if top < 0 else SHIFT_MAX - 1 - top
    return (re << shift) + 1j * (im << shift), -shift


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


def output_shift(port, log2n):
    """Right shift of the engine: log2n + 1, less the three growing stages of a forward transform."""
    return log2n + 1 - (GROW_STAGES if port == FORWARD else 0)


def reference(x, port, shift):
    """Double-precision transform at the engine's output scale, saturated to the output width."""
    n = len(x)
    exact = (np.fft.fft(x) if port == FORWARD else np.fft.ifft(x) * n) / 2.0 ** shift
    return np.clip(exact.real, -FULL - 1, FULL) + 1j * np.clip(exact.imag, -FULL - 1, FULL)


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


def sweep_input(window, level_db):
    """OFDM window at the AGC target less level_db, as the symbol buffer sends it."""
    rms = np.sqrt(np.mean(window.real ** 2 + window.imag ** 2) / 2)
    x = window * AGC_RMS * 10 ** (-level_db / 20) / rms
    return buffer_scale(x)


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


def write_sweep(rng, out):
    """Forward windows in 1 dB steps over the AGC range, both sizes, against the FFT's share."""
    lines = []
    tag = 0
    for log2n in (13, 11):
        window = ofdm(rng, log2n)
        for level_db in SWEEP_DB:
            x, exp = sweep_input(window, level_db)
            shift = output_shift(FORWARD, log2n)
            ref = reference(x, FORWARD, shift)
            np.savetxt(out / f"in_{tag}.txt", np.column_stack([x.real, x.imag]), fmt="%d")
            np.savetxt(out / f"ref_{tag}.txt", np.column_stack([ref.real, ref.imag]), fmt="%.6f")
            peak = max(np.abs(x.real).max(), np.abs(x.imag).max()) / FULL
            name = f"sweep_{'2k' if log2n == 11 else '8k'}_fwd_minus{level_db}dB"
            bound = BOUND_LSB * 2.0 ** (log2n + 1 - shift)
            lines.append(f"{tag} {FORWARD} {log2n} {exp} {shift} 0 0 {SWEEP_SQNR_MIN:.1f} "
                         f"{bound:.1f} {BOUND_REL:.8f} {name}")
            print(f"vector {tag}: {name}, exp {exp}, peak {peak:.3f} of full range")
            tag += 1
    (out / "manifest.txt").write_text(f"{len(lines)}\n" + "\n".join(lines) + "\n")
    print(f"wrote {len(lines)} transforms to {out}")
    return 0


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--test", required=True, choices=sorted(SCHEDULES) + ["fft_random", "fft_sweep"])
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--out", type=Path, required=True)
    args = parser.parse_args()

    rng = np.random.default_rng(args.seed)
    args.out.mkdir(parents=True, exist_ok=True)
    if args.test == "fft_sweep":
        return write_sweep(rng, args.out)
    if args.test == "fft_random":
        schedule = random_schedule(rng, 16, [11, 13])
    else:
        schedule = SCHEDULES[args.test]
    lines = []
    for tag, (port, kind, log2n, exp, gap, abort) in enumerate(schedule):
        n = 1 << log2n
        re, im = quantize(make_input(kind, log2n, rng))
        x = re + 1j * im
        shift = output_shift(port, log2n)
        ref = reference(x, port, shift)
        np.savetxt(args.out / f"in_{tag}.txt", np.column_stack([re, im]), fmt="%d")
        np.savetxt(args.out / f"ref_{tag}.txt", np.column_stack([ref.real, ref.imag]),
                   fmt="%.6f")
        name = f"{kind}_{'2k' if log2n == 11 else '8k'}_{'inv' if port else 'fwd'}"
        bound = BOUND_LSB * 2.0 ** (log2n + 1 - shift)
        lines.append(f"{tag} {port} {log2n} {exp} {shift} {gap} {abort} {SQNR_MIN[kind]:.1f} "
                     f"{bound:.1f} {BOUND_REL:.8f} {name}")
        print(f"vector {tag}: {name}, exp {exp}, gap {gap}"
              + (f", reset after {abort} points" if abort else ""))
    (args.out / "manifest.txt").write_text(f"{len(lines)}\n" + "\n".join(lines) + "\n")
    print(f"wrote {len(lines)} transforms to {args.out}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
