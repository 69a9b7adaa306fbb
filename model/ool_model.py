"""Reference receiver model."""

import argparse
import json
import os
import sys
import time

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import ool_hexio  # noqa: E402
import ool_tables as tb  # noqa: E402

SCRIPTS = os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "scripts")

RESAMPLE_TAPS = 64
RESAMPLE_PHASES = 1024
RESAMPLE_BETA = 7.5
ADC_RMS = 360.0
GUARD_DENS = (32, 16, 8, 4)
ACQ_SYMBOLS = 6
BLANK_SPAN = 26
CLOCK_FILL = 5
CHIP_BRANCHES = 4

# Register defaults of the interface specification
BACKOFF = 16
PATH_FRACTION = 32 / 256
QUALITY_THR = 96 / 256
ENERGY_FLOOR = 65535
RECOVER_PASSES = 2
LOSS_SYMBOLS = 4
CARRIER_KP, CARRIER_KI = 4, 8
CARRIER_GEARS = np.array([2, 4, 6, CARRIER_KI])
CARRIER_GEAR_UPDATES = 16
DRIFT_LIMIT = 2.5
CLOCK_SETTLED_KP, CLOCK_SETTLED_KI = 3, 7
CLOCK_PULL_KP, CLOCK_PULL_KI = 6, 2
RATE_LIMIT = 202e-6
DOPPLER_UP, DOPPLER_DOWN = 64, 48
IMPULSE_MULT = 6
IMPULSE_LEARN = 3
BLANK_LIMIT = 256

# Clock detector constants of the control note, in 2^-16 turn and 1/256 sample
TURN = 65536
HALF_GAIN = 570
QUARTER_GAIN = 1922
CARRIER_SCALE = {2048: 472405, 8192: 343671}

# Capture constants
POWER_WINDOW = 256
BURST_QUIET = 32
BURST_TOLERANCE = 8

# Channel estimator constants
LOCK_TRACKED = 12
MEASURE_SKIP = 2
DEBUG = bool(os.environ.get("OOL_MODEL_DEBUG"))
PASS_DELAY = 7
NOISE_EDGE = 8
DEFAULT_WEIGHT = 2.0 ** 15 * 2.0 ** -23
FIR_ONE = 16384
FIR_CENTRE_COLUMN = 8
LAGRANGE = np.array([[0, 128, 0, 0], [-7, 105, 35, -5], [-8, 72, 72, -8], [-5, 35, 105, -7]]) / 128.0


# ---------------------------------------------------------------- input

def load_run(directory):
    """Read a generator folder, preferring gen.npz."""
    path = os.path.join(directory, "gen.npz")
    run = {}
    if os.path.exists(path):
        data = np.load(path)
        run["adc"] = data["adc"]
        run["cells"] = data["cells"]
        run["cell_offsets"] = data["cell_offsets"]
        run["symbol_modes"] = data["symbol_modes"]
        run["symbol_index"] = data["symbol_index"]
        run["start_adc"] = data["start_adc"]
        run["alive"] = data["alive"]
        run["channel"] = data["channel"]
        run["meta"] = json.loads(str(data["meta"]))
        run["tps_bits"] = data["tps_bits"]
        return run
    meta = {}
    with open(os.path.join(directory, "meta.txt")) as handle:
        for line in handle:
            key, _, value = line.strip().partition(" ")
            if key != "event":
                meta[key] = value
    for key in ("guard_den", "branches", "n_symbols", "n_adc", "qam", "first_symbol", "seed"):
        meta[key] = int(meta[key])
    for key in ("fs_adc", "fs_el", "if_hz", "cfo_hz", "sfo_ppm"):
        meta[key] = float(meta[key])
    meta["snr_db"] = [float(v) for v in meta["snr_db"].split()]
    truth = np.loadtxt(os.path.join(directory, "truth.txt"), dtype=str, ndmin=2)
    run["meta"] = meta
    run["adc"] = ool_hexio.read_adc_hex(os.path.join(directory, "adc.hex"))
    slave = os.path.join(directory, "adc_slave.hex")
    if os.path.exists(slave):
        run["adc"] = np.concatenate([run["adc"], ool_hexio.read_adc_hex(slave)], axis=1)
    run["start_adc"] = truth[:, 1].astype(float)
    run["symbol_index"] = truth[:, 0].astype(int)
    run["alive"] = np.array([[(int(m, 16) >> b) & 1 for b in range(8)] for m in truth[:, 2]], bool)
    run["tps_bits"] = truth[:, 3].astype(int)
    cells = ool_hexio.read_cells_hex(os.path.join(directory, "cells.hex"))
    sizes = split_cells(cells, meta, len(truth))
    run["cells"] = cells
    run["cell_offsets"] = np.cumsum([0] + sizes)
    run["symbol_modes"] = np.array([2048 if s == tb.MODES["2k"][1] else 8192 for s in sizes])
    return run


def split_cells(cells, meta, count):
    """Symbol sizes of cells.hex, allowing one switch from 8K to 2K."""
    k8, k2 = tb.MODES["8k"][1], tb.MODES["2k"][1]
    if meta["mode"] == "2k":
        return [k2] * count
    eights = (len(cells) - count * k2) // (k8 - k2)
    return [k8] * eights + [k2] * (count - eights)


def tx_cells(run, symbol):
    first, last = run["cell_offsets"][symbol], run["cell_offsets"][symbol + 1]
    return run["cells"][first:last]


# ---------------------------------------------------------------- quantization

def round_half_up(values):
    return np.floor(values + 0.5)


def quantize(values, frac_bits, total_bits):
    """Round half up to frac_bits fractional bits and saturate to total_bits signed."""
    scale = float(1 << frac_bits)
    top = (1 << (total_bits - 1)) - 1
    if np.iscomplexobj(values):
        return (np.clip(round_half_up(values.real * scale), -top - 1, top)
                + 1j * np.clip(round_half_up(values.imag * scale), -top - 1, top)) / scale
    return np.clip(round_half_up(values * scale), -top - 1, top) / scale


def fft_input_shift(window, bits=18):
    """Largest left shift per window that keeps every part within the signed range of bits."""
    parts = np.concatenate([window.real, window.imag], axis=-1)
    top = (1 << (bits - 1)) - 1
    high = np.max(parts, axis=-1)
    low = np.min(parts, axis=-1)
    with np.errstate(divide="ignore"):
        up = np.floor(np.log2(top / np.maximum(high, 0.5)))
        down = np.floor(np.log2((top + 1) / np.maximum(-low, 0.5)))
    return np.minimum(np.minimum(up, down), 32).astype(np.int64)


def adc_gain(samples):
    """One gain per branch that brings the live samples to the AGC target, impulses left out."""
    samples = samples.astype(np.float64)
    gains = np.empty(samples.shape[1])
    for branch in range(samples.shape[1]):
        live = samples[:, branch][samples[:, branch] != 0]
        if len(live) == 0:
            gains[branch] = 1.0
            continue
        typical = np.median(np.abs(live)) / 0.6745
        calm = live[np.abs(live) < IMPULSE_MULT * typical]
        gains[branch] = ADC_RMS / max(np.sqrt(np.mean(calm ** 2)), 1e-12)
    return gains


def blank_flags(samples):
    """Impulse flags of one branch's 12-bit samples, as the capture note describes them."""
    count = len(samples)
    power = samples.astype(np.float64) ** 2
    clipped = (samples >= 2047) | (samples <= -2048)

    # Detect against the mean power of the previous window, leaving flagged samples out of it
    detected = clipped.copy()
    blocks = count // POWER_WINDOW
    for _ in range(2):
        kept = np.where(detected, 0.0, power)[:blocks * POWER_WINDOW].reshape(blocks, POWER_WINDOW)
        used = (~detected)[:blocks * POWER_WINDOW].reshape(blocks, POWER_WINDOW).sum(axis=1)
        mean = kept.sum(axis=1) / np.maximum(used, 1)

        # Keep the last mean over a window that is mostly flagged
        fill = np.where(used >= POWER_WINDOW // 2, np.arange(blocks), 0)
        mean = mean[np.maximum.accumulate(fill)]
        threshold = np.full(count, np.inf)
        threshold[POWER_WINDOW:(blocks + 1) * POWER_WINDOW] = np.repeat(IMPULSE_MULT ** 2 * mean,
                                                                         POWER_WINDOW)[:count - POWER_WINDOW]
        detected = clipped | (power > threshold)

    # Find burst starts and learn a train from agreeing intervals
    flags = detected.copy()
    hits = np.nonzero(detected)[0]
    if len(hits) == 0:
        return flags
    gaps = np.diff(hits)
    starts = hits[np.concatenate([[True], gaps > BURST_QUIET])]
    ends = hits[np.concatenate([gaps > BURST_QUIET, [True]])]
    agree = 0
    period = None
    index = 1
    while index < len(starts):
        interval = starts[index] - starts[index - 1]
        agree = agree + 1 if period is not None and abs(interval - period) <= BURST_TOLERANCE else 1
        period = interval
        if agree < IMPULSE_LEARN:
            index += 1
            continue

        # Blank each predicted window until three in a row stay empty
        start, length, missed = starts[index], ends[index] - starts[index] + 1, 0
        while missed < 3:
            lo = start + period - BURST_TOLERANCE
            hi = start + period + length + BURST_TOLERANCE
            if lo >= count:
                return flags
            flags[max(lo, 0):min(hi, count)] = True
            inside = np.nonzero((starts >= lo) & (starts < hi))[0]
            if len(inside):
                missed = 0
                start = starts[inside[0]]
                index = inside[0]
            else:
                missed += 1
                start += period
        agree = 0
        period = None
        index += 1
    return flags
    return flags


class FloatHooks:
    """Formats of the floating-point receiver: every step exact."""

    name = "float"
    integer_loops = False

    def nco(self, phase):
        return np.exp(-1j * phase)

    def nco_frequency(self, freq, fs):
        return freq

    def elementary(self, values):
        return values

    def fft(self, window, n_fft):
        return np.fft.fft(window, axis=-1)

    def ifft(self, spectrum, n_fft):
        return np.fft.ifft(spectrum) * n_fft

    def window_energy(self, window):
        return np.sum(np.abs(window) ** 2, axis=-1) / 16

    def pilot_terms(self, products):
        return products

    def cell(self, values):
        return values

    def node(self, cells, ref):
        return cells * 0.75 * ref

    def rotate(self, values, angle):
        return values * np.exp(1j * angle)

    def column(self, values):
        return values

    def filtered(self, values):
        return values

    def residual(self, values):
        return values

    def sigma2(self, value):
        return value

    def weight(self, sigma2):
        return 1.0 / sigma2

    def terms(self, products, weight):
        return products * weight

    def slave_sums(self, num, den):
        return num, den

    def output(self, num, den):
        with np.errstate(divide="ignore", invalid="ignore"):
            cell = np.where(den > 0, num / np.where(den > 0, den, 1), 0)
        return cell, den


class FixedHooks(FloatHooks):
    """Formats of the fixed-point specification, applied at every unit boundary."""

    name = "fixed"
    integer_loops = True

    def nco(self, phase):
        # 16-bit sine and cosine
        return quantize(np.exp(-1j * phase), 15, 16)

    def nco_frequency(self, freq, fs):
        # 32-bit phase word
        return np.round(freq / fs * 2.0 ** 32) * fs / 2.0 ** 32

    def elementary(self, values):
        return quantize(values, 0, 12)

    def fft(self, window, n_fft):
        # Shift each window left as far as 18 bits allow, then run the fixed stages
        shift = fft_input_shift(window)
        bins, scale = fixed_fft(window * 2.0 ** shift[..., None], n_fft)
        return bins * 2.0 ** (scale - shift[..., None])

    def ifft(self, spectrum, n_fft):
        # Send the column estimates times 4 with exponent -2
        bins, scale = fixed_fft(spectrum * 4, n_fft, inverse=True)
        return bins * 2.0 ** (scale - 2)

    def window_energy(self, window):
        # Sum of I^2 + Q^2 shifted right by 4, saturating at 32 bits
        total = np.sum(window.real ** 2 + window.imag ** 2, axis=-1)
        return np.minimum(np.floor(total / 16), 2.0 ** 32 - 1)

    def pilot_terms(self, products):
        # Drop the 8 bits below the router's sum terms
        if np.iscomplexobj(products):
            return (np.floor(products.real / 256) + 1j * np.floor(products.imag / 256)) * 256
        return np.floor(products / 256) * 256

    def cell(self, values):
        return quantize(values, 0, 16)

    def node(self, cells, ref):
        # P = (1 - 2 w) floor((3 Y + 2) / 4) per component
        return (np.floor((3 * cells.real + 2) / 4) + 1j * np.floor((3 * cells.imag + 2) / 4)) * ref

    def rotate(self, values, angle):
        return cordic_rotate(values, angle)

    def column(self, values):
        return quantize(values, 0, 16)

    def filtered(self, values):
        return quantize(values, 0, 16)

    def residual(self, values):
        return quantize(values, 2, 20)

    def sigma2(self, value):
        return np.minimum(np.floor(value * 16), 2.0 ** 32 - 1) / 16

    def weight(self, sigma2):
        # w = M 2^-E with M in [2^15, 2^16) and E at most 31, by restoring division
        sigma2 = np.maximum(sigma2, 1.0 / 16)
        exponent = np.clip(np.floor(15 + np.log2(sigma2)), 0, 31)
        mantissa = np.floor(2.0 ** exponent / sigma2)
        high = mantissa >= 65536
        exponent = np.where(high, exponent - 1, exponent)
        mantissa = np.floor(2.0 ** exponent / sigma2)
        return np.minimum(mantissa, 65535) * 2.0 ** (-exponent)

    def terms(self, products, weight):
        # floor(P M 2^16 / 2^E), 36-bit saturating, in units of 2^-16
        limit = 2.0 ** 35
        scaled = products * weight * 65536
        if np.iscomplexobj(scaled):
            scaled = np.floor(scaled.real) + 1j * np.floor(scaled.imag)
        else:
            scaled = np.floor(scaled)
        return clip_complex(scaled, limit) / 65536

    def slave_sums(self, num, den):
        # Block format of the cascade: 12-bit den, 16-bit num, one exponent per carrier
        den_int = np.floor(den * 65536)
        top = np.floor(np.log2(np.maximum(den_int, 1)))
        exponent = np.clip(top - 19, 0, 15)
        shift = 2.0 ** (exponent + 8)
        den_m = np.minimum(np.floor(den_int / shift), 4095)
        num_int = num * 65536
        num_m = clip_complex(np.floor(num_int.real / shift) + 1j * np.floor(num_int.imag / shift), 32768)
        return num_m * shift / 65536, den_m * shift / 65536

    def output(self, num, den):
        num = clip_complex(np.round(num * 65536), 2.0 ** 35)
        den = np.clip(np.round(den * 65536), 0, 2.0 ** 35 - 1)
        cell = reciprocal_cell(num, den)
        csi = np.clip(np.floor(den / 4096), 0, 65535) / 16
        csi = np.where((den > 0) & (csi == 0), 1.0 / 16, csi)
        return cell, csi


def reciprocal_cell(num, den):
    """num / den of the 36-bit sums through the seed table and one Newton step, in Q3.12.

    The backend note does not give the fraction bits of the normalized den and
    of the shifted num, so both keep 16 and the shifted num is clamped to 21
    bits as s5.16. r0 and r1 are rounded to nearest.
    """
    present = den > 0
    lead = np.floor(np.log2(np.where(present, den, 1)))
    d = np.floor(np.where(present, den, 1) / 2 ** lead * 65536) / 65536
    index = np.floor((d - 1) * 128)
    seed = np.round(65536 / (1 + (index + 0.5) / 128)) / 65536
    inverse = np.round(seed * (2 - d * seed) * 65536) / 65536
    shifted = num / 2 ** lead
    shifted = clip_complex(np.floor(shifted.real * 65536) + 1j * np.floor(shifted.imag * 65536), 2.0 ** 20) / 65536
    cell = quantize(shifted * inverse, 12, 16)
    return np.where(present, cell, 0)


BUDGET_STAGES = {
    "mixer and elementary sample": ("nco", "nco_frequency", "elementary"),
    "FFT": ("fft",),
    "cell": ("cell",),
    "channel estimate": ("node", "rotate", "column", "filtered", "residual", "sigma2"),
    "weights and combiner": ("weight", "terms", "slave_sums"),
    "output cell": ("output",),
}


class StageHooks(FloatHooks):
    """Floating-point receiver with the fixed-point formats of some stages only."""

    def __init__(self, methods):
        self.name = "float with fixed " + ", ".join(methods)
        fixed = FixedHooks()
        for method in methods:
            setattr(self, method, getattr(fixed, method))


def budget(directory, log=print):
    """Error of each stage's fixed-point formats against the float receiver, relative to the cells."""
    run = load_run(directory)
    reference = Receiver(run, FloatHooks(), genie=True, log=quiet).run_symbols()
    signal = np.mean([np.mean(np.abs(o["cells"]) ** 2) for o in reference])
    shares = {}
    for stage, methods in list(BUDGET_STAGES.items()) + [("all", sum(BUDGET_STAGES.values(), ()))]:
        outputs = Receiver(run, StageHooks(methods), genie=True, log=quiet).run_symbols()
        error = np.mean([np.mean(np.abs(a["cells"] - b["cells"]) ** 2) for a, b in zip(outputs, reference)])
        shares[stage] = float(10 * np.log10(max(error, 1e-30) / signal))
        log(f"model: budget {stage}: {shares[stage]:.1f} dB")
    return shares


def quiet(*args):
    pass


CORDIC_STEPS = 14
CORDIC_GUARD = 2
CORDIC_GAIN = 19898 / 2 ** 15
CORDIC_ANGLES = np.arctan(2.0 ** -np.arange(CORDIC_STEPS))


def cordic_rotate(values, angle):
    """Rotate 16-bit values by angle: 14 CORDIC steps with two guard bits, gain corrected, rounded."""
    values, angle = np.broadcast_arrays(values, angle)
    scale = 2 ** CORDIC_GUARD
    x = values.real * scale
    y = values.imag * scale
    z = np.angle(np.exp(1j * angle))

    # Fold the angle into +/-pi/2 with a half turn
    back = np.abs(z) > np.pi / 2
    x = np.where(back, -x, x)
    y = np.where(back, -y, y)
    z = np.where(back, z - np.sign(z) * np.pi, z)
    for step in range(CORDIC_STEPS):
        sign = np.where(z >= 0, 1.0, -1.0)
        x, y = x - sign * np.floor(y / 2 ** step), y + sign * np.floor(x / 2 ** step)
        z = z - sign * CORDIC_ANGLES[step]
    return quantize((x + 1j * y) * CORDIC_GAIN / scale, 0, 16)


def clip_complex(values, limit):
    if np.iscomplexobj(values):
        return np.clip(values.real, -limit, limit - 1) + 1j * np.clip(values.imag, -limit, limit - 1)
    return np.clip(values, -limit, limit - 1)


_TWIDDLES = {}
_ORDER = {}
FFT_BITS = 18
TWIDDLE_ONE = 1 << 15


def round_even(values):
    return np.round(values.real) + 1j * np.round(values.imag)


def fft_order(n_fft):
    """Frequency index of every output position of the radix-2^2 stages."""
    if n_fft not in _ORDER:
        index = np.zeros(1, dtype=np.int64)
        weight = 1
        length = n_fft
        while length >= 4:
            index = (index[:, None] + weight * np.arange(4)[None, :]).ravel()
            weight *= 4
            length //= 4
        if length == 2:
            index = (index[:, None] + weight * np.arange(2)[None, :]).ravel()
        _ORDER[n_fft] = index
    return _ORDER[n_fft]


def twiddles(n_fft, inverse):
    """Q1.15 twiddles, each part rounded to nearest and 1.0 held as 32767."""
    key = (n_fft, inverse)
    if key not in _TWIDDLES:
        angle = (1 if inverse else -1) * 2 * np.pi * np.arange(n_fft) / n_fft
        real = np.clip(np.round(np.cos(angle) * TWIDDLE_ONE), -TWIDDLE_ONE + 1, TWIDDLE_ONE - 1)
        imag = np.clip(np.round(np.sin(angle) * TWIDDLE_ONE), -TWIDDLE_ONE + 1, TWIDDLE_ONE - 1)
        _TWIDDLES[key] = (real, imag)
    return _TWIDDLES[key]


def twiddle_product(values, index, n_fft, inverse):
    """Q1.15 product with the rounding half added; a twiddle of 1.0 passes the point unchanged."""
    real, imag = twiddles(n_fft, inverse)
    c, s = real[index % n_fft], imag[index % n_fft]
    product = (np.floor((values.real * c - values.imag * s + TWIDDLE_ONE // 2) / TWIDDLE_ONE)
               + 1j * np.floor((values.real * s + values.imag * c + TWIDDLE_ONE // 2) / TWIDDLE_ONE))
    return np.where(index % n_fft == 0, values, product)


def butterfly(first, second, halve):
    total, difference = first + second, first - second
    if halve:
        return round_even(total / 2), round_even(difference / 2)
    return total, difference


def fixed_fft(data, n_fft, inverse=False):
    """Radix-2^2 decimation-in-frequency FFT of s18 points, as the FFT note schedules it.

    Returns the s18 bins in natural order and the shift, so the DFT (or the
    inverse without 1/N) is bins x 2^shift.
    """
    shape = data.shape
    pairs = 0
    length = n_fft
    while length >= 4:
        pairs += 1
        length //= 4
    has_last = length == 2

    # Halve the input once, and every butterfly but the forward growth
    x = round_even(data.reshape(-1, 1, n_fft) / 2)
    shift = 1
    length = n_fft
    for pair in range(pairs):
        halve = inverse or pair < pairs - 1
        quarter = length // 4
        x = x.reshape(x.shape[0], x.shape[1], 4, quarter)
        a, b, c, d = x[:, :, 0], x[:, :, 1], x[:, :, 2], x[:, :, 3]

        # Butterflies half a span apart, then the -j (+j inverse) folded into the second stage
        s0, d0 = butterfly(a, c, halve)
        s1, d1 = butterfly(b, d, halve)
        y0, y2 = butterfly(s0, s1, halve)
        y3, y1 = butterfly(d0, 1j * d1, halve)
        if inverse:
            y1, y3 = y3, y1

        # Twiddles
        n = np.arange(quarter)
        stride = n_fft // length
        y1 = twiddle_product(y1, n * stride, n_fft, inverse)
        y2 = twiddle_product(y2, 2 * n * stride, n_fft, inverse)
        y3 = twiddle_product(y3, 3 * n * stride, n_fft, inverse)
        x = np.stack([y0, y1, y2, y3], axis=2).reshape(x.shape[0], -1, quarter)
        length = quarter
        shift += 2 if halve else 0
    if has_last:
        x = x.reshape(x.shape[0], x.shape[1], 2, 1)
        y0, y1 = butterfly(x[:, :, 0], x[:, :, 1], inverse)
        x = np.stack([y0, y1], axis=2)
        shift += 1 if inverse else 0

    # Saturate forward bins to 18 bits
    flat = x.reshape(x.shape[0], n_fft)
    if not inverse:
        flat = clip_complex(flat, 2.0 ** (FFT_BITS - 1))
    out = np.empty_like(flat)
    out[:, fft_order(n_fft)] = flat
    return out.reshape(shape), shift


# ---------------------------------------------------------------- clock detector

def band_geometry(plan):
    """Continual-pilot bands of the cell router and the distances between their mean carriers."""
    offsets = plan.cp - plan.kc
    quarter = plan.k_active // 4
    upper, lower = offsets > 0, offsets < 0
    top, bottom = offsets > quarter, -offsets > quarter
    means = [offsets[bottom].mean(), offsets[lower & ~bottom].mean(),
             offsets[upper & ~top].mean(), offsets[top].mean()]
    return {"n_fft": plan.n_fft, "masks": (upper, lower, top, bottom), "mean": offsets.mean(),
            "span": offsets[upper].mean() - offsets[lower].mean(), "steps": np.diff(means)}


def angle_turns(value, integer):
    """Angle as a fraction of a turn, rounded to 2^-16 turn as the arctangent gives it."""
    angle = np.angle(value) / (2 * np.pi)
    return np.round(angle * TURN) / TURN if integer else angle


def wrap_turn(turns):
    return turns - np.floor(turns + 0.5)


def unwrap_majority(deltas):
    """Keep the closest pair of differences and take the third within half a turn of their centre."""
    deltas = list(deltas)
    first, second, third = min(((0, 1, 2), (0, 2, 1), (1, 2, 0)),
                               key=lambda pair: abs(deltas[pair[0]] - deltas[pair[1]]))
    centre = (deltas[first] + deltas[second]) / 2
    deltas[third] -= np.floor(deltas[third] - centre + 0.5)
    return deltas


def clock_residual(bands, geometry, quarters, integer):
    """Residual drift in samples per symbol from the band sums U, L, T and B of the selected branches."""
    upper, lower, top, bottom = bands
    n_fft = geometry["n_fft"]
    if not quarters:
        delta = wrap_turn(angle_turns(lower, integer) - angle_turns(upper, integer))
        if integer:
            return round_half_up(delta * HALF_GAIN) / 256
        return delta * n_fft / geometry["span"]

    # Slope over the quarters Q0 = B, Q1 = L - B, Q2 = U - T and Q3 = T
    angles = [angle_turns(band, integer) for band in (bottom, lower - bottom, upper - top, top)]
    deltas = unwrap_majority([wrap_turn(angles[q] - angles[q + 1]) for q in range(3)])
    weighted = 3 * deltas[0] + 4 * deltas[1] + 3 * deltas[2]
    if integer:
        weighted = np.clip(round_half_up(weighted * 4096), -32768, 32767)
        return round_half_up(weighted * QUARTER_GAIN / TURN) / 256
    steps = geometry["steps"]
    return weighted * n_fft / (3 * steps[0] + 4 * steps[1] + 3 * steps[2])


def carrier_correction(residual, geometry, integer):
    """Turn of the continual-pilot sum by the residual drift at the pilots' mean carrier."""
    if integer:
        return round_half_up(CARRIER_SCALE[geometry["n_fft"]] * residual * 256 / TURN) / TURN
    return geometry["mean"] * residual / geometry["n_fft"]


def mean_drift(drifts, integer):
    if integer:
        return np.floor(sum(drifts) * 256 / len(drifts)) / 256
    return float(np.mean(drifts))


# ---------------------------------------------------------------- resampler

def resample_table(cutoff):
    half = RESAMPLE_TAPS // 2
    frac = np.arange(RESAMPLE_PHASES + 1) / RESAMPLE_PHASES
    offsets = np.arange(-half + 1, half + 1)
    t = offsets[None, :] - frac[:, None]
    window = np.i0(RESAMPLE_BETA * np.sqrt(np.clip(1 - (t / half) ** 2, 0, None))) / np.i0(RESAMPLE_BETA)
    kernel = 2 * cutoff * np.sinc(2 * cutoff * t) * window
    kernel /= kernel.sum(axis=1, keepdims=True)
    return kernel, offsets


class Resampler:
    """Ideal low-pass resampler from the ADC rate to the elementary rate."""

    def __init__(self, fs_adc, fs_el):
        self.table, self.offsets = resample_table(0.5 * fs_el / fs_adc)

    def __call__(self, signal, positions, chunk=1 << 15):
        out = np.zeros(signal.shape[:-1] + (len(positions),), dtype=np.complex128)
        length = signal.shape[-1]
        for first in range(0, len(positions), chunk):
            pos = positions[first:first + chunk]
            base = np.floor(pos)
            frac = (pos - base) * RESAMPLE_PHASES
            phase = np.floor(frac).astype(np.intp)
            alpha = (frac - phase)[:, None]
            weights = (1 - alpha) * self.table[phase] + alpha * self.table[phase + 1]
            index = base.astype(np.int64)[:, None] + self.offsets[None, :]
            valid = (index >= 0) & (index < length)
            taps = signal[..., np.clip(index, 0, length - 1)] * valid
            out[..., first:first + chunk] = np.einsum("...ij,ij->...i", taps, weights)
        return out


# ---------------------------------------------------------------- frequency filter

_FIR_SETS = {}


def fir_set(guard_den):
    """Built-in filter set of a guard ratio (49 taps, 1.0 = 16384) and its noise factor."""
    if guard_den not in _FIR_SETS:
        sys.path.insert(0, SCRIPTS)
        import gen_fir_default  # noqa: E402
        coefs, _, _ = gen_fir_default.design_set(guard_den)
        _FIR_SETS[guard_den] = (coefs.astype(np.float64) / FIR_ONE, gen_fir_default.noise_factor(coefs))
    return _FIR_SETS[guard_den]


def frequency_filter(columns, taps):
    """Carrier k = 3c + p from columns c + 8 - i with tap 3i + p, columns clamped at the edges."""
    count = columns.shape[-1]
    k_active = 3 * (count - 1) + 1
    out = np.zeros(columns.shape[:-1] + (k_active,), dtype=np.complex128)
    c = np.arange(count)
    for p in range(3):
        last = count if p == 0 else count - 1
        acc = np.zeros(columns.shape[:-1] + (last,), dtype=np.complex128)
        for i in range(17 if p == 0 else 16):
            source = np.clip(c[:last] + FIR_CENTRE_COLUMN - i, 0, count - 1)
            acc += taps[3 * i + p] * columns[..., source]
        out[..., p::3] = acc
    return out


# ---------------------------------------------------------------- receiver

class Receiver:
    """Floating or fixed-point receiver over one generator run."""

    def __init__(self, run, hooks, genie=False, interp="auto", log=print, clock_detector="design"):
        self.run = run
        self.clock_detector = clock_detector
        self.meta = run["meta"]
        self.hooks = hooks
        self.genie = genie
        self.interp = interp
        self.log = log
        self.events = []
        self.fs_adc = self.meta["fs_adc"]
        self.fs_el = self.meta["fs_el"]
        self.if_hz = self.meta["if_hz"]
        self.branches = int(self.meta["branches"])
        self.tables = tb.load_tables()
        self.plans = {m: tb.CarrierPlan(m, self.tables) for m in ("2k", "8k")}
        self.resampler = Resampler(self.fs_adc, self.fs_el)

        # Stand in for the settled AGC with one gain per branch, take 12 bits and blank impulses
        adc = run["adc"][:, :self.branches].astype(np.float64)
        self.adc = np.clip(round_half_up(adc * adc_gain(adc)), -2048, 2047).T
        self.blank = np.stack([blank_flags(branch) for branch in self.adc])
        self.adc[self.blank] = 0
        self.blank_sum = np.concatenate([np.zeros((self.branches, 1)), np.cumsum(self.blank, axis=1)], axis=1)
        self.outputs = []
        self.symbols = []
        self.lock_symbols = []
        self.segments = []

    def event(self, symbol, text):
        self.events.append({"symbol": int(symbol), "event": text})
        self.log(f"model: symbol {symbol}: {text}")

    # mixing
    def mix(self, lo, hi, freq, phase):
        m = np.arange(lo, hi)
        freq = self.hooks.nco_frequency(self.if_hz + freq, self.fs_adc) - self.if_hz
        nco = self.hooks.nco(phase[:, None] + 2 * np.pi * (self.if_hz + freq[:, None]) * (m[None, :] - lo) / self.fs_adc)
        return 2 * self.adc[:, lo:hi] * nco

    # acquisition
    def acquire(self, start_adc=0):
        """Guard correlation, integer search and pilot phase on a nominal-rate stream."""
        step = self.fs_adc / self.fs_el
        span = int(min(self.adc.shape[1] - start_adc - RESAMPLE_TAPS, 6 * 10240 * step))
        positions = start_adc + np.arange(int(span / step))
        positions = start_adc + np.arange(int(span / step)) * step
        lo = start_adc
        hi = int(np.ceil(positions[-1])) + RESAMPLE_TAPS
        zero = np.zeros(self.branches)
        mixed = self.mix(lo, hi, zero, zero)
        stream = self.resampler(mixed, positions - lo)

        best = None
        for mode in ("2k", "8k"):
            n_fft = tb.MODES[mode][0]
            if len(positions) < 4 * (n_fft + n_fft // 4):
                continue
            product = (stream[:, n_fft:] * np.conj(stream[:, :-n_fft])).sum(axis=0)
            energy = 0.5 * (np.abs(stream[:, n_fft:]) ** 2 + np.abs(stream[:, :-n_fft]) ** 2).sum(axis=0)
            cum_p = np.concatenate([[0], np.cumsum(product)])
            cum_e = np.concatenate([[0], np.cumsum(energy)])
            for guard_den in GUARD_DENS:
                guard = n_fft // guard_den
                total = n_fft + guard
                corr = cum_p[guard:] - cum_p[:-guard]
                power = cum_e[guard:] - cum_e[:-guard]
                metric = np.abs(corr) / np.maximum(power, 1e-30)
                periods = len(metric) // total
                if periods < 3:
                    continue
                peaks = [p * total + int(np.argmax(metric[p * total:(p + 1) * total])) for p in range(periods)]
                spacing = np.diff(peaks)
                tolerance = max(2, guard // 16)
                repeats = np.abs(spacing - total) <= tolerance
                run_ok = any(repeats[i:i + 2].all() for i in range(len(repeats) - 1))
                value = float(np.median([metric[p] for p in peaks]))
                score = value if run_ok else value * 0.1
                if best is None or score > best["score"]:
                    best = {"score": score, "mode": mode, "guard_den": guard_den, "peaks": peaks,
                            "corr": corr, "value": value}
        if best is None:
            return None
        mode, guard_den = best["mode"], best["guard_den"]
        n_fft = tb.MODES[mode][0]
        guard = n_fft // guard_den
        # The moving sum starting at the guard start covers the whole guard copy
        peaks = np.array(best["peaks"])
        phase_sum = sum(best["corr"][p] for p in peaks)
        frac_cfo = np.angle(phase_sum) / (2 * np.pi * n_fft) * self.fs_el
        # Take the start from every repeated peak, so one disturbed symbol does not move it
        spacing = float(np.median(np.diff(peaks)))
        start = int(round(np.median(peaks - spacing * np.arange(len(peaks)))))
        return {"mode": mode, "guard_den": guard_den, "start_el": start, "frac_cfo": frac_cfo,
                "metric": best["value"], "stream_start": start_adc}

    def integer_search(self, mode, guard_den, start_adc, cfo, count=2):
        plan = self.plans[mode]
        n_fft = plan.n_fft
        guard = n_fft // guard_den
        step = self.fs_adc / self.fs_el
        accum = np.zeros(n_fft)
        spectra = []
        phase = np.zeros(self.branches)
        freq = np.full(self.branches, cfo)
        for symbol in range(count + 2):
            pos = start_adc + (symbol * (n_fft + guard) + guard - BACKOFF + np.arange(n_fft)) * step
            lo = int(np.floor(pos[0])) - RESAMPLE_TAPS
            hi = int(np.ceil(pos[-1])) + RESAMPLE_TAPS
            mixed = self.mix(lo, hi, freq, phase + 2 * np.pi * (self.if_hz + cfo) * lo / self.fs_adc)
            window = self.resampler(mixed, pos - lo)
            spectrum = np.fft.fft(window, axis=-1)
            spectra.append(spectrum)
            if symbol < count:
                accum += (np.abs(spectrum) ** 2).sum(axis=0)
        limit = int(np.ceil(280e3 / (self.fs_el / n_fft)))
        scores = []
        for shift in range(-limit, limit + 1):
            scores.append(accum[(plan.bins[plan.cp] + shift) % n_fft].sum())
        scores = np.array(scores)
        order = np.argsort(scores)[::-1]
        shift = int(order[0]) - limit
        margin = scores[order[0]] / max(scores[order[1]], 1e-30)

        # Pick the scattered-pilot phase with the most power
        power = []
        for phase_index in range(4):
            sp = (plan.carriers % tb.SP_SPACING == tb.SP_STEP * phase_index) & ~plan.cp_mask
            bins = (plan.bins[sp] + shift) % n_fft
            power.append((np.abs(spectra[0][:, bins]) ** 2).sum())
        pilot_phase = int(np.argmax(power))
        return shift, margin, pilot_phase

    # symbol loop
    def run_symbols(self):
        """Acquire, track and combine until the samples end, restarting after every loss."""
        start_adc = 0
        index_floor = 0
        while True:
            restart = self.track_segment(start_adc, index_floor)
            if restart is None:
                break
            start_adc, index_floor = restart
        return self.outputs

    def track_segment(self, start_adc, index_floor):
        run = self.run
        meta = self.meta
        starts = run["start_adc"]
        tx_modes = ["2k" if n == 2048 else "8k" for n in run["symbol_modes"]]
        branches = self.branches
        if self.genie:
            if start_adc > 0:
                return None
            mode, guard_den = tx_modes[0], int(meta["guard_den"])
            n_fft = tb.MODES[mode][0]
            nominal = self.fs_adc / (self.fs_el * (1 + meta["sfo_ppm"] * 1e-6))
            pos = starts[0]
            cfo = meta["cfo_hz"]
            rx_index = int(run["symbol_index"][0])
            self.event(rx_index, f"genie start mode {mode} guard 1/{guard_den}")
        else:
            acq = self.acquire(start_adc)
            if acq is None:
                self.event(index_floor, "acquisition failed")
                return None
            mode, guard_den = acq["mode"], acq["guard_den"]
            n_fft = tb.MODES[mode][0]
            nominal = self.fs_adc / self.fs_el
            pos = acq["stream_start"] + acq["start_el"] * nominal

            # Move a start found before the first sample on by whole symbols, and stop at the end
            period = (n_fft + n_fft // guard_den) * nominal
            if pos < RESAMPLE_TAPS:
                pos += np.ceil((RESAMPLE_TAPS - pos) / period) * period
            if pos + (4 * period + RESAMPLE_TAPS) >= self.adc.shape[1]:
                self.event(index_floor, "acquisition failed")
                return None
            shift, margin, pilot_phase = self.integer_search(mode, guard_den, pos, acq["frac_cfo"])
            cfo = acq["frac_cfo"] + shift * self.fs_el / n_fft

            # Skip the symbols spent on acquisition and align the index to the pilot phase
            pos += ACQ_SYMBOLS * (n_fft + n_fft // guard_den) * nominal
            rx_index = index_floor + ((pilot_phase + ACQ_SYMBOLS - index_floor) % 4)
            self.event(rx_index, f"acquired mode {mode} guard 1/{guard_den} cfo {cfo:.0f} Hz "
                       f"integer {shift} margin {margin:.2f} pilot phase {pilot_phase}")

        plan = self.plans[mode]
        n_fft, k_active, kc = plan.n_fft, plan.k_active, plan.kc
        guard = n_fft // guard_den
        total = n_fft + guard
        columns = (k_active - 1) // 3 + 1
        cell_shift = 6 if mode == "2k" else 7
        spacing = self.fs_el / n_fft
        pilot = plan.pilot_value()
        ref = plan.ref
        taps, noise_factor = fir_set(guard_den)

        # Loop and supervisor state
        step = nominal
        freq = np.full(branches, cfo)
        carrier_integral = np.zeros(branches)
        rate_integral = 0.0
        rate_offset = 0.0
        settled = False
        quiet_symbols = 0
        drifts = []
        timing_drift = 0.0
        carrier_updates = np.zeros(branches, dtype=np.int64)
        geometry = band_geometry(plan)
        integer = self.hooks.integer_loops
        phase = np.zeros(branches)
        phase_ref = int(np.floor(pos)) - RESAMPLE_TAPS
        states = ["VALID"] * branches
        run_length = [0] * branches
        run_start = [0] * branches
        offset = 0
        move = 0
        prev_cp = None
        lock_symbol = None
        empty_symbols = 0
        tracked = 0
        records = []
        est = EstimatorState(branches, self.interp)
        segment = {"mode": mode, "guard_den": guard_den, "first": rx_index}
        self.segments.append(segment)

        while True:
            window_pos = pos + (guard - BACKOFF + np.arange(n_fft)) * step
            lo = int(np.floor(window_pos[0])) - RESAMPLE_TAPS
            hi = int(np.ceil(window_pos[-1])) + RESAMPLE_TAPS
            if hi >= self.adc.shape[1]:
                segment["last"] = rx_index - 1
                return None

            # Advance each NCO phase to this window, then mix, resample and transform
            word = self.hooks.nco_frequency(self.if_hz + freq, self.fs_adc)
            phase = phase + 2 * np.pi * word * (lo - phase_ref) / self.fs_adc
            phase_ref = lo
            mixed = self.mix(lo, hi, freq, phase)
            window = self.hooks.elementary(self.resampler(mixed, window_pos - lo))
            energy = self.hooks.window_energy(window)

            # Count the window samples that a blanked ADC sample reaches through the filters
            first = np.floor(window_pos).astype(np.int64)
            top = self.blank_sum.shape[1] - 1
            reach = (self.blank_sum[:, np.clip(first + BLANK_SPAN + 1, 0, top)]
                     - self.blank_sum[:, np.clip(first - BLANK_SPAN, 0, top)]) > 0
            blank_count = reach.sum(axis=1)
            spectrum = self.hooks.fft(window, n_fft)
            cells = self.hooks.cell(spectrum[:, plan.bins] * 2.0 ** (-cell_shift))

            # Find the transmitted symbol this window belongs to
            tx = int(np.argmin(np.abs(starts - pos)))
            if tx >= len(starts) or abs(starts[tx] - pos) > guard * step or \
                    (run["symbol_index"][tx] - rx_index) % 4 != 0 or tx_modes[tx] != mode:
                tx = -1

            # Split out the scattered pilots as nodes
            sp = plan.carriers[plan.sp_mask(rx_index)]
            nodes = np.zeros((branches, columns), dtype=np.complex128)
            nodes[:, sp // 3] = self.hooks.node(cells[:, sp], ref[sp])

            # Score every branch on the continual-pilot product with the previous symbol
            cp_now = cells[:, plan.cp]
            if prev_cp is not None:
                turn = np.exp(2j * np.pi * (plan.cp - kc) * (move - timing_drift) / n_fft)
                terms = self.hooks.pilot_terms(cp_now * np.conj(prev_cp * turn))
                cp_sum = terms.sum(axis=1)
                cp_energy = self.hooks.pilot_terms(0.5 * (np.abs(cp_now) ** 2 + np.abs(prev_cp) ** 2)).sum(axis=1)
                bands = [terms[:, mask].sum(axis=1) for mask in geometry["masks"]]
                passed = (np.abs(cp_sum) > QUALITY_THR * cp_energy) & (energy > ENERGY_FLOOR)
            else:
                cp_sum = np.zeros(branches, complex)
                passed = np.zeros(branches, bool)
            prev_cp = cp_now
            # Update the branch states; the first tracked symbol has no product and is skipped
            valid = np.zeros(branches, bool)
            for b in range(branches):
                if tracked == 0:
                    valid[b] = False
                elif states[b] == "VALID":
                    if passed[b]:
                        valid[b] = True
                    else:
                        states[b] = "LOST"
                        run_length[b] = 0
                        if lock_symbol is not None:
                            self.event(rx_index, f"branch {b} excluded")
                elif states[b] == "LOST":
                    run_length[b] = run_length[b] + 1 if passed[b] else 0
                    if run_length[b] == 1:
                        run_start[b] = rx_index
                    if run_length[b] >= RECOVER_PASSES:
                        states[b] = "RECOVERING"
                        alive = [i for i in range(branches) if states[i] == "VALID"]
                        if alive:
                            carrier_integral[b] = carrier_integral[alive].mean()
                            freq[b] = freq[alive].mean()
                elif states[b] == "RECOVERING":
                    if not passed[b]:
                        states[b] = "LOST"
                        run_length[b] = 0
                    elif rx_index >= run_start[b] + 3:
                        states[b] = "VALID"
                        valid[b] = True
                        if lock_symbol is not None:
                            self.event(rx_index, f"branch {b} readmitted")

            # Leave a branch with too many blanked samples out of this symbol only
            valid &= blank_count <= BLANK_LIMIT

            # Mark usable nodes: a passing branch with few blanked samples, whatever its state
            node_ok = passed & (blank_count <= BLANK_LIMIT)

            # Measure the drift on the selected branches
            chosen = valid if settled else np.ones(branches, bool)
            drift = None
            residual = None
            if not self.genie and tracked > 0 and chosen.any():
                if self.clock_detector == "scattered":
                    if len(records) >= CLOCK_FILL:
                        drift = self.scattered_drift(nodes, records[-4], chosen, sp, offset, n_fft)
                else:
                    quarters = self.clock_detector == "design" and mode == "8k"
                    band_sums = [np.sum(band * chosen) for band in bands]
                    residual = clock_residual(band_sums, geometry, quarters, integer)
                    drift = timing_drift + residual

            # Sample-clock loop
            if drift is not None and abs(drift) <= DRIFT_LIMIT:
                error = drift / n_fft
                kp, ki = (CLOCK_SETTLED_KP, CLOCK_SETTLED_KI) if settled else (CLOCK_PULL_KP, CLOCK_PULL_KI)
                rate_offset = np.clip(rate_integral + error * 2.0 ** -kp, -RATE_LIMIT, RATE_LIMIT)
                rate_integral = np.clip(rate_integral + error * 2.0 ** -ki, -RATE_LIMIT, RATE_LIMIT)
                step = nominal * (1 + rate_offset)
                drifts.append(drift)
                timing_drift = mean_drift(drifts[-2:], integer)
                quiet_symbols = quiet_symbols + 1 if abs(drift) < 1 / 32 else 0
                if quiet_symbols >= 4:
                    settled = True
                if abs(drift) >= 0.5:
                    settled = False

            # Carrier loop per branch, corrected for the residual drift at the pilots' mean carrier
            update = not self.genie and tracked > 0
            correction = 0.0
            if residual is not None:
                update &= abs(drift) <= DRIFT_LIMIT and abs(residual) <= 0.5
                correction = carrier_correction(residual, geometry, integer)
            if update:
                error = wrap_turn(angle_turns(cp_sum, integer) + correction) * spacing
                chosen = valid if settled else np.ones(branches, bool)
                gear = np.minimum(CARRIER_GEARS[np.minimum(carrier_updates // CARRIER_GEAR_UPDATES,
                                                           len(CARRIER_GEARS) - 1)], CARRIER_KI)
                carrier_integral = np.where(chosen, carrier_integral + error * 2.0 ** -gear, carrier_integral)
                freq = np.where(chosen, cfo + carrier_integral + error * 2.0 ** -CARRIER_KP, freq)
                carrier_updates += chosen

            if DEBUG:
                truth = (starts[tx] - pos) / step if tx >= 0 else float("nan")
                self.log(f"debug: l {rx_index} tx {tx} offset {offset} truth {truth:.1f} "
                         f"rate {rate_offset * 1e6:.1f} ppm drift {drift} freq {np.round(freq - meta['cfo_hz'], 1)} "
                         f"valid {valid.astype(int)} passed {passed.astype(int)} "
                         f"q {np.round(np.abs(cp_sum) / np.maximum(1e-9, cp_energy if prev_cp is not None else 1), 2) if tracked else ''}")
            tracked += 1
            if lock_symbol is None and (settled or tracked >= LOCK_TRACKED or self.genie):
                lock_symbol = rx_index
                self.lock_symbols.append(lock_symbol)
                self.event(rx_index, "LOCK")

            records.append({"rx": rx_index, "tx": tx, "cells": cells, "nodes": nodes, "valid": valid.copy(),
                            "impulse": blank_count > 0, "node_ok": node_ok,
                            "offset": offset, "send": lock_symbol is not None, "state": list(states)})
            self.symbols.append({"rx": rx_index, "tx": tx, "state": "LOCKED" if lock_symbol is not None else "TRACK",
                                 "valid": valid.copy(), "offset": offset, "rate_ppm": rate_offset * 1e6,
                                 "freq_hz": freq.copy()})

            # Combine symbol m = l - 7 once symbol l is in
            move = 0
            if len(records) > PASS_DELAY and records[-1 - PASS_DELAY]["send"]:
                index = len(records) - 1 - PASS_DELAY
                out = self.combine(records, index, plan, guard, taps, noise_factor, est, lookahead=True)
                self.outputs.append(out)
                if not self.genie:
                    move = self.window_move(records, index, out, plan, guard, est, offset)

            # Declare loss after L symbols without a valid branch, drain and start again
            empty_symbols = empty_symbols + 1 if not valid.any() else 0
            # The model stands in for the background mode monitor with the same rule in TRACK
            if lock_symbol is None and empty_symbols >= LOSS_SYMBOLS and tracked > LOSS_SYMBOLS and not self.genie:
                self.event(rx_index, "ACQUISITION_FAIL")
                segment["last"] = rx_index
                return int(window_pos[-1]), rx_index + 1
            if lock_symbol is not None and empty_symbols >= LOSS_SYMBOLS and not self.genie:
                self.event(rx_index, "LOSS")
                for index in range(max(0, len(records) - PASS_DELAY), len(records)):
                    if records[index]["send"]:
                        self.outputs.append(self.combine(records, index, plan, guard, taps, noise_factor, est,
                                                         lookahead=False))
                self.event(rx_index, "DRAIN_DONE")
                segment["last"] = rx_index
                next_start = int(window_pos[-1])
                return next_start, rx_index + 1

            offset += move
            pos += (total + move) * step
            rx_index += 1

    def scattered_drift(self, nodes, older, chosen, sp, offset, n_fft):
        """Scattered-pilot slope against the same comb four symbols back."""
        sums = [(n[:, sp[1:] // 3] * np.conj(n[:, sp[:-1] // 3])).sum(axis=1) for n in (nodes, older["nodes"])]
        angle = np.angle(np.sum(sums[0] * chosen) * np.conj(np.sum(sums[1] * chosen)))
        angle -= 2 * np.pi * tb.SP_SPACING * (offset - older["offset"]) / n_fft
        angle = np.angle(np.exp(1j * angle))
        return -angle * n_fft / (4 * 2 * np.pi * tb.SP_SPACING)

    # channel estimation and combining of one symbol
    def combine(self, records, index, plan, guard, taps, noise_factor, est, lookahead):
        hooks = self.hooks
        branches = self.branches
        n_fft, k_active, kc = plan.n_fft, plan.k_active, plan.kc
        count = (k_active - 1) // 3 + 1
        record = records[index]
        rx = record["rx"]
        c = np.arange(count)
        col_freq = 3 * c - kc
        back = (rx - c) % 4
        cubic = est.cubic

        # Fetch the four nodes of every column, rotated into this symbol's window basis
        def fetch(relative):
            where = index + relative
            inside = (where >= 0) & (where < len(records))
            safe = np.clip(where, 0, len(records) - 1)
            value = np.zeros((branches, count), dtype=np.complex128)
            usable = np.zeros((branches, count), dtype=bool)
            for j in np.unique(safe[inside]):
                sel = inside & (safe == j)
                node = records[j]
                turn = 2 * np.pi * col_freq[sel] * (record["offset"] - node["offset"]) / n_fft
                value[:, sel] = hooks.rotate(node["nodes"][:, sel], turn[None, :])
                usable[:, sel] = node["node_ok"][:, None]
            return value, usable

        v0, u0 = fetch(-back)
        v1, u1 = fetch(-back + 4)
        vm, um = fetch(-back - 4)
        v2, u2 = fetch(-back + 8)

        # Pick the time weights of every column by the first rule that applies
        weights = np.zeros((4, branches, count))
        usable = np.zeros((branches, count), dtype=bool)
        done = np.zeros((branches, count), dtype=bool)
        b_back = np.broadcast_to(back, (branches, count))

        def apply(rule, row):
            nonlocal done
            take = rule & ~done
            for slot in range(4):
                weights[slot][take] = row[slot][take] if np.ndim(row[slot]) else row[slot]
            usable[take] = True
            done |= take

        apply((b_back == 0) & u0, (0, 1, 0, 0))
        if cubic:
            lagrange = LAGRANGE[b_back]
            apply(u0 & u1 & um & u2, tuple(lagrange[..., slot] for slot in range(4)))
        apply(u0 & u1, (0, 1 - b_back / 4, b_back / 4, 0))
        apply(u0, (0, 1, 0, 0))
        apply(u1, (0, 0, 1, 0))
        column = hooks.column(weights[0] * vm + weights[1] * v0 + weights[2] * v1 + weights[3] * v2)

        # Centre the delay range by half a guard, filter across frequency and undo the shift
        centre = 2 * np.pi * col_freq * guard / (2 * n_fft)
        shifted = hooks.rotate(column, centre[None, :])
        filtered = frequency_filter(shifted, taps)
        carriers = np.arange(k_active)
        uncentre = -2 * np.pi * (carriers - kc) * guard / (2 * n_fft)
        h = hooks.rotate(hooks.filtered(filtered), uncentre[None, :])

        # Use a carrier when its columns are usable and the branch is valid in this symbol
        p = carriers % 3
        left = usable[:, carriers // 3]
        right = usable[:, np.minimum(carriers // 3 + 1, count - 1)]
        use = left & np.where(p[None, :] == 0, True, right) & record["valid"][:, None]

        # Noise estimate from the inner pilots of this symbol
        sp_cols = c[(c % 4 == rx % 4) & (c >= NOISE_EDGE) & (c <= count - 1 - NOISE_EDGE)]
        residual = hooks.residual(shifted[:, sp_cols] - filtered[:, 3 * sp_cols])
        residual_sum = np.sum(np.abs(residual) ** 2, axis=1)
        sigma2 = hooks.sigma2(residual_sum * 16.0 / (9.0 * noise_factor * len(sp_cols)))

        # Combine with the weights of the passes before this one. A valid branch
        # without a weight of its own takes this symbol's estimate first.
        primed = bool(np.any(record["valid"] & ~est.weight_known()))
        if primed:
            est.update_noise(hooks, sigma2, record["node_ok"])
        y = record["cells"]
        weight = est.weights(hooks)
        products = np.conj(h) * y
        power = np.abs(h) ** 2
        num = np.zeros(k_active, dtype=np.complex128)
        den = np.zeros(k_active)
        slave_num = np.zeros(k_active, dtype=np.complex128)
        slave_den = np.zeros(k_active)
        for b in range(branches):
            term_num = np.where(use[b], hooks.terms(products[b], weight[b]), 0)
            term_den = np.where(use[b], hooks.terms(power[b], weight[b]), 0)
            if b < CHIP_BRANCHES:
                num += term_num
                den += term_den
            else:
                slave_num += term_num
                slave_den += term_den
        if branches > CHIP_BRANCHES:
            slave_num, slave_den = hooks.slave_sums(slave_num, slave_den)
            num += slave_num
            den += slave_den
        cell, csi = hooks.output(num, den)
        with np.errstate(divide="ignore", invalid="ignore"):
            branch_cells = np.where(use & (power > 0), y / np.where(power > 0, h, 1), 0)

        # Update the noise estimate, once per symbol
        if not primed:
            est.update_noise(hooks, sigma2, record["node_ok"])
        pilot_power = np.mean(np.abs(h[:, 3 * sp_cols]) ** 2, axis=1)
        with np.errstate(divide="ignore", invalid="ignore"):
            estimate = 10 * np.log10(pilot_power / est.sigma2)

        # Measure Doppler on the pilot columns of this symbol against four symbols back
        if self.interp == "auto":
            v_old, u_old = fetch(np.full(count, -4))
            here = (c % 4 == rx % 4)
            pair = u0 & u_old & here[None, :]
            repeat = np.where((c == 0) | (c == count - 1), 9, 1)[None, :]
            rho = np.sum((v0 * np.conj(v_old) * repeat)[pair])
            energy = np.sum((0.5 * (np.abs(v0) ** 2 + np.abs(v_old) ** 2) * repeat)[pair])
            if energy > 0:
                est.doppler(256 * (1 - abs(rho) ** 2 / energy ** 2))

        return {"rx": rx, "tx": record["tx"], "cells": cell, "csi": csi, "branch_cells": branch_cells,
                "admitted": record["valid"].copy(), "columns": column, "cubic": cubic,
                "impulse": bool(np.any(record["impulse"] & record["valid"])),
                "complete": lookahead, "offset": record["offset"], "mer_estimate": estimate}

    def window_move(self, records, index, out, plan, guard, est, offset):
        """First path of one branch's impulse response, and the window move it asks for."""
        n_fft, k_active, kc = plan.n_fft, plan.k_active, plan.kc
        record = records[index]
        valid = np.nonzero(record["valid"])[0]
        if len(valid) == 0:
            return 0
        later = [b for b in valid if b > est.cir_branch]
        branch = later[0] if later else valid[0]
        est.cir_branch = branch

        # Inverse transform of the column estimates, zero between columns and outside the band
        spectrum = np.zeros(n_fft, dtype=np.complex128)
        carriers = np.arange(0, k_active, 3)
        spectrum[(carriers - kc) % n_fft] = out["columns"][branch]
        profile = np.abs(self.hooks.ifft(spectrum, n_fft)) ** 2
        peak = profile.max()
        if peak <= 0:
            return 0
        reference = est.peaks.get(branch, peak)
        est.peaks[branch] = peak

        # Take the earliest tap above the threshold; early taps wrap to the top of the transform
        late = n_fft // 4 + n_fft // 32
        early = n_fft // 32
        delays = np.concatenate([np.arange(-early, 0), np.arange(late)])
        taps = np.concatenate([profile[n_fft - early:], profile[:late]])
        above = delays[taps > PATH_FRACTION * reference]
        if len(above) == 0:
            return 0
        est.first_path[branch] = int(above.min()) + record["offset"]

        known = [est.first_path[b] for b in valid if b in est.first_path]
        target = min(known) - BACKOFF
        move = target - offset
        if abs(move) <= 1:
            return 0
        return int(np.clip(move, -(guard // 8), guard // 8))


class EstimatorState:
    """Noise estimates, interpolation choice and first paths carried from pass to pass."""

    def __init__(self, branches, interp):
        self.sigma2 = np.full(branches, np.nan)
        self.weight_sigma2 = np.full(branches, np.nan)
        self.cubic = interp == "cubic"
        self.cir_branch = -1
        self.peaks = {}
        self.first_path = {}

    def weight_known(self):
        return np.isfinite(self.weight_sigma2)

    def weights(self, hooks):
        default = np.full(len(self.weight_sigma2), DEFAULT_WEIGHT)
        known = np.isfinite(self.weight_sigma2) & (self.weight_sigma2 > 0)
        weight = np.where(known, hooks.weight(np.where(known, self.weight_sigma2, 1.0)), default)
        return weight

    def update_noise(self, hooks, sigma2, node_ok):
        # A failed symbol restarts the smoothing and keeps the weight
        for b in range(len(self.sigma2)):
            if not node_ok[b]:
                self.sigma2[b] = np.nan
                continue
            if np.isnan(self.sigma2[b]):
                self.sigma2[b] = sigma2[b]
            else:
                self.sigma2[b] = hooks.sigma2(self.sigma2[b] + (sigma2[b] - self.sigma2[b]) / 8)
            self.weight_sigma2[b] = self.sigma2[b]

    def doppler(self, metric):
        if metric > DOPPLER_UP:
            self.cubic = True
        elif metric < DOPPLER_DOWN:
            self.cubic = False


# ---------------------------------------------------------------- MER

def mer_db(received, reference):
    error = np.sum(np.abs(received - reference) ** 2)
    signal = np.sum(np.abs(reference) ** 2)
    return float(10 * np.log10(signal / max(error, 1e-30)))


def symbol_mer(run, output, plans):
    plan = plans["2k" if len(output["cells"]) == tb.MODES["2k"][1] else "8k"]
    data = plan.data_mask(run["symbol_index"][output["tx"]])
    return mer_db(output["cells"][data], tx_cells(run, output["tx"])[data])


def measure(run, outputs, plans, skip, count=None, branches=1):
    """MER per branch and combined over data cells of the symbols after skip."""
    chosen = [o for o in outputs[skip:] if o["tx"] >= 0]
    if count:
        chosen = chosen[:count]
    if not chosen:
        return None
    combined_rx, combined_tx = [], []
    branch_rx = [[] for _ in range(branches)]
    branch_tx = [[] for _ in range(branches)]
    for o in chosen:
        mode = "2k" if run["symbol_modes"][o["tx"]] == 2048 else "8k"
        plan = plans[mode]
        if len(o["cells"]) != plan.k_active:
            continue
        data = plan.data_mask(run["symbol_index"][o["tx"]])
        ref = tx_cells(run, o["tx"])[data]
        combined_rx.append(o["cells"][data])
        combined_tx.append(ref)
        for b in range(branches):
            if o["admitted"][b]:
                branch_rx[b].append(o["branch_cells"][b][data])
                branch_tx[b].append(ref)
    if not combined_rx:
        return None
    result = {"symbols": len(combined_rx), "first_rx": chosen[0]["rx"], "first_tx": int(chosen[0]["tx"]),
              "combined": mer_db(np.concatenate(combined_rx), np.concatenate(combined_tx)), "branch": []}
    for b in range(branches):
        if branch_rx[b]:
            result["branch"].append(mer_db(np.concatenate(branch_rx[b]), np.concatenate(branch_tx[b])))
        else:
            result["branch"].append(None)
    linear = [10 ** (m / 10) for m in result["branch"] if m is not None]
    result["ideal"] = float(10 * np.log10(sum(linear))) if linear else None
    result["bound"] = perfect_csi_bound(run, chosen, plans)
    return result


def perfect_csi_bound(run, chosen, plans):
    """MER of MRC with the true channel and noise over the measured data cells, from gen.npz."""
    if "channel" not in run or "snr_db" not in run["meta"]:
        return None
    snr = 10 ** (np.array(run["meta"]["snr_db"], dtype=float) / 10)
    inverse, count = 0.0, 0
    for o in chosen:
        plan = plans["2k" if len(o["cells"]) == tb.MODES["2k"][1] else "8k"]
        first = run["cell_offsets"][o["tx"]]
        h = run["channel"][:len(snr), first:first + plan.k_active]
        gain = (np.abs(h) ** 2 * snr[:, None] * o["admitted"][:len(snr), None]).sum(axis=0)
        data = plan.data_mask(run["symbol_index"][o["tx"]])
        inverse += np.sum(1.0 / np.maximum(gain[data], 1e-12))
        count += int(data.sum())
    return float(10 * np.log10(count / inverse)) if count else None


def run_model(directory, fixed=False, genie=False, interp="auto", skip=None, count=None, log=print,
              clock_detector="design"):
    started = time.time()
    run = load_run(directory)
    hooks = FixedHooks() if fixed else FloatHooks()
    receiver = Receiver(run, hooks, genie=genie, interp=interp, log=log, clock_detector=clock_detector)
    log(f"model: {directory} {hooks.name}{' genie' if genie else ''} {interp} interpolation, "
        f"{receiver.branches} branches, {run['adc'].shape[0]} ADC samples")
    outputs = receiver.run_symbols()
    log(f"model: {len(outputs)} symbols combined, {time.time() - started:.1f} s")

    # List every symbol with its state, valid mask and combined MER
    sent = {o["rx"]: o for o in outputs}
    for symbol in receiver.symbols:
        mask = "".join(str(int(v)) for v in symbol["valid"])
        text = f"model: symbol {symbol['rx']:3d} tx {symbol['tx']:3d} {symbol['state']:6s} valid {mask}"
        output = sent.get(symbol["rx"])
        if output is not None and output["tx"] >= 0:
            mer = symbol_mer(run, output, receiver.plans)
            text += f" combined {mer:6.2f} dB"
        log(text)

    # Skip the first symbols sent after lock, as the top-level tests do
    result = measure(run, outputs, receiver.plans, MEASURE_SKIP if skip is None else skip, count,
                     receiver.branches)
    if result:
        text = " ".join(f"b{b} {m:.2f}" for b, m in enumerate(result["branch"]) if m is not None)
        log(f"model: MER over {result['symbols']} symbols from rx {result['first_rx']} "
            f"(tx {result['first_tx']}): combined {result['combined']:.2f} dB, {text}")
        if len(result["branch"]) > 1 and result["ideal"] is not None:
            log(f"model: ideal MRC of the branch MERs {result['ideal']:.2f} dB")
        if result["bound"] is not None:
            log(f"model: MRC with the true channel and noise {result['bound']:.2f} dB")
        last = outputs[-1]["mer_estimate"]
        log("model: branch MER estimates of the last pass " +
            " ".join(f"b{b} {m:.2f}" for b, m in enumerate(last) if np.isfinite(m)) + " dB")
    log(f"model: done, {time.time() - started:.1f} s")
    segments = receiver.segments
    return {"directory": directory, "fixed": fixed, "genie": genie, "interp": interp,
            "mode": segments[0]["mode"] if segments else None,
            "guard_den": segments[0]["guard_den"] if segments else None,
            "segments": segments, "lock_symbols": receiver.lock_symbols,
            "rate_ppm": [float(s["rate_ppm"]) for s in receiver.symbols],
            "mer": result, "events": receiver.events, "outputs": outputs}


def main():
    parser = argparse.ArgumentParser(description="reference receiver")
    parser.add_argument("directory")
    parser.add_argument("--fixed", action="store_true", help="apply the fixed-point formats")
    parser.add_argument("--genie", action="store_true", help="take timing and offsets from the truth")
    parser.add_argument("--interp", choices=["auto", "linear", "cubic"], default="auto",
                        help="time interpolation: chosen by the Doppler estimate, or forced")
    parser.add_argument("--clock-detector", choices=["design", "halves", "scattered"], default="design",
                        help="timing drift from the half bands in 2K and the quarters in 8K (default), "
                             "from the half bands in both modes, or from the scattered pilots four symbols apart")
    parser.add_argument("--skip", type=int, default=None,
                        help=f"symbols sent after lock to skip before measuring ({MEASURE_SKIP})")
    parser.add_argument("--count", type=int, default=None, help="symbols to measure")
    parser.add_argument("--json", metavar="OUT", help="write MER figures and events as JSON")
    parser.add_argument("--budget", action="store_true",
                        help="measure each stage's fixed-point error against the float receiver (genie timing)")
    parser.add_argument("--dump", metavar="OUT", help="write output cells as `sym carrier I Q csi flags`")
    args = parser.parse_args()
    if args.budget:
        budget(args.directory)
        return
    result = run_model(args.directory, args.fixed, args.genie, args.interp, args.skip, args.count,
                       clock_detector=args.clock_detector)
    if args.json:
        with open(args.json, "w") as handle:
            json.dump({k: v for k, v in result.items() if k != "outputs"}, handle, indent=1)
        print(f"model: wrote {args.json}")
    if args.dump:
        write_dump(args.dump, result)
        print(f"model: wrote {args.dump}")


def write_dump(path, result):
    tables = tb.load_tables()
    plans = {tb.MODES[mode][1]: tb.CarrierPlan(mode, tables) for mode in ("2k", "8k")}
    with open(path, "w") as handle:
        for o in result["outputs"]:
            plan = plans[len(o["cells"])]
            data = np.nonzero(plan.data_mask(o["rx"]))[0]
            i = np.round(o["cells"][data].real * 4096).astype(int)
            q = np.round(o["cells"][data].imag * 4096).astype(int)
            csi = np.clip(np.round(o["csi"][data] * 16), 0, 65535).astype(int)
            flags = (0 if o["admitted"].any() else 2) | (1 if o["impulse"] else 0)
            for k, a, c, s in zip(data, i, q, csi):
                handle.write(f"{o['rx']} {k} {a} {c} {s} {flags}\n")


if __name__ == "__main__":
    main()
