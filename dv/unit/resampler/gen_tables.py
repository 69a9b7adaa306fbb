#!/usr/bin/env python3
"""Design the resampler's Farrow kernel and half-band filter and write the constant tables.

Writes rtl/ool_resampler_coefs.vh and rtl/ool_resampler_sine.v (run from the repository root).
"""
import argparse
import numpy as np
from scipy.signal import remez

ADC_RATE = 20.3685e6
IF_FREQ = 4.57e6
BAND = 0.4163          # occupied half-band as a fraction of the elementary rate
TAPS = 6
DEGREE = 4
COEF_W = 18
HB_TAPS = 39
SINE_ADDR_W = 10
SINE_W = 16


def piece_basis(nu):
    """Frequency response of each free polynomial coefficient of a symmetric 6-tap kernel."""
    nu = np.atleast_1d(nu)
    mu = np.linspace(0.0, 1.0, 201)
    weight = np.full(mu.size, 1.0 / (mu.size - 1))
    weight[[0, -1]] *= 0.5
    basis = np.zeros((nu.size, 3 * (DEGREE + 1)))
    for piece in range(3):
        t = mu + piece - 3
        for power in range(DEGREE + 1):
            f = (mu ** power)[None, :] * 2 * np.cos(2 * np.pi * nu[:, None] * t[None, :])
            basis[:, piece * (DEGREE + 1) + power] = f @ weight
    return basis


def rate_rows(el_rate, ppm):
    """Least-squares rows: passband error and every image that folds into the band."""
    ratio = 2 * el_rate * (1 + ppm) / ADC_RATE
    band = BAND * el_rate / ADC_RATE
    passband = np.linspace(-band, band, 81)
    mirror = (np.linspace(-2 * IF_FREQ / ADC_RATE - band, -2 * IF_FREQ / ADC_RATE + band, 81) + 0.5) % 1 - 0.5
    images = []
    for source in (passband, mirror):
        for shift in range(-5, 6):
            if shift == 0:
                continue
            nu = source + shift
            folded = (nu + ratio / 2) % ratio - ratio / 2
            images.append(nu[np.abs(folded) < band])
    scale = 1 / np.sqrt(passband.size)
    rows = np.vstack([piece_basis(passband) * scale, piece_basis(np.concatenate(images)) * scale])
    target = np.concatenate([np.full(passband.size, scale), np.zeros(rows.shape[0] - passband.size)])
    return rows, target


def design_kernel():
    groups = [rate_rows(rate, ppm) for rate in np.linspace(8e6, 10e6, 11) for ppm in (-200e-6, 0, 200e-6)]
    weights = np.ones(len(groups))
    for _ in range(40):
        rows = np.vstack([g[0] * w for g, w in zip(groups, weights)])
        target = np.concatenate([g[1] * w for g, w in zip(groups, weights)])
        coef, *_ = np.linalg.lstsq(rows, target, rcond=None)
        errors = np.array([np.sum((g[0] @ coef - g[1]) ** 2) for g in groups])
        weights *= np.sqrt(errors / errors.mean())
    print(f"kernel: worst in-band error {10 * np.log10(errors.max()):.1f} dB over 8 to 10 MS/s")
    return coef.reshape(3, DEGREE + 1)


def centred(pieces):
    """Rewrite each piece as a polynomial in mu' = mu - 1/2; pieces 3..5 mirror 2..0."""
    table = np.zeros((3, DEGREE + 1))
    for piece in range(3):
        poly = np.polynomial.Polynomial(pieces[piece])
        shifted = poly(np.polynomial.Polynomial([0.5, 1.0]))
        table[piece, :] = np.pad(shifted.coef, (0, DEGREE + 1 - shifted.coef.size))
    return table


def quantize(values, frac):
    return np.round(np.asarray(values) * 2 ** frac).astype(int)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--root", default=".")
    args = parser.parse_args()

    farrow = centred(design_kernel())
    farrow_frac = COEF_W - 1 - int(np.ceil(np.log2(np.abs(farrow).max() + 1e-9)))
    farrow_q = quantize(farrow, farrow_frac)

    halfband = remez(HB_TAPS, [0, 0.2082, 0.2918, 0.5], [1, 0], fs=1)
    centre = HB_TAPS // 2
    hb_side = halfband[centre + 1::2]
    hb_side = hb_side / (2 * hb_side.sum() + 0.5) * 0.5 / 0.5 if False else hb_side
    hb_frac = COEF_W - 1
    hb_q = quantize(hb_side, hb_frac)
    print(f"half-band: {HB_TAPS} taps, {hb_q.size} distinct products per rail")

    lines = ["// Resampler coefficient tables", ""]
    lines.append(f"localparam integer FARROW_FRAC = {farrow_frac};")
    for piece in range(3):
        for power in range(DEGREE + 1):
            value = farrow_q[piece, power]
            sign = "-" if value < 0 else ""
            lines.append(f"localparam signed [COEF_W-1:0] FARROW_{piece}_{power} = {sign}{COEF_W}'sd{abs(value)};")
    lines.append(f"localparam integer HB_FRAC = {hb_frac};")
    for index, value in enumerate(hb_q):
        sign = "-" if value < 0 else ""
        lines.append(f"localparam signed [COEF_W-1:0] HB_{index} = {sign}{COEF_W}'sd{abs(value)};")
    with open(f"{args.root}/rtl/ool_resampler_coefs.vh", "w") as out:
        out.write("\n".join(lines) + "\n")

    quarter = np.round(np.sin((np.arange(2 ** SINE_ADDR_W) + 0.5) * np.pi / 2 / 2 ** SINE_ADDR_W)
                       * (2 ** (SINE_W - 1) - 1)).astype(int)
    rom = ["// Quarter-wave sine table", "", "module ool_resampler_sine (", "    input  wire        clk,",
           f"    input  wire [{SINE_ADDR_W - 1}:0] addr,", f"    output reg  [{SINE_W - 2}:0] data", ");", "",
           "  always @(posedge clk) begin", "    case (addr)"]
    for address, value in enumerate(quarter):
        rom.append(f"      {SINE_ADDR_W}'d{address}: data <= {SINE_W - 1}'d{value};")
    rom += [f"      default: data <= {SINE_W - 1}'d0;", "    endcase", "  end", "", "endmodule"]
    with open(f"{args.root}/rtl/ool_resampler_sine.v", "w") as out:
        out.write("\n".join(rom) + "\n")
    print("tables written")


if __name__ == "__main__":
    main()
