#!/usr/bin/env python3
"""Generate the resampler's constant tables.

Designs the Farrow kernel and the half-band filter and writes
rtl/ool_resampler_coefs.vh and the two banks of the sine table,
rtl/ool_resampler_sine_low.v and rtl/ool_resampler_sine_high.v. Run it from the
repository root.

The kernel is a least-squares design, reweighted towards the worst rate, over
8 to 10 MS/s and +/-200 ppm. For every output frequency in the occupied band it
weights the passband error and every input frequency that the resampler folds
onto it, from the wanted band and from the mirror that the real ADC input
leaves at -2 IF after the mixer.
"""

import argparse
import sys
from pathlib import Path

import numpy as np
from scipy.signal import remez

ADC_RATE = 20.3685e6
IF_FREQ = 4.57e6
BAND = 0.4163
TAPS = 8
DEGREE = 3
PIECES = TAPS // 2
COEF_W = 18
HB_TAPS = 39
SINE_ADDR_W = 10
SINE_W = 16
FOLDS = 10
LIMIT_DB = -45.0

MU = np.linspace(0.0, 1.0, 201)
MU_WEIGHT = np.full(MU.size, 1.0 / (MU.size - 1))
MU_WEIGHT[[0, -1]] *= 0.5


def piece_basis(nu):
    """Frequency response of each polynomial coefficient of the symmetric kernel."""
    nu = np.atleast_1d(nu)
    basis = np.zeros((nu.size, PIECES * (DEGREE + 1)))
    for piece in range(PIECES):
        t = MU + piece - PIECES
        for power in range(DEGREE + 1):
            f = (MU ** power)[None, :] * 2 * np.cos(2 * np.pi * nu[:, None] * t[None, :])
            basis[:, piece * (DEGREE + 1) + power] = f @ MU_WEIGHT
    return basis


def folds(el_rate, ppm, points=81):
    """Input frequencies that land on each output frequency, with their wanted gain."""
    out_rate = 2 * el_rate * (1 + ppm)
    band = BAND * el_rate
    freqs = np.linspace(-band, band, points)
    result = []
    for fold in range(-FOLDS, FOLDS + 1):
        source = freqs - fold * out_rate
        wanted = np.abs((source + ADC_RATE / 2) % ADC_RATE - ADC_RATE / 2) < band
        mirror = np.abs((source + 2 * IF_FREQ + ADC_RATE / 2) % ADC_RATE - ADC_RATE / 2) < band
        if fold == 0:
            result.append((source, np.ones(points)))
            present = mirror
        else:
            present = wanted | mirror
        if present.any():
            result.append((source[present], np.zeros(present.sum())))
    return result, 1 / np.sqrt(points)


def rate_rows(el_rate, ppm):
    rows = []
    targets = []
    paths, scale = folds(el_rate, ppm)
    for source, target in paths:
        rows.append(piece_basis(source / ADC_RATE))
        targets.append(target)
    return np.vstack(rows) * scale, np.concatenate(targets) * scale


def design_kernel():
    groups = [rate_rows(rate, ppm) for rate in np.linspace(8e6, 10e6, 11)
              for ppm in (-200e-6, 200e-6)]
    weights = np.ones(len(groups))
    for _ in range(30):
        rows = np.vstack([g[0] * w for g, w in zip(groups, weights)])
        target = np.concatenate([g[1] * w for g, w in zip(groups, weights)])
        coef, *_ = np.linalg.lstsq(rows, target, rcond=None)
        errors = np.array([np.sum((g[0] @ coef - g[1]) ** 2) for g in groups])
        weights *= np.sqrt(errors / errors.mean())
    return coef.reshape(PIECES, DEGREE + 1)


def centred(pieces):
    """Rewrite each piece as a polynomial in mu - 1/2."""
    table = np.zeros((PIECES, DEGREE + 1))
    for piece in range(PIECES):
        shifted = np.polynomial.Polynomial(pieces[piece])(np.polynomial.Polynomial([0.5, 1.0]))
        table[piece, :] = np.pad(shifted.coef, (0, DEGREE + 1 - shifted.coef.size))
    return table


def uncentred(table):
    pieces = np.zeros_like(table)
    for piece in range(PIECES):
        shifted = np.polynomial.Polynomial(table[piece])(np.polynomial.Polynomial([-0.5, 1.0]))
        pieces[piece, :] = np.pad(shifted.coef, (0, DEGREE + 1 - shifted.coef.size))
    return pieces


def chain_error(pieces, halfband, el_rate, ppm):
    """In-band error of the whole chain against a flat wanted band and an equal mirror."""
    out_rate = 2 * el_rate * (1 + ppm)
    band = BAND * el_rate
    freqs = np.linspace(-band, band, 401)
    taps = np.arange(halfband.size) - halfband.size // 2
    total = np.zeros(freqs.size)
    for alias in (0, 1):
        at_output = freqs + alias * out_rate / 2
        hb_gain = np.cos(2 * np.pi * np.outer(at_output / out_rate, taps)) @ halfband
        for fold in range(-FOLDS, FOLDS + 1):
            source = at_output - fold * out_rate
            gain = hb_gain * (piece_basis(source / ADC_RATE) @ pieces.reshape(-1))
            if alias == 0 and fold == 0:
                total += np.abs(gain - 1) ** 2
                present = np.abs((source + 2 * IF_FREQ + ADC_RATE / 2) % ADC_RATE
                                 - ADC_RATE / 2) < band
            else:
                wanted = np.abs((source + ADC_RATE / 2) % ADC_RATE - ADC_RATE / 2) < band
                mirror = np.abs((source + 2 * IF_FREQ + ADC_RATE / 2) % ADC_RATE
                                - ADC_RATE / 2) < band
                present = wanted | mirror
            total += np.abs(gain) ** 2 * present
    return 10 * np.log10(total.mean())


def quantize(values, frac):
    return np.round(np.asarray(values) * 2 ** frac).astype(int)


def constant(name, value):
    sign = "-" if value < 0 else ""
    return f"localparam signed [COEF_W-1:0] {name} = {sign}{COEF_W}'sd{abs(value)};"


def write_coefficients(path, farrow_frac, farrow_q, hb_frac, hb_q):
    lines = [
        "// Resampler coefficients, generated by scripts/gen_resampler_tables.py",
        "",
        f"localparam integer FARROW_PIECES = {PIECES};",
        f"localparam integer FARROW_TERMS = {DEGREE + 1};",
        f"localparam integer FARROW_FRAC = {farrow_frac};",
    ]
    for piece in range(PIECES):
        for power in range(DEGREE + 1):
            lines.append(constant(f"FARROW_{piece}_{power}", farrow_q[piece, power]))
    lines.append(f"localparam integer HB_PAIRS = {hb_q.size};")
    lines.append(f"localparam integer HB_FRAC = {hb_frac};")
    for index, value in enumerate(hb_q):
        lines.append(constant(f"HB_{index}", value))
    path.write_text("\n".join(lines) + "\n")


def write_sine(folder):
    """Write the quarter-wave sine table as two banks, split on the top address bit."""
    quarter = np.round(np.sin((np.arange(2 ** SINE_ADDR_W) + 0.5) * np.pi / 2 / 2 ** SINE_ADDR_W)
                       * (2 ** (SINE_W - 1) - 1)).astype(int)
    half = 2 ** (SINE_ADDR_W - 1)
    for bank, name in enumerate(("low", "high")):
        lines = [
            f"// Quarter-wave sine table, {name} half, generated by scripts/gen_resampler_tables.py",
            "",
            f"module ool_resampler_sine_{name} (",
            "    input  wire        clk,",
            f"    input  wire [{SINE_ADDR_W - 2:2d}:0] addr,",
            f"    output reg  [{SINE_W - 2}:0] data",
            ");",
            "",
            "  always @(posedge clk) begin",
            "    case (addr)",
        ]
        for address in range(half):
            value = quarter[bank * half + address]
            lines.append(f"      {SINE_ADDR_W - 1}'d{address}: data <= {SINE_W - 1}'d{value};")
        lines += [f"      default: data <= {SINE_W - 1}'d0;", "    endcase", "  end", "", "endmodule"]
        (folder / f"ool_resampler_sine_{name}.v").write_text("\n".join(lines) + "\n")


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--root", type=Path, default=Path("."))
    args = parser.parse_args()

    print(f"designing a {TAPS}-tap kernel of degree {DEGREE}")
    table = centred(design_kernel())
    farrow_frac = COEF_W - 1 - int(np.ceil(np.log2(np.abs(table).max() + 1e-9)))
    farrow_q = quantize(table, farrow_frac)

    print(f"designing a {HB_TAPS}-tap half-band filter")
    halfband = remez(HB_TAPS, [0, 0.2082, 0.2918, 0.5], [1, 0], fs=1)
    hb_frac = COEF_W - 1
    hb_q = quantize(halfband[HB_TAPS // 2 + 1::2], hb_frac)

    # Check the quantized chain
    pieces = uncentred(farrow_q / 2 ** farrow_frac)
    hb_used = np.zeros(HB_TAPS)
    hb_used[HB_TAPS // 2] = 0.5
    hb_used[HB_TAPS // 2 + 1::2] = hb_q / 2 ** hb_frac
    hb_used[HB_TAPS // 2 - 1::-2] = hb_q / 2 ** hb_frac
    worst = -999.0
    for rate in np.linspace(8e6, 10e6, 9):
        errors = [chain_error(pieces, hb_used, rate, ppm) for ppm in (-200e-6, 0.0, 200e-6)]
        worst = max(worst, max(errors))
        print(f"  {rate / 1e6:6.3f} MS/s: in-band error {max(errors):.1f} dB")
    print(f"worst in-band error {worst:.1f} dB (limit {LIMIT_DB:.1f} dB)")

    write_coefficients(args.root / "rtl" / "ool_resampler_coefs.vh", farrow_frac, farrow_q,
                       hb_frac, hb_q)
    write_sine(args.root / "rtl")
    print("tables written")
    return 0 if worst < LIMIT_DB else 1


if __name__ == "__main__":
    sys.exit(main())
