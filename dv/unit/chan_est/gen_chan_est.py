#!/usr/bin/env python3
"""Vectors and expected results for the channel estimator testbench.

The scenario is a two-path channel per branch at a given SNR, static unless
a Doppler frequency is given. The script plays the FFT output of every branch
and symbol, the carrier map and the symbol metadata, and computes with its own
fixed-point model everything the estimator must produce: delay-line cells, continual-pilot, TPS and
scattered-pilot sums, the combine-pass stream with its weights, the MER
estimates and the CIR transforms. Events in the scenario: a window move of
one sample (DR-1), a timing step reported through timing_drift, a branch
left out of one symbol (node fallback), optionally a new window epoch whose
symbols and the earlier ones never share nodes, and the Doppler estimate's
choice of interpolation for every pass.
"""

import argparse
import sys
from pathlib import Path

import numpy as np

ROOT = Path(__file__).resolve().parents[3]
TABLES = ROOT / "dv" / "tests" / "cases" / "tables"

MODES = {"2k": (11, 1705, 852), "8k": (13, 6817, 3408)}
GUARD_CODES = {32: 0, 16: 1, 8: 2, 4: 3}
CELL_SHIFT = {11: 6, 13: 7}
COEF_ONE = 1 << 14
HALF_SPAN = 8
PROLOGUE = 16


def log(message):
    print(f"gen_chan_est: {message}", flush=True)


def read_fir_default():
    """Coefficient sets from the generated constant table."""
    words = []
    for line in (ROOT / "rtl" / "ool_fir_default.vh").read_text().splitlines():
        line = line.strip()
        if line.startswith("16'h"):
            words.append(int(line[4:8], 16))
    words.reverse()
    values = np.array([w - 65536 if w >= 32768 else w for w in words], dtype=np.int64)
    return values.reshape(4, 49)


def carrier_map(mode_name, count):
    cp = np.zeros(count, dtype=bool)
    tps = np.zeros(count, dtype=bool)
    cp[[int(x) for x in (TABLES / f"cp_{mode_name}.txt").read_text().split()]] = True
    tps[[int(x) for x in (TABLES / f"tps_{mode_name}.txt").read_text().split()]] = True
    poly, seed = [int(x, 16) for x in (TABLES / "lfsr.txt").read_text().split()]
    sign = np.zeros(count, dtype=bool)
    register = seed
    for k in range(count):
        sign[k] = register & 1
        feedback = 0
        for bit in range(11):
            if (poly >> bit) & 1:
                feedback ^= (register >> bit) & 1
        register = (feedback << 10) | (register >> 1)
    return cp, tps, sign


CUBIC = {1: (-7, 105, 35, -5), 2: (-8, 72, 72, -8), 3: (-5, 35, 105, -7)}
DEFAULT_WEIGHT = (23, 0x8000)
TIME_FACTOR_2K = 144088
TIME_FACTOR_8K = 35256
COUNT_FACTOR = {11: 54035, 13: 13221}


def residual_factor_fixed(coefs, cubic, log2n):
    """16 / (9 nf count) in Q.22, computed from the taps as the hardware does."""
    scale = {False: (16384, 10240, 8192, 10240), True: (16384, 12324, 10496, 12324)}[bool(cubic)]
    total = 0
    for i in range(17):
        deviation = int(coefs[3 * i]) - (COEF_ONE if i == 8 else 0)
        total += deviation * deviation * scale[i % 4]
    if total == 0:
        return (1 << 26) - 1
    lead = total.bit_length() - 1
    mantissa = (total >> (lead - 15)) if lead >= 15 else (total << (15 - lead))
    quotient = ((1 << 31) // mantissa) & ((1 << 17) - 1)
    product = (quotient * COUNT_FACTOR[log2n]) & ((1 << 33) - 1)
    factor = product >> max(lead - 26, 0)
    return min(factor, (1 << 26) - 1)


def mer_offset_fixed(coefs, cubic):
    """9 G in MER codes, G the filter's noise gain at a pilot, as the hardware rounds it."""
    scale = {False: (16384, 10240, 8192, 10240), True: (16384, 12324, 10496, 12324)}[bool(cubic)]
    total = sum(int(coefs[3 * i]) ** 2 * scale[i % 4] for i in range(17))
    if total >> 43:
        return 255
    nine = 9 * ((total >> 30) & 0x1FFF)
    return (nine >> 12) + ((nine >> 11) & 1)


def residual_factor(coefs, cubic=False):
    """Noise left in the residual at a pilot, relative to the raw pilot noise.

    Column j places from the pilot's own is interpolated in time, b = -j mod 4
    symbols groups after its earlier inner node, which scales its noise by the sum of
    the squared interpolation weights.
    """
    column = coefs[0::3] / COEF_ONE
    offsets = np.arange(len(column)) - len(column) // 2
    back = (-offsets) % 4
    if cubic:
        table = {0: 1.0}
        table.update({b: sum(w * w for w in CUBIC[b]) / 128.0 ** 2 for b in CUBIC})
        scale = np.array([table[b] for b in back])
    else:
        scale = ((4 - back) ** 2 + back ** 2) / 16.0
    own = np.where(offsets == 0, 1.0, 0.0)
    return float(np.sum((column - own) ** 2 * scale))


def bit_reverse(value, bits):
    result = 0
    for _ in range(bits):
        result = (result << 1) | (value & 1)
        value >>= 1
    return result


def round_half_up(x):
    if np.iscomplexobj(x):
        return np.floor(x.real + 0.5) + 1j * np.floor(x.imag + 0.5)
    return np.floor(x + 0.5)


def rotate_round(values, phase16):
    """Rotation by a 16-bit phase, rounded to integers as the rotator's output is."""
    turned = values * np.exp(2j * np.pi * (np.asarray(phase16) % 65536) / 65536.0)
    result = round_half_up(turned.real) + 1j * round_half_up(turned.imag)
    return clip_complex(result, 16)


def clip_complex(values, bits):
    top = (1 << (bits - 1)) - 1
    low = -(1 << (bits - 1))
    return np.clip(values.real, low, top) + 1j * np.clip(values.imag, low, top)


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--mode", default="2k", choices=sorted(MODES))
    parser.add_argument("--guard", type=int, default=8, choices=sorted(GUARD_CODES))
    parser.add_argument("--branches", type=int, default=2)
    parser.add_argument("--symbols", type=int, default=17)
    parser.add_argument("--snr", type=float, default=25.0)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--cubic", action="store_true", help="force four-pilot interpolation")
    parser.add_argument("--doppler", type=float, default=0.0, help="Doppler frequency in Hz")
    parser.add_argument("--doppler-up", type=int, default=64)
    parser.add_argument("--doppler-down", type=int, default=48)
    parser.add_argument("--epoch-symbol", type=int, default=-1,
                        help="first symbol of a new window epoch (none when negative)")
    parser.add_argument("--out", default="chan_est_vectors")
    args = parser.parse_args()

    rng = np.random.default_rng(args.seed)
    log2n, count, centre = MODES[args.mode]
    size = 1 << log2n
    guard_code = GUARD_CODES[args.guard]
    guard_len = size // args.guard
    branches = args.branches
    symbols = args.symbols
    columns = (count + 2) // 3
    out = Path(args.out)
    out.mkdir(parents=True, exist_ok=True)
    log(f"mode {args.mode}, guard 1/{args.guard}, {branches} branches, {symbols} symbols, "
        f"SNR {args.snr} dB, seed {args.seed}")

    cp, tps, sign = carrier_map(args.mode, count)
    carriers = np.arange(count)
    freq = carriers - centre
    ref = np.where(sign, -1.0, 1.0)
    fir = read_fir_default()
    taps = fir[guard_code]

    # Window offsets, timing steps and branch validity per symbol
    move_symbol = 9
    drift_symbol = 13
    offsets = np.where(np.arange(symbols) >= move_symbol, 1, 0)
    drift = np.zeros(symbols, dtype=np.int64)
    drift[drift_symbol] = 32
    # timing_drift is positive when the signal arrives later, which turns the
    # newer cells the way an earlier window does
    timing = offsets - np.cumsum(drift) / 256.0
    valid = np.full((symbols, branches), True)
    passing = np.full((symbols, branches), True)
    if branches > 1:
        valid[10, 1] = False
        passing[10, 1] = False
        # Branch 1 fails symbol 4 and passes from 5 on, but is admitted only
        # from 8, whose linear-interpolation nodes are all passing symbols
        valid[4:8, 1] = False
        passing[4, 1] = False
    exps = np.array([[3 - (b % 3) for b in range(branches)] for _ in range(symbols)])
    # Window epochs, 15 and then 0 so that the step also wraps the field
    epochs = np.full(symbols, 15, dtype=np.int64)
    if args.epoch_symbol >= 0:
        epochs[args.epoch_symbol:] = 0

    # Two-path channel per branch, first path at the window back-off, static unless --doppler
    amplitude = 300.0
    channel = np.zeros((symbols, branches, count), dtype=complex)
    symbol_time = (size + guard_len) / (64e6 / 7)
    for b in range(branches):
        gains = rng.normal(size=2) + 1j * rng.normal(size=2)
        gains *= np.array([1.0, 0.5])
        gains /= np.sqrt(np.sum(np.abs(gains) ** 2))
        delays = [16.0, 16.0 + 0.6 * guard_len]
        shifts = args.doppler * np.array([1.0, -0.74])
        for l in range(symbols):
            turned = gains * np.exp(2j * np.pi * shifts * l * symbol_time)
            channel[l, b] = sum(g * np.exp(-2j * np.pi * freq * d / size) for g, d in zip(turned, delays))
    noise_var = amplitude ** 2 / 10 ** (args.snr / 10)

    # Transmitted cells
    tps_bits = rng.integers(0, 2, size=symbols)
    tx = np.zeros((symbols, count), dtype=complex)
    levels = np.array([-3, -1, 1, 3]) / np.sqrt(10)
    tps_state = ref.copy()
    for l in range(symbols):
        data = levels[rng.integers(0, 4, count)] + 1j * levels[rng.integers(0, 4, count)]
        sp = (carriers % 12) == 3 * (l % 4)
        if l > 0:
            tps_state = tps_state * (1 - 2 * tps_bits[l])
        cells = data
        cells = np.where(tps, tps_state, cells)
        cells = np.where(cp | sp, 4.0 / 3.0 * ref, cells)
        tx[l] = cells

    # Received cells in the cell scale, FFT mantissas, converted cells
    cell = np.zeros((symbols, branches, count), dtype=complex)
    cell_float = np.zeros((symbols, branches, count), dtype=complex)
    with open(out / "bins.txt", "w") as bins_file, open(out / "dlw.txt", "w") as dlw_file:
        for l in range(symbols):
            for b in range(branches):
                noise = rng.normal(scale=np.sqrt(noise_var / 2), size=(2, count))
                received = amplitude * channel[l, b] * np.exp(2j * np.pi * freq * timing[l] / size) * tx[l]
                received = received + noise[0] + 1j * noise[1]
                scale = 2.0 ** (CELL_SHIFT[log2n] - exps[l, b])
                mant = np.zeros(size, dtype=complex)
                bins = (carriers - centre) % size
                mant[bins] = round_half_up(received.real * scale) + 1j * round_half_up(received.imag * scale)
                idle = np.ones(size, dtype=bool)
                idle[bins] = False
                mant[idle] = rng.integers(-50, 50, idle.sum()) + 1j * rng.integers(-50, 50, idle.sum())
                mant = np.clip(mant.real, -131072, 131071) + 1j * np.clip(mant.imag, -131072, 131071)
                converted = round_half_up(mant[bins] / scale)
                converted = np.clip(converted.real, -32768, 32767) + 1j * np.clip(converted.imag, -32768, 32767)
                cell[l, b] = converted
                cell_float[l, b] = mant[bins] / scale
                bins_file.write(f"T {l} {b} {exps[l, b] & 63}\n")
                for position in range(size):
                    index = bit_reverse(position, log2n)
                    bins_file.write(f"{index} {int(mant[index].real)} {int(mant[index].imag)}\n")
                    k = (index + centre) % size
                    if k < count:
                        dlw_file.write(f"{k} {int(cell[l, b, k].real)} {int(cell[l, b, k].imag)}\n")

    # Carrier map and metadata
    with open(out / "cmap.txt", "w") as handle:
        for k in range(size):
            value = 0
            if k < count:
                value = int(cp[k]) | (int(tps[k]) << 1) | (int(sign[k]) << 2)
            handle.write(f"{value}\n")
    with open(out / "meta.txt", "w") as handle:
        for l in range(symbols):
            mask = sum(int(valid[l, b]) << b for b in range(branches))
            nodes_ok = sum(int(passing[l, b]) << b for b in range(branches))
            handle.write(f"{l} {mask} {offsets[l] & 0xffff} {drift[l] & 0xffff} "
                         + " ".join(str(exps[l, b] & 63) for b in range(branches))
                         + f" {nodes_ok} {epochs[l]}\n")

    # Continual-pilot and TPS products
    with open(out / "products.txt", "w") as handle:
        for l in range(1, symbols):
            move = (offsets[l] - offsets[l - 1]) - drift[l] / 256.0
            for b in range(branches):
                new = cell[l, b]
                old = cell[l - 1, b] * np.exp(2j * np.pi * freq * move / size)
                product = new * np.conj(old) / 256.0
                energy = (np.abs(new) ** 2 + np.abs(old) ** 2) / 512.0
                only_tps = tps & ~cp
                handle.write(f"{l} {b} {product[cp].sum().real:.1f} {product[cp].sum().imag:.1f} "
                             f"{energy[cp].sum():.1f} {product[only_tps].sum().real:.1f} "
                             f"{product[only_tps].sum().imag:.1f}\n")

    # Pilots, exactly as the router forms them
    pilot = np.zeros((symbols, branches, count), dtype=complex)
    pilot_float = cell_float * 0.75 * ref
    for l in range(symbols):
        for b in range(branches):
            c = cell[l, b]
            three_i = np.floor((3 * c.real + 2) / 4)
            three_q = np.floor((3 * c.imag + 2) / 4)
            pilot[l, b] = np.where(sign, -1, 1) * (three_i + 1j * three_q)

    # Combine passes
    def phase_of(f, d):
        return (np.asarray(f, dtype=np.int64) * d * (65536 // size)) % 65536

    doppler_cubic = False
    mean_factor = {11: int(round(16.0 / 138 * (1 << 20))), 13: int(round(16.0 / 564 * (1 << 20)))}
    time_factor = {11: TIME_FACTOR_2K, 13: TIME_FACTOR_8K}
    step_factor = {11: 432263, 13: 105767}
    sigma = [0] * branches
    known = [False] * branches
    sigma_time = [0] * branches
    known_time = [False] * branches
    pair_time = [False] * branches
    weight = [DEFAULT_WEIGHT] * branches
    weight_known = [False] * branches
    last_cir = 0
    passes = list(range(0, symbols - 7))
    column_freq = 3 * np.arange(columns) - centre
    centre_phase = (column_freq.astype(np.int64) << (10 + guard_code)) % 65536
    pass_file = open(out / "pass.txt", "w")
    cir_file = open(out / "cir.txt", "w")
    mer_file = open(out / "mer.txt", "w")
    truth_error = []
    fixed_error = []
    estimate_power = []
    for m in passes:
        routed = m + 7
        pass_cubic = args.cubic or doppler_cubic
        doppler_sums = [0, 0, 0]
        live = lambda l: 0 <= l <= routed and l > routed - 16 and l < symbols
        ests_centred = np.zeros((branches, columns), dtype=complex)
        floats_centred = np.zeros((branches, columns), dtype=complex)
        ests = np.zeros((branches, columns), dtype=complex)
        col_ok = np.zeros((branches, columns), dtype=bool)
        time_acc = [0] * branches
        time_seen = [False] * branches
        time_pair = [False] * branches
        for c in range(columns):
            back = (m - c) % 4
            l0 = m - back
            l1 = l0 + 4
            f = column_freq[c]
            nodes = (l0 - 4, l0, l1, l1 + 4)
            for b in range(branches):
                ok = [live(l) and passing[l, b] and epochs[l] == epochs[m] for l in nodes]
                if back == 0 and ok[1]:
                    weights = (0, 128, 0, 0)
                elif pass_cubic and all(ok):
                    weights = CUBIC[back]
                elif ok[1] and ok[2]:
                    weights = (0, 128 - 32 * back, 32 * back, 0)
                elif ok[1]:
                    weights = (0, 128, 0, 0)
                elif ok[2]:
                    weights = (0, 0, 128, 0)
                else:
                    weights = (0, 0, 0, 0)
                total = 0
                exact = 0
                for node_weight, node in zip(weights, nodes):
                    if node_weight:
                        phase = phase_of(f, offsets[m] - offsets[node])
                        total = total + node_weight * rotate_round(pilot[node, b, 3 * c], phase)
                        exact = exact + node_weight / 128.0 * pilot_float[node, b, 3 * c] * np.exp(
                            2j * np.pi * phase / 65536.0)
                value = np.floor((np.real(total) + 64) / 128) + 1j * np.floor((np.imag(total) + 64) / 128)
                value = clip_complex(value, 16)
                col_ok[b, c] = any(weights)
                if not col_ok[b, c]:
                    value = 0
                ests[b, c] = value
                ests_centred[b, c] = rotate_round(value, centre_phase[c])

                # Second difference in time at the pass's own inner pilots, or the
                # first difference when only one outer node is usable
                if back == 0 and ok[1] and (ok[0] or ok[2]) and HALF_SPAN <= c < columns - HALF_SPAN:
                    terms = [rotate_round(pilot[n, b, 3 * c], phase_of(f, offsets[m] - offsets[n])) if ok[i]
                             else 0 for i, n in enumerate(nodes[:3])]
                    pair = ok[0] and ok[2]
                    second = (2 if pair else 1) * terms[1] - terms[0] - terms[2]
                    time_acc[b] += int(np.real(second)) ** 2 + int(np.imag(second)) ** 2
                    time_seen[b] = True
                    time_pair[b] = pair

                # Doppler products of the pass, counted once per fetch of the column
                if back == 0 and ok[0] and ok[1]:
                    fetches = 9 if c in (0, columns - 1) else 1
                    now = pilot[l0, b, 3 * c]
                    before = rotate_round(pilot[l0 - 4, b, 3 * c], phase_of(f, offsets[m] - offsets[l0 - 4]))
                    product = now * np.conj(before)
                    doppler_sums[0] += fetches * int(product.real)
                    doppler_sums[1] += fetches * int(product.imag)
                    doppler_sums[2] += fetches * (int(abs(now) ** 2 + abs(before) ** 2 + 0.5) // 2)
                floats_centred[b, c] = exact * np.exp(2j * np.pi * centre_phase[c] / 65536.0)

        resid_acc = np.zeros(branches, dtype=np.int64)
        power_acc = np.zeros(branches, dtype=np.int64)
        valid_m = valid[m]
        # A pass that uses a branch without a weight of its own runs first without
        # beats, so its beats carry the weights that this pass's update forms
        primed = any(valid_m[b] and not weight_known[b] for b in range(branches))
        beat_weight = list(weight)
        beat_lines = []
        for k in range(count):
            c, p = divmod(k, 3)
            pilot_here = p == 0 and (c % 4) == (m % 4)
            data = not (cp[k] or tps[k] or pilot_here)
            window = np.clip(c + HALF_SPAN - np.arange(17), 0, columns - 1)
            for b in range(branches):
                tap_index = 3 * np.arange(17) + p
                use_taps = tap_index < 49
                coefs = np.where(use_taps, taps[np.minimum(tap_index, 48)], 0)
                values = ests_centred[b, window]
                total = int(np.sum(coefs * values.real)) + 1j * int(np.sum(coefs * values.imag))
                ok = col_ok[b, c] and (p == 0 or col_ok[b, min(c + 1, columns - 1)])
                if pilot_here and ok and HALF_SPAN <= c < columns - HALF_SPAN:
                    centre_value = ests_centred[b, c] * COEF_ONE
                    r = (total - centre_value)
                    ri = np.clip(np.floor(r.real / 4096), -131072, 131071)
                    rq = np.clip(np.floor(r.imag / 4096), -131072, 131071)
                    hi = np.clip(np.floor(total.real / COEF_ONE), -32768, 32767)
                    hq = np.clip(np.floor(total.imag / COEF_ONE), -32768, 32767)
                    resid_acc[b] += int(ri * ri + rq * rq)
                    power_acc[b] += int(hi * hi + hq * hq)
                if data:
                    exact = np.sum(coefs / COEF_ONE * floats_centred[b, window])
                    exact *= np.exp(-2j * np.pi * ((int(freq[k]) << (10 + guard_code)) % 65536) / 65536.0)
                    h = round_half_up(total.real / COEF_ONE) + 1j * round_half_up(total.imag / COEF_ONE)
                    h = clip_complex(h, 16)
                    h = rotate_round(h, (-(int(freq[k]) << (10 + guard_code))) % 65536)
                    use = bool(valid_m[b] and ok)
                    if use:
                        fixed_error.append(np.abs(h - exact) ** 2)
                        estimate_power.append(np.abs(exact) ** 2)
                    beat_lines.append((b, f"{m} {k} {b} {int(h.real)} {int(h.imag)} {int(use)} ",
                                       f" {exact.real:.3f} {exact.imag:.3f} {int(pass_cubic)}\n"))
                    if use and m not in range(drift_symbol - 4, drift_symbol + 1):
                        truth = amplitude * channel[m, b, k] * np.exp(2j * np.pi * freq[k] * timing[m] / size)
                        truth_error.append(np.abs(h - truth) ** 2 / np.abs(amplitude) ** 2)

        # Per-symbol noise update, as the hardware does it
        factor = residual_factor_fixed(taps, pass_cubic, log2n)
        offset = mer_offset_fixed(taps, pass_cubic)
        node_m = passing[m]
        for b in range(branches):
            if not node_m[b]:
                known[b] = False
                known_time[b] = False
                pair_time[b] = False
                continue
            measured = min((int(resid_acc[b]) * factor) >> 22, (1 << 32) - 1)
            sigma[b] = measured if not known[b] else sigma[b] + ((measured - sigma[b]) >> 3)
            known[b] = True
            # A first difference stands in only until the first second difference
            if time_seen[b] and (time_pair[b] or not pair_time[b]):
                scale = time_factor[log2n] if time_pair[b] else step_factor[log2n]
                measured = min((time_acc[b] * scale) >> 22, (1 << 32) - 1)
                restart = not known_time[b] or (time_pair[b] and not pair_time[b])
                sigma_time[b] = measured if restart else sigma_time[b] + ((measured - sigma_time[b]) >> 3)
                known_time[b] = True
                pair_time[b] = pair_time[b] or time_pair[b]
            x = sigma_time[b] if known_time[b] and sigma_time[b] < sigma[b] else sigma[b]
            if x == 0:
                mant, exp_value = 0xFFFF, 12
            else:
                lead = x.bit_length() - 1
                xn = x >> (lead - 15) if lead >= 15 else x << (15 - lead)
                q = (1 << 31) // xn
                if q >= 1 << 16:
                    mant, exp_value = 0x8000, lead + 11
                else:
                    mant, exp_value = q, lead + 12
            if exp_value > 31:
                mant >>= exp_value - 31
                exp_value = 31
            weight[b] = (exp_value, mant)
            weight_known[b] = True
            mean_power = (int(power_acc[b]) * mean_factor[log2n]) >> 20
            mer = (mean_power * mant) >> exp_value
            mer = 65535 if mer > 65535 else max(mer - offset, 0)
            mer_file.write(f"{m} {b} {min(mer, 65535)} {mant} {exp_value}\n")

        if primed:
            beat_weight = [weight[b] if weight_known[b] else DEFAULT_WEIGHT for b in range(branches)]
        for b, head, tail in beat_lines:
            exp_w, mant_w = beat_weight[b]
            pass_file.write(f"{head}{(exp_w << 16) | mant_w}{tail}")

        # Interpolation of the next pass, with hysteresis
        re_sum, im_sum, energy_sum = doppler_sums
        if energy_sum > 0:
            metric = 256.0 * (1.0 - (re_sum ** 2 + im_sum ** 2) / float(energy_sum) ** 2)
            if not doppler_cubic and metric > args.doppler_up:
                doppler_cubic = True
            elif doppler_cubic and metric < args.doppler_down:
                doppler_cubic = False
            log(f"pass {m}: Doppler metric {metric:.1f}, next pass {'four-pilot' if doppler_cubic else 'linear'}")

        # CIR of the next valid branch after the last one
        choice = None
        for step in range(branches, 0, -1):
            candidate = (last_cir + step) % branches
            if valid_m[candidate]:
                choice = candidate
        if choice is not None:
            last_cir = choice
            cir_file.write(f"C {m} {choice}\n")
            for n in range(size):
                k = (n + centre) % size
                if k < count and k % 3 == 0:
                    v = ests[choice, k // 3]
                    cir_file.write(f"{int(v.real) * 4} {int(v.imag) * 4}\n")
                else:
                    cir_file.write("0 0\n")
    pass_file.close()
    cir_file.close()
    mer_file.close()

    with open(out / "config.txt", "w") as handle:
        handle.write(f"{log2n} {count} {branches} {symbols} {guard_code} {len(passes)}\n")
    error_db = 10 * np.log10(np.mean(truth_error)) if truth_error else 0.0
    expected_mer = 16 * amplitude ** 2 * np.mean(np.abs(channel) ** 2) / noise_var
    with open(out / "summary.txt", "w") as handle:
        handle.write(f"{error_db:.2f} {expected_mer:.1f}\n")
    fixed_db = 10 * np.log10(np.mean(fixed_error) / np.mean(estimate_power))
    log(f"model estimate error against the true channel {error_db:.2f} dB, "
        f"true mean MER code {expected_mer:.0f}")
    log(f"fixed-point estimate against the same algorithm without rounding {fixed_db:.2f} dB "
        f"({np.mean(fixed_error):.3f} LSB^2)")
    log(f"wrote {out}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
