#!/usr/bin/env python3
"""Combiner vectors and expected cells from an integer model of the sum formats."""

import argparse
from pathlib import Path

import numpy as np

TERM_W = 36
TERM_FRAC = 16
BLOCK_BIAS = 8
META_W = 128
META_VALID_LSB = 19
META_IMPULSE_LSB = 124
CARRIERS = 64


def saturate(value, width):
    top = (1 << (width - 1)) - 1
    return max(-top - 1, min(top, value))


def term(product, mantissa, exponent):
    return saturate((product * mantissa << TERM_FRAC) >> exponent, TERM_W)


def expand_block(mantissa, exponent):
    return saturate(mantissa << (exponent + BLOCK_BIAS), TERM_W)


def to_block(num_i, num_q, den):
    lead = den.bit_length() - 1 if den > 0 else 0
    exponent = min(15, max(0, lead - 19))
    shift = exponent + BLOCK_BIAS
    den_mantissa = min(4095, den >> shift)
    return saturate(num_i >> shift, 16), saturate(num_q >> shift, 16), (exponent << 12) | den_mantissa


def weight_of(sigma2, rng):
    """w = 1/sigma^2 as a 16-bit mantissa and an exponent."""
    w = 1.0 / sigma2
    exponent = int(np.floor(15 - np.log2(w)))
    exponent = max(0, min(31, exponent))
    mantissa = int(min(65535, round(w * 2.0**exponent)))
    return mantissa, exponent


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--branches", type=int, default=4)
    parser.add_argument("--slave", action="store_true")
    parser.add_argument("-o", "--out", default=".")
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)
    branches = args.branches
    out = Path(args.out)

    # Symbols: realistic, partial mask, all invalid, extreme values, realistic with impulses,
    # then the cascade alone on every carrier and the cascade beside every branch
    kinds = ["normal", "mask", "none", "extreme", "normal", "extreme", "normal",
             "cascade_only", "cascade_all"]
    first_symbol = 65533
    meta = [0] * 16
    beats = []
    cells = []
    for number, kind in enumerate(kinds):
        symbol = (first_symbol + number) & 0xFFFF
        valid_mask = (1 << branches) - 1
        if kind == "mask":
            valid_mask = int(rng.integers(1, 1 << branches))
        if kind in ("none", "cascade_only"):
            valid_mask = 0
        impulse_mask = int(rng.integers(0, 1 << branches))
        meta[symbol % 16] = (symbol | valid_mask << META_VALID_LSB | impulse_mask << META_IMPULSE_LSB)
        sigma2 = rng.uniform(200, 6000, branches)
        weights = [weight_of(s, rng) for s in sigma2]
        carriers = np.sort(rng.choice(1705, CARRIERS, replace=False))
        for position, carrier in enumerate(carriers):
            x = (rng.choice([-3, -1, 1, 3]) + 1j * rng.choice([-3, -1, 1, 3])) / np.sqrt(10)
            num_i = num_q = den = 0
            contrib = False
            impulse = False
            ideal_num = 0j
            ideal_den = 0.0
            if kind in ("cascade_only", "cascade_all"):
                casc_ok = not args.slave
            else:
                casc_ok = (not args.slave) and kind != "none" and rng.random() < 0.4
            casc_words = (0, 0, 0)
            if casc_ok:
                casc_i = int(rng.normal(0, 800))
                casc_q = int(rng.normal(0, 800))
                casc_den = int(rng.integers(0, 1 << 16))
                if kind == "cascade_only" and position % 8 == 0:
                    casc_den = 0  # an accepted entry that contributes nothing
                casc_words = to_block(casc_i, casc_q, casc_den)
            casc_data = ((casc_words[0] & 0xFFFF) << 32 | (casc_words[1] & 0xFFFF) << 16
                         | casc_words[2])
            for branch in range(branches):
                if kind == "extreme":
                    h_i, h_q, y_i, y_q = (int(v) for v in rng.integers(-32768, 32768, 4))
                    mantissa = int(rng.integers(0, 65536))
                    exponent = int(rng.integers(0, 32))
                else:
                    h = (rng.normal(0, 300) + 1j * rng.normal(0, 300))
                    noise = (rng.normal(0, 1) + 1j * rng.normal(0, 1)) * np.sqrt(sigma2[branch] / 2)
                    y = h * x + noise
                    h_i, h_q = int(round(h.real)), int(round(h.imag))
                    y_i, y_q = int(round(y.real)), int(round(y.imag))
                    mantissa, exponent = weights[branch]
                use = int(rng.random() > 0.05)
                erase = int(rng.random() < 0.03)
                gap = int(rng.integers(1, 4)) if rng.random() < 0.1 else 0
                admitted = use and (valid_mask >> branch & 1) and not erase
                if admitted:
                    p_i = h_i * y_i + h_q * y_q
                    p_q = h_i * y_q - h_q * y_i
                    d = h_i * h_i + h_q * h_q
                    t_i, t_q, t_d = (term(p, mantissa, exponent) for p in (p_i, p_q, d))
                    contrib = True
                    impulse |= bool(impulse_mask >> branch & 1)
                    w = mantissa * 2.0**-exponent
                    ideal_num += w * (p_i + 1j * p_q)
                    ideal_den += w * d
                else:
                    t_i = t_q = t_d = 0
                if branch == 0 and casc_ok:
                    exponent_c = casc_words[2] >> 12
                    t_i = saturate(t_i + expand_block(casc_words[0], exponent_c), TERM_W)
                    t_q = saturate(t_q + expand_block(casc_words[1], exponent_c), TERM_W)
                    t_d = saturate(t_d + expand_block(casc_words[2] & 0xFFF, exponent_c), TERM_W)
                    contrib |= (casc_words[2] & 0xFFF) != 0
                if branch == 0:
                    num_i, num_q, den = t_i, t_q, t_d
                else:
                    num_i = saturate(num_i + t_i, TERM_W)
                    num_q = saturate(num_q + t_q, TERM_W)
                    den = saturate(den + t_d, TERM_W)
                last = position == CARRIERS - 1 and branch == branches - 1
                beats.append((gap, symbol, int(carrier), branch, h_i & 0xFFFF, h_q & 0xFFFF,
                              exponent << 16 | mantissa, use, int(branch == branches - 1), int(last),
                              y_i & 0xFFFF, y_q & 0xFFFF, erase, int(branch == 0 and casc_ok),
                              casc_data if branch == 0 else int(rng.integers(0, 1 << 48))))
            if contrib:
                csi = max(1, min(65535, den >> 12))
            else:
                csi = 0
            if den > 0:
                cell_i = saturate(int(np.floor(num_i * 4096 / den + 0.5)), 16)
                cell_q = saturate(int(np.floor(num_q * 4096 / den + 0.5)), 16)
            else:
                cell_i = cell_q = 0
            flags = int(impulse) | int(not contrib) << 1 | int(casc_ok) << 2
            block = to_block(num_i, num_q, den)
            measured = int(kind == "normal" and not casc_ok and ideal_den > 0)
            ideal = ideal_num / ideal_den if ideal_den > 0 else 0j
            cells.append((symbol, int(carrier), int(position == 0), int(position == CARRIERS - 1),
                          flags, csi, cell_i, cell_q, block[0] & 0xFFFF, block[1] & 0xFFFF,
                          block[2], measured, ideal.real, ideal.imag))

    out.mkdir(parents=True, exist_ok=True)
    with open(out / "meta.txt", "w") as handle:
        for entry in meta:
            handle.write(f"{entry:032x}\n")
    with open(out / "beats.txt", "w") as handle:
        for beat in beats:
            handle.write(" ".join(str(v) for v in beat) + "\n")
    with open(out / "cells.txt", "w") as handle:
        for cell in cells:
            handle.write(" ".join(str(v) for v in cell[:-2]) + f" {cell[-2]:.9f} {cell[-1]:.9f}\n")
    print(f"gen_combiner: {len(beats)} beats, {len(cells)} cells, slave={args.slave}")


if __name__ == "__main__":
    main()
